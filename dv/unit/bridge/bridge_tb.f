dv/unit/bridge/tb_bridge.sv
