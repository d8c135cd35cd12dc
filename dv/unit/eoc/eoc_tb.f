dv/unit/eoc/tb_eoc.sv
