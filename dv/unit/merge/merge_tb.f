dv/unit/merge/tb_merge_tree.sv
dv/unit/merge/tb_merge.sv
