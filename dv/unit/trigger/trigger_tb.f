dv/unit/trigger/trigger_model_pkg.sv
dv/unit/trigger/tb_trigger.sv
