FORMAL += tmr
tmr_SBY := dv/formal/tmr/tmr.sby

FORMAL += tmr_fifo
tmr_fifo_SBY := dv/formal/tmr/tmr_fifo.sby
