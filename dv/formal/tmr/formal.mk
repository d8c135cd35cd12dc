# No output change from a single upset in one copy of a triplicated register,
# state machine or Gray pointer, and of the FIFO pointers, unbounded
FORMAL    += tmr tmr_fifo
FORMAL_CI += tmr tmr_fifo
tmr_SBY      := dv/formal/tmr/tmr.sby
tmr_fifo_SBY := dv/formal/tmr/tmr_fifo.sby
