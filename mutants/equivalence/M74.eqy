# =============================================================================
# M74.eqy : bridge against its copy with the M74 line
# =============================================================================

# Every internal net stays unmatched, so each output is proved over both
# state machines, snapshots and shadows at once. The registers start from the
# reset state, written back by a one-cycle simulation with both resets low,
# and the copies of each triplicated register are merged, since nothing
# upsets them here. The bx clock comes from oq_bridge_ratio. With both clocks
# free, a periphery clock stopped for four bx cycles across a bx reset lets
# the periphery apply a stale snapshot, which differs between the two.

[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/pkg/oq_pkg.sv @ROOT@/rtl/common/oq_voter.sv @ROOT@/rtl/common/oq_tmr_reg.sv @ROOT@/rtl/common/oq_sync.sv @ROOT@/rtl/control/oq_bridge.sv --top oq_bridge
prep -flatten -top oq_bridge
memory_map
sim -clock i_bx_clk -clock i_per_clk -resetn i_bx_rst_n -resetn i_per_rst_n -n 1 -w
opt_merge
opt -keepdc
opt_merge
read_verilog -sv @ROOT@/mutants/equivalence/oq_bridge_ratio.sv
hierarchy -top oq_bridge_ratio
proc
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/pkg/oq_pkg.sv @ROOT@/rtl/common/oq_voter.sv @ROOT@/rtl/common/oq_tmr_reg.sv @ROOT@/rtl/common/oq_sync.sv @GATE@ --top oq_bridge
prep -flatten -top oq_bridge
memory_map
sim -clock i_bx_clk -clock i_per_clk -resetn i_bx_rst_n -resetn i_per_rst_n -n 1 -w
opt_merge
opt -keepdc
opt_merge
read_verilog -sv @ROOT@/mutants/equivalence/oq_bridge_ratio.sv
hierarchy -top oq_bridge_ratio
proc
flatten
opt_clean

[match *]
gold-nomatch bx_*
gate-nomatch bx_*
gold-nomatch per_*
gate-nomatch per_*
gold-nomatch u_*
gate-nomatch u_*
gold-nomatch count_r
gate-nomatch count_r

[strategy sby]
use sby
depth 4
engine abc pdr
option multiclock on
xprop off
