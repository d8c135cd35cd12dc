dv/formal/tmr/fv_tmr_sequencer.sv
dv/formal/tmr/tb_tmr.sv
