+incdir+dv/top
-f dv/common/lane.f
dv/common/oq_upset_pkg.sv
dv/top/oq_tb_ctrl_pkg.sv
dv/top/oq_tb_env_pkg.sv
dv/top/oq_tb_trigger_pkg.sv
dv/top/oq_i2c_controller.sv
dv/top/tb_top.sv
