[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . oq_pkg.sv oq_voter.sv oq_tmr_reg.sv oq_pixel.sv oq_superpixel.sv oq_token_ring.sv oq_column.sv fv_token_ring.sv fv_column.sv --top fv_column
prep -top fv_column

[files]
rtl/pkg/oq_config.svh
rtl/pkg/oq_pkg.sv
rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/matrix/oq_pixel.sv
rtl/matrix/oq_superpixel.sv
rtl/matrix/oq_token_ring.sv
rtl/matrix/oq_column.sv
dv/formal/column/fv_token_ring.sv
dv/formal/column/fv_column.sv
