rtl/top/oq_bx_reset.sv
rtl/top/oq_xing_fifo.sv
rtl/top/oq_periphery.sv
rtl/top/oq_top.sv
