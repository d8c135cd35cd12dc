FORMAL += chain
chain_SBY := dv/formal/chain/chain.sby

# Expected to fail: shows that a followed packet leaves the merge within the
# proof depth
FORMAL += chain_reach
chain_reach_SBY := dv/formal/chain/chain_reach.sby
