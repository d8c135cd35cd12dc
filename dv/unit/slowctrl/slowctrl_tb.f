dv/unit/slowctrl/tb_slowctrl.sv
dv/unit/slowctrl/oq_regs_dpi.c
