dv/unit/superpixel/sp_model_pkg.sv
dv/unit/column/tb_column.sv
dv/unit/column/tb_column8.sv
