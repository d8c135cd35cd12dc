# Exact trigger matching on a buffer of 4 entries and 2 pending triggers, with
# a latency of 1 to 3 and a window of 1 to 3. The CI run takes triggers,
# records and backpressure in its first 5 steps and is bounded at 23 cycles,
# by which every event of the burst has left (its drained assertion). The
# reach run, expected to fail, shows the watched record copied into a
# second, overlapping event within that depth.
FORMAL    += trigger_burst trigger_burst_reach
FORMAL_CI += trigger_burst trigger_burst_reach
trigger_burst_SBY         := dv/formal/trigger/trigger_burst.sby
trigger_burst_reach_SBY   := dv/formal/trigger/trigger_burst_reach.sby
trigger_burst_reach_REACH := reach_second_event

# Longer runs outside CI: inputs free at every step, bounded at 14 and 16
# cycles, with a reach run that shows the watched record leave in its
# completed event, and a window of 2 at a latency of 2 without backpressure,
# bounded at 20 cycles, which holds a record copied into two overlapping
# events
FORMAL += trigger trigger_reach trigger_deep trigger_overlap trigger_overlap_reach
trigger_SBY                 := dv/formal/trigger/trigger.sby
trigger_reach_SBY           := dv/formal/trigger/trigger_reach.sby
trigger_reach_REACH         := reach_event
trigger_deep_SBY            := dv/formal/trigger/trigger_deep.sby
trigger_overlap_SBY         := dv/formal/trigger/trigger_overlap.sby
trigger_overlap_reach_SBY   := dv/formal/trigger/trigger_overlap_reach.sby
trigger_overlap_reach_REACH := reach_second_event

# The runs outside CI get two hours
trigger_TIMEOUT               := 7200
trigger_deep_TIMEOUT          := 7200
trigger_overlap_TIMEOUT       := 7200
trigger_overlap_reach_TIMEOUT := 7200
