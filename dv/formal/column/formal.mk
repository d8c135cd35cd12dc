# One grant and service within N_STATIONS crossings on an eight-station
# column, unbounded
FORMAL    += column
FORMAL_CI += column
column_SBY := dv/formal/column/column.sby
