FORMAL += chain
chain_SBY := dv/formal/chain/chain.sby

# Expected to fail: show that a followed packet leaves the merge, and that one
# is dropped at its end of column, within the proof depth
FORMAL += chain_reach chain_drop_reach
chain_reach_SBY      := dv/formal/chain/chain_reach.sby
chain_drop_reach_SBY := dv/formal/chain/chain_drop_reach.sby

# The same with the two clocks of the end of column apart, at a depth that
# ends before a packet can leave the merge
FORMAL += chain_split
chain_split_SBY := dv/formal/chain/chain_split.sby

# From the discriminators to the column bus, by induction
FORMAL += chain_sp_column
chain_sp_column_SBY := dv/formal/chain/chain_sp_column.sby

# From the discriminators to the merge output, bounded. The reachability
# checks are expected to fail.
FORMAL += chain_sp chain_sp_reach chain_sp_lost_reach
chain_sp_SBY            := dv/formal/chain/chain_sp.sby
chain_sp_reach_SBY      := dv/formal/chain/chain_sp_reach.sby
chain_sp_lost_reach_SBY := dv/formal/chain/chain_sp_lost_reach.sby
