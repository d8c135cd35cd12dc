FORMAL += column
column_SBY := dv/formal/column/column.sby
