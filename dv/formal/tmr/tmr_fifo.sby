[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS oq_voter.sv oq_tmr_reg.sv oq_sync.sv oq_tmr_reset_sync.sv oq_tmr_src.sv oq_tmr_sync.sv oq_cdc_side.sv oq_cdc_fifo_core.sv fv_tmr_fifo.sv --top fv_tmr_fifo
prep -top fv_tmr_fifo

[files]
rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/common/oq_sync.sv
rtl/common/oq_tmr_reset_sync.sv
rtl/common/oq_tmr_src.sv
rtl/common/oq_tmr_sync.sv
rtl/common/oq_cdc_side.sv
rtl/common/oq_cdc_fifo_core.sv
dv/formal/tmr/fv_tmr_fifo.sv
