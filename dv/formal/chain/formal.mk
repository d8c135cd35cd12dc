# Nothing lost or duplicated from the discriminators to the column bus, by
# induction. The reach run, expected to fail, shows that the followed hit can
# be lost at its super-pixel.
FORMAL    += chain_sp_column chain_sp_lost_reach
FORMAL_CI += chain_sp_column chain_sp_lost_reach
chain_sp_column_SBY       := dv/formal/chain/chain_sp_column.sby
chain_sp_lost_reach_SBY   := dv/formal/chain/chain_sp_lost_reach.sby
chain_sp_lost_reach_REACH := reach_lost

# From the column bus to the merge output, bounded at 26 cycles. The reach
# run, expected to fail, shows a followed packet leave the merge within it.
FORMAL    += chain chain_reach
FORMAL_CI += chain chain_reach
chain_SBY         := dv/formal/chain/chain.sby
chain_reach_SBY   := dv/formal/chain/chain_reach.sby
chain_reach_REACH := reach_delivered

# Longer runs outside CI: the column bus to the merge output at 34 cycles,
# where a packet can be dropped at a full end of column, and with the two
# clocks of the end of column apart, at a depth that ends before a packet can
# leave the merge
FORMAL += chain_deep chain_drop_reach chain_split
chain_deep_SBY         := dv/formal/chain/chain_deep.sby
chain_drop_reach_SBY   := dv/formal/chain/chain_drop_reach.sby
chain_drop_reach_REACH := reach_dropped
chain_split_SBY        := dv/formal/chain/chain_split.sby

# From the discriminators to the merge output, bounded at 26 cycles, outside
# CI for its time
FORMAL += chain_sp chain_sp_reach
chain_sp_SBY         := dv/formal/chain/chain_sp.sby
chain_sp_reach_SBY   := dv/formal/chain/chain_sp_reach.sby
chain_sp_reach_REACH := reach_delivered

# The runs outside CI get two hours
chain_deep_TIMEOUT       := 7200
chain_drop_reach_TIMEOUT := 7200
chain_split_TIMEOUT      := 7200
chain_sp_TIMEOUT         := 7200
chain_sp_reach_TIMEOUT   := 7200
