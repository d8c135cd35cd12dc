dv/common/oq_upset_check.sv
dv/unit/bridge/tb_bridge.sv
