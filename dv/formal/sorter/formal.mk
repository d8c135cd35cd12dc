FORMAL += sorter
sorter_SBY := dv/formal/sorter/sorter.sby

# Expected to fail: shows that two crossings leave within the proof depth
FORMAL += sorter_reach
sorter_reach_SBY := dv/formal/sorter/sorter_reach.sby
