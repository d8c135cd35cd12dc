[options]
mode bmc
depth 26
expect fail
aigsmt bitwuzla

[engines]
abc bmc3

[script]
read_slang -I . -D SYNTHESIS -D REACH -D OQ_N_COLS=32 -D OQ_N_ROWS=32 oq_pkg.sv oq_voter.sv oq_tmr_reg.sv oq_sync.sv oq_tmr_reset_sync.sv oq_tmr_src.sv oq_tmr_sync.sv oq_cdc_side.sv oq_cdc_fifo_core.sv oq_eoc.sv oq_merge_node.sv oq_merge.sv fv_chain.sv --top fv_chain
prep -top fv_chain

[files]
rtl/pkg/oq_config.svh
rtl/pkg/oq_pkg.sv
rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/common/oq_sync.sv
rtl/common/oq_tmr_reset_sync.sv
rtl/common/oq_tmr_src.sv
rtl/common/oq_tmr_sync.sv
rtl/common/oq_cdc_side.sv
rtl/common/oq_cdc_fifo_core.sv
rtl/eoc/oq_eoc.sv
rtl/periphery/oq_merge_node.sv
rtl/periphery/oq_merge.sv
dv/formal/chain/fv_chain.sv
