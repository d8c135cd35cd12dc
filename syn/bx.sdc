# =============================================================================
# bx.sdc : unit constraints at the 40 MHz bunch-crossing clock
# =============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
set bx_period      25000
set bx_in_max      [expr {0.30 * $bx_period}]
set bx_in_min      100
set bx_out_max     [expr {0.30 * $bx_period}]
set bx_out_min     -100

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name bx_clk -period $bx_period [get_ports i_clk]
set_clock_uncertainty 100 [get_clocks bx_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Each port keeps 30 % of the period for the neighbouring unit, as at the top
set unit_inputs [all_inputs -no_clocks]

set_input_delay  -max $bx_in_max  -clock bx_clk $unit_inputs
set_input_delay  -min $bx_in_min  -clock bx_clk $unit_inputs
set_output_delay -max $bx_out_max -clock bx_clk [all_outputs]
set_output_delay -min $bx_out_min -clock bx_clk [all_outputs]
