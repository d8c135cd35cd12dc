[options]
mode bmc
expect fail
aigsmt bitwuzla
depth 23

[engines]
abc bmc3

[script]
read_slang -I . -D SYNTHESIS -D FORMAL -D FV_BURST -D FV_REACH -D FV_REACH_SECOND -D OQ_N_COLS=32 -D OQ_N_ROWS=32 oq_pkg.sv fv_tmr_reg.sv oq_ram_sp.sv oq_trigger_buffer.sv oq_trigger_queue.sv oq_trigger_reader.sv oq_trigger.sv trigger_match_sva.sv fv_trigger.sv --top fv_trigger
prep -top fv_trigger

[files]
rtl/pkg/oq_config.svh
rtl/pkg/oq_pkg.sv
dv/formal/sorter/fv_tmr_reg.sv
rtl/common/oq_ram_sp.sv
rtl/periphery/oq_trigger_buffer.sv
rtl/periphery/oq_trigger_queue.sv
rtl/periphery/oq_trigger_reader.sv
rtl/periphery/oq_trigger.sv
dv/formal/trigger/trigger_match_sva.sv
dv/formal/trigger/fv_trigger.sv
