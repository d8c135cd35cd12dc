rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/common/oq_sync.sv
rtl/common/oq_ram_sp.sv
rtl/common/oq_tmr_src.sv
rtl/common/oq_tmr_sync.sv
rtl/common/oq_cdc_side.sv
rtl/common/oq_cdc_fifo_core.sv
rtl/common/oq_cdc_fifo.sv
