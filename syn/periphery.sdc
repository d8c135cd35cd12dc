# =============================================================================
# periphery.sdc : unit constraints at the 384 MHz periphery clock
# =============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
set per_period     2604
set per_in_max     [expr {0.20 * $per_period}]
set per_in_min     50
set per_out_max    [expr {0.20 * $per_period}]
set per_out_min    -50

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name per_clk -period $per_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks per_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# A unit port is given a fifth of the period for the logic of the
# neighbouring unit. make synth times the paths across units in full.
set unit_inputs [all_inputs -no_clocks]

set_input_delay  -max $per_in_max  -clock per_clk $unit_inputs
set_input_delay  -min $per_in_min  -clock per_clk $unit_inputs
set_output_delay -max $per_out_max -clock per_clk [all_outputs]
set_output_delay -min $per_out_min -clock per_clk [all_outputs]
