dv/unit/merge/tb_merge.sv
