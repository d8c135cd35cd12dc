dv/unit/superpixel/sp_model_pkg.sv
dv/unit/superpixel/tb_superpixel.sv
