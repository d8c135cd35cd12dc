# =============================================================================
# pnr.sdc : layout constraints of oq_top and its units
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
set ocv_early      0.90
set ocv_late       1.10

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

# oq_top has both clocks. A unit run has one i_clk, which is the bx clock for
# the units of the bx domain and the periphery clock for the others.
set bx_units {oq_column oq_fastcmd oq_slowctrl}

if {[llength [get_ports -quiet i_per_clk]] > 0} {
  set bx_clock_port  [get_ports i_bx_clk]
  set per_clock_port [get_ports i_per_clk]
} elseif {$::env(DESIGN_NAME) in $bx_units} {
  set bx_clock_port  [get_ports i_clk]
  set per_clock_port {}
} else {
  set bx_clock_port  {}
  set per_clock_port [get_ports i_clk]
}

# The clock uncertainty is the figure of synthesis and holds for setup. A
# hold check launches and captures on the same clock edge, so jitter cancels
# in it (timing exception). Hold is checked instead against on-chip variation
# of 10 %, with every early delay of the clock and data paths derated by
# ocv_early and every late delay of the clock paths by ocv_late. The common
# part of the launch and capture clock paths is not derated.
if {[llength $bx_clock_port] > 0} {
  create_clock -name bx_clk -period $bx_period $bx_clock_port
  set_clock_uncertainty -setup 100 [get_clocks bx_clk]
}
if {[llength $per_clock_port] > 0} {
  create_clock -name per_clk -period $per_period $per_clock_port
  set_clock_uncertainty -setup 50 [get_clocks per_clk]
}
set_timing_derate -early $ocv_early
set_timing_derate -late $ocv_late -clock

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

# The clocks are asynchronous, and every crossing goes through the dual-clock
# FIFO, the register bridge or the synchronizer wrapper. A crossing gets one
# periphery period without clock latency, which keeps a Gray pointer to one
# changing bit at each capture and FIFO data ahead of its pointer. Its minimum
# delay is 0, because the edges of unrelated clocks have no hold relation.
if {[llength $bx_clock_port] > 0 && [llength $per_clock_port] > 0} {
  set cross_max $per_period

  set_max_delay -ignore_clock_latency $cross_max -from [get_clocks bx_clk]  -to [get_clocks per_clk]
  set_max_delay -ignore_clock_latency $cross_max -from [get_clocks per_clk] -to [get_clocks bx_clk]
  set_min_delay -ignore_clock_latency 0          -from [get_clocks bx_clk]  -to [get_clocks per_clk]
  set_min_delay -ignore_clock_latency 0          -from [get_clocks per_clk] -to [get_clocks bx_clk]

  # The periphery samples the bridge's register image without a synchronizer
  # two synchronizer stages after the request, so the image must settle
  # within two periphery periods. The image is found at any depth, because
  # the bridge is a module of its own in the netlist of oq_top, and a pattern
  # that names nothing stops the run rather than leaving the limit out.
  set image_max [expr {2 * $per_period}]
  set image_cells [get_cells -quiet -hierarchical {*u_per_shadow*copy*}]
  if {[llength $image_cells] == 0} {
    error "pnr.sdc: no register of the bridge's image found"
  }
  set_max_delay -ignore_clock_latency $image_max -from [get_clocks bx_clk] -to $image_cells
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The I2C lines and the chip identifier are asynchronous or static and are
# synchronized inside. They take the bx delays so that every port has a limit.
if {[llength $bx_clock_port] > 0 && [llength $per_clock_port] > 0} {
  set bx_inputs   [get_ports {i_bx_rst_n i_discriminator* i_fine_time* i_fastcmd* i_chip_id* i_scl i_sda}]
  set bx_outputs  [get_ports {o_sda_low o_fastcmd_locked}]
  set per_inputs  [get_ports {i_per_rst_n}]
  set per_outputs [get_ports {o_lane_data*}]
} elseif {[llength $bx_clock_port] > 0} {
  set bx_inputs   [all_inputs -no_clocks]
  set bx_outputs  [all_outputs]
  set per_inputs  {}
  set per_outputs {}
} else {
  set bx_inputs   {}
  set bx_outputs  {}
  set per_inputs  [all_inputs -no_clocks]
  set per_outputs [all_outputs]
}

if {[llength $bx_inputs] > 0} {
  set_input_delay  -max $bx_in_max  -clock bx_clk $bx_inputs
  set_input_delay  -min $bx_in_min  -clock bx_clk $bx_inputs
}
if {[llength $bx_outputs] > 0} {
  set_output_delay -max $bx_out_max -clock bx_clk $bx_outputs
  set_output_delay -min $bx_out_min -clock bx_clk $bx_outputs
}
if {[llength $per_inputs] > 0} {
  set_input_delay  -max $per_in_max  -clock per_clk $per_inputs
  set_input_delay  -min $per_in_min  -clock per_clk $per_inputs
}
if {[llength $per_outputs] > 0} {
  set_output_delay -max $per_out_max -clock per_clk $per_outputs
  set_output_delay -min $per_out_min -clock per_clk $per_outputs
}

# The discriminators and the TDCs are driven by the pixels' front ends, which
# sit with their column and take no clock from the chip's clock input, so
# their delays are taken from the bx clock at the column's clock pin (timing
# exception). Against the ideal edge, the tree's insertion delay at the column
# pins would need a hold repair of tens of buffers on every such input.
if {[llength $bx_clock_port] > 0 && [llength $per_clock_port] > 0} {
  set columns [get_cells -quiet -filter "ref_name == oq_column" *]
  if {[llength $columns] == 0} {
    error "pnr.sdc: no column of oq_top found"
  }
  foreach column $columns {
    set clock_pin [get_pins -of_objects $column -filter "lib_pin_name == i_clk"]
    set discriminator_pins [get_pins -of_objects $column -filter "lib_pin_name =~ i_discriminator*"]
    set discriminator_ports [get_ports -quiet -of_objects [get_nets -of_objects $discriminator_pins]]
    set fine_time_pins [get_pins -of_objects $column -filter "lib_pin_name =~ i_fine_time*"]
    set fine_time_ports [get_ports -quiet -of_objects [get_nets -of_objects $fine_time_pins]]
    if {[llength $clock_pin] != 1 || [llength $discriminator_ports] == 0 || [llength $fine_time_ports] == 0} {
      error "pnr.sdc: no clock pin, discriminator or fine time ports of [get_name $column]"
    }
    set front_end_ports [concat $discriminator_ports $fine_time_ports]
    set_input_delay -max $bx_in_max -clock bx_clk -reference_pin $clock_pin $front_end_ports
    set_input_delay -min $bx_in_min -clock bx_clk -reference_pin $clock_pin $front_end_ports
  }
}
