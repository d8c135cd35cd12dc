# =============================================================================
# reset_paths_off.tcl : drop unbuffered reset nets from the floorplan's timing
# =============================================================================

# Reset nets of more than this many loads, named as resets
set ::pnr_reset_fanout 64

set ::pnr_reset_nets {}
foreach net [get_nets -quiet -hierarchical *rst*] {
  set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
  if {[llength $loads] > $::pnr_reset_fanout} {
    lappend ::pnr_reset_nets $net
  }
}

puts "reset_paths_off: [llength $::pnr_reset_nets] reset nets left untimed until placement"
if {[llength $::pnr_reset_nets] > 0} {
  set_false_path -through $::pnr_reset_nets
}
