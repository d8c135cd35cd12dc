rtl/seu/oq_seu_pkg.sv
rtl/seu/oq_seu_counter.sv
rtl/seu/oq_seu_sum.sv
rtl/seu/oq_seu_scrubber.sv
rtl/seu/oq_seu_bx_bank.sv
rtl/seu/oq_seu_per_bank.sv
rtl/seu/oq_seu_access.sv
rtl/seu/oq_seu.sv
