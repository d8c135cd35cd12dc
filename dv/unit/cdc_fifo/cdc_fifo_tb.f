dv/unit/cdc_fifo/tb_cdc_fifo.sv
