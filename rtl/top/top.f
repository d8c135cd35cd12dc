rtl/top/oq_periphery.sv
rtl/top/oq_top.sv
