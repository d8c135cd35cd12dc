+define+CDC_FIFO_DRAIN
dv/unit/cdc_fifo/tb_cdc_fifo.sv
