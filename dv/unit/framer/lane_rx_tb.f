-f dv/common/lane.f
dv/unit/framer/tb_lane_rx.sv
