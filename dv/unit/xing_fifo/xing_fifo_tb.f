rtl/periphery/oq_secded_enc.sv
rtl/periphery/oq_secded_dec.sv
rtl/top/oq_xing_fifo.sv
dv/unit/xing_fifo/tb_xing_fifo.sv
