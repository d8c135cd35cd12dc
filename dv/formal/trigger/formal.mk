# Exact trigger matching on a buffer of 4 entries and 2 pending triggers, with
# a latency of 1 to 3 and a window of 1 to 3, bounded at 16 cycles
FORMAL += trigger
trigger_SBY := dv/formal/trigger/trigger.sby

# The same with a window of 2 at a latency of 2 and no backpressure, bounded
# at 20 cycles, which holds a record copied into two overlapping events
FORMAL += trigger_overlap
trigger_overlap_SBY := dv/formal/trigger/trigger_overlap.sby

# Expected to fail: show that the watched record leaves in its event, and in
# a second overlapping event, within the depths above
FORMAL += trigger_reach
trigger_reach_SBY := dv/formal/trigger/trigger_reach.sby

FORMAL += trigger_overlap_reach
trigger_overlap_reach_SBY := dv/formal/trigger/trigger_overlap_reach.sby
