# =============================================================================
# top.sdc : oq_top clocks and port delays
# =============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
set bx_period      25000
set per_period     2604

set bx_in_max      [expr {0.30 * $bx_period}]
set bx_in_min      100
set bx_out_max     [expr {0.30 * $bx_period}]
set bx_out_min     -100
set per_in_max     [expr {0.30 * $per_period}]
set per_in_min     50
set per_out_max    [expr {0.30 * $per_period}]
set per_out_min    -50

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

create_clock -name bx_clk  -period $bx_period  [get_ports i_bx_clk]
create_clock -name per_clk -period $per_period [get_ports i_per_clk]
set_clock_uncertainty 100 [get_clocks bx_clk]
set_clock_uncertainty 50  [get_clocks per_clk]

# The two clocks are asynchronous. Every crossing goes through the dual-clock
# FIFO, the register bridge or the synchronizer wrapper, so the paths between
# the domains get a maximum delay without clock latency in place of a clock
# group. One periphery period keeps a Gray pointer to one changing bit at each
# capture, and keeps FIFO data ahead of the pointer that announces it.
set cross_max      $per_period
set_max_delay -ignore_clock_latency $cross_max -from [get_clocks bx_clk]  -to [get_clocks per_clk]
set_max_delay -ignore_clock_latency $cross_max -from [get_clocks per_clk] -to [get_clocks bx_clk]

# The bridge holds the register image stable from before its request rises
# until the acknowledge returns, and the periphery samples it without a
# synchronizer once the request has passed two synchronizer stages. The image
# must therefore settle within those two periphery periods.
#
# The image is looked up both flat and inside the bridge, because the layout
# build keeps the bridge as a module. A lookup that finds neither raises an
# error, which fails the run, rather than leaving the limit out.
set image_max      [expr {2 * $per_period}]
set image_cells    [get_cells -quiet {u_bridge.u_per_shadow.copy*}]
if {[llength $image_cells] == 0} {
  set image_cells  [get_cells -quiet {u_bridge/u_per_shadow.copy*}]
}
if {[llength $image_cells] == 0} {
  error "top.sdc: no register of the bridge's image found"
}
set_max_delay -ignore_clock_latency $image_max -from [get_clocks bx_clk] -to $image_cells

# -----------------------------------------------------------------------------
# bx domain ports
# -----------------------------------------------------------------------------

# The I2C lines and the chip identifier are asynchronous or static, and are
# synchronized inside. They get the bx delays so that every port has a limit.
# The fine time is sampled by the pixels with the discriminators.
set bx_inputs  [get_ports {i_bx_rst_n i_discriminator* i_fine_time* i_fastcmd* i_chip_id* i_scl i_sda}]
set bx_outputs [get_ports {o_sda_low o_fastcmd_locked}]

set_input_delay  -max $bx_in_max  -clock bx_clk $bx_inputs
set_input_delay  -min $bx_in_min  -clock bx_clk $bx_inputs
set_output_delay -max $bx_out_max -clock bx_clk $bx_outputs
set_output_delay -min $bx_out_min -clock bx_clk $bx_outputs

# -----------------------------------------------------------------------------
# Periphery ports
# -----------------------------------------------------------------------------

set per_inputs  [get_ports {i_per_rst_n}]
set per_outputs [get_ports {o_lane_data*}]

set_input_delay  -max $per_in_max  -clock per_clk $per_inputs
set_input_delay  -min $per_in_min  -clock per_clk $per_inputs
set_output_delay -max $per_out_max -clock per_clk $per_outputs
set_output_delay -min $per_out_min -clock per_clk $per_outputs
