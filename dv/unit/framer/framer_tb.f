-f dv/common/lane.f
dv/common/oq_upset_check.sv
dv/unit/framer/tb_framer.sv
