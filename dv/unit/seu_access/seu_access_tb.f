dv/unit/seu_access/tb_seu_access.sv
