dv/common/oq_lane_pkg.sv
