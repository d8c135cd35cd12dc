dv/unit/slowctrl/tb_slowctrl.sv
