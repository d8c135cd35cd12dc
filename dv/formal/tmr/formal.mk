FORMAL += tmr
tmr_SBY := dv/formal/tmr/tmr.sby
