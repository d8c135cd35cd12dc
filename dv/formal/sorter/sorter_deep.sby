[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D OQ_N_COLS=32 -D OQ_N_ROWS=32 -f rtl/pkg/pkg.f fv_tmr_reg.sv rtl/common/oq_ram_sp.sv -f rtl/periphery/sorter.f fv_sorter.sv --top fv_sorter
prep -top fv_sorter

[files]
rtl
dv/formal/sorter/fv_tmr_reg.sv
dv/formal/sorter/fv_sorter.sv
