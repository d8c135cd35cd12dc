dv/common/oq_upset_pkg.sv
dv/common/oq_upset_probe.sv
