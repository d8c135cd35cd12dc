-f dv/common/upset.f
dv/unit/seu/tb_seu.sv
