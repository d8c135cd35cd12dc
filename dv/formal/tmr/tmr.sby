[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . oq_pkg.sv oq_voter.sv oq_tmr_reg.sv oq_sync.sv oq_tmr_src.sv oq_tmr_sync.sv fv_tmr_sequencer.sv fv_tmr.sv --top fv_tmr
prep -top fv_tmr

[files]
rtl/pkg/oq_config.svh
rtl/pkg/oq_pkg.sv
rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/common/oq_sync.sv
rtl/common/oq_tmr_src.sv
rtl/common/oq_tmr_sync.sv
dv/formal/tmr/fv_tmr_sequencer.sv
dv/formal/tmr/fv_tmr.sv
