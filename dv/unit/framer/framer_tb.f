-f dv/common/lane.f
dv/unit/framer/tb_framer.sv
