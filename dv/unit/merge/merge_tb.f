dv/common/oq_upset_check.sv
dv/unit/merge/tb_merge_tree.sv
dv/unit/merge/tb_merge.sv
