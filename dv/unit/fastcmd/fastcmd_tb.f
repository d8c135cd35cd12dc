dv/unit/fastcmd/tb_fastcmd.sv
