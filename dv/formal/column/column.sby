[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . oq_pkg.sv oq_voter.sv oq_tmr_reg.sv oq_token_ring.sv fv_token_ring.sv --top fv_token_ring
prep -top fv_token_ring

[files]
rtl/pkg/oq_config.svh
rtl/pkg/oq_pkg.sv
rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/matrix/oq_token_ring.sv
dv/formal/column/fv_token_ring.sv
