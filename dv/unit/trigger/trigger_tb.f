dv/unit/trigger/trigger_model_pkg.sv
dv/formal/trigger/trigger_match_sva.sv
dv/common/oq_upset_check.sv
dv/unit/trigger/tb_trigger.sv
