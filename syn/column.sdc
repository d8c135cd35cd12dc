# =============================================================================
# column.sdc : one matrix column at the 40 MHz bunch-crossing clock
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

# The same budgets as the bx ports of top.sdc, so that a column timed alone
# and the column boundary of the top run meet in the middle
set column_inputs [all_inputs -no_clocks]

set_input_delay  -max $bx_in_max  -clock bx_clk $column_inputs
set_input_delay  -min $bx_in_min  -clock bx_clk $column_inputs
set_output_delay -max $bx_out_max -clock bx_clk [all_outputs]
set_output_delay -min $bx_out_min -clock bx_clk [all_outputs]
