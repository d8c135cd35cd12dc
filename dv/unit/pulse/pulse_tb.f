-f dv/common/upset.f
dv/unit/pulse/tb_pulse_seq.sv
