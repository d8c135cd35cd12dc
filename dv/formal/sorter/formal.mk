# Sorted output across the wrap of the time on a 16-crossing window, bounded
# at 17 cycles. The reach run, expected to fail, shows two crossings leave in
# turn across the wrap within that depth.
FORMAL    += sorter sorter_reach
FORMAL_CI += sorter sorter_reach
sorter_SBY         := dv/formal/sorter/sorter.sby
sorter_reach_SBY   := dv/formal/sorter/sorter_reach.sby
sorter_reach_REACH := reach_wrap

# The same bounded at 18 cycles, outside CI for its time
FORMAL += sorter_deep
sorter_deep_SBY := dv/formal/sorter/sorter_deep.sby

# The runs outside CI get two hours
sorter_deep_TIMEOUT := 7200
