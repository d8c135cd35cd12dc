# =============================================================================
# reset_paths_on.tcl : time the reset nets again after the floorplan
# =============================================================================

if {[llength $::pnr_reset_nets] > 0} {
  unset_path_exceptions -through $::pnr_reset_nets
}
puts "reset_paths_on: [llength $::pnr_reset_nets] reset nets timed again"
