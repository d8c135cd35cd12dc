# Exact trigger matching on a buffer of 4 entries and 2 pending triggers, with
# a latency of 1 to 3 and a window of 1 to 3, bounded at 14 cycles. The reach
# run, expected to fail, shows the watched record leave in its completed
# event within that depth.
FORMAL    += trigger trigger_reach
FORMAL_CI += trigger trigger_reach
trigger_SBY         := dv/formal/trigger/trigger.sby
trigger_reach_SBY   := dv/formal/trigger/trigger_reach.sby
trigger_reach_REACH := reach_event

# Longer runs outside CI: the same bounded at 16 cycles, and a window of 2 at
# a latency of 2 without backpressure, bounded at 20 cycles, which holds a
# record copied into two overlapping events
FORMAL += trigger_deep trigger_overlap trigger_overlap_reach
trigger_deep_SBY            := dv/formal/trigger/trigger_deep.sby
trigger_overlap_SBY         := dv/formal/trigger/trigger_overlap.sby
trigger_overlap_reach_SBY   := dv/formal/trigger/trigger_overlap_reach.sby
trigger_overlap_reach_REACH := reach_second_event

# The runs outside CI get two hours
trigger_deep_TIMEOUT          := 7200
trigger_overlap_TIMEOUT       := 7200
trigger_overlap_reach_TIMEOUT := 7200
