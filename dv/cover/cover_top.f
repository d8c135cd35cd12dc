dv/cover/oq_cover_eoc.sv
dv/cover/oq_cover_periphery.sv
dv/cover/oq_cover_control.sv
dv/cover/oq_cover_framer.sv
dv/cover/cover_top.vlt
