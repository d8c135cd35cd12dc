[options]
mode bmc
depth 18
expect fail

[engines]
abc bmc3

[script]
read_slang -I . -D SYNTHESIS -D FV_REACH -D OQ_N_COLS=32 -D OQ_N_ROWS=32 oq_pkg.sv fv_tmr_reg.sv oq_ram_sp.sv oq_secded_enc.sv oq_secded_dec.sv oq_sorter_pool.sv oq_sorter_release.sv oq_sorter_slots.sv oq_sorter.sv fv_sorter.sv --top fv_sorter
prep -top fv_sorter

[files]
rtl/pkg/oq_config.svh
rtl/pkg/oq_pkg.sv
dv/formal/sorter/fv_tmr_reg.sv
rtl/common/oq_ram_sp.sv
rtl/periphery/oq_secded_enc.sv
rtl/periphery/oq_secded_dec.sv
rtl/periphery/oq_sorter_pool.sv
rtl/periphery/oq_sorter_release.sv
rtl/periphery/oq_sorter_slots.sv
rtl/periphery/oq_sorter.sv
dv/formal/sorter/fv_sorter.sv
