dv/unit/superpixel/sp_model_pkg.sv
dv/formal/column/column_sva.sv
dv/unit/column/tb_column.sv
dv/unit/column/tb_column8.sv
