# =============================================================================
# slack_report.tcl : routed nets and slack per corner and clock
# =============================================================================

set report_file $::env(REPORTS_DIR)/6_pnr_summary.rpt
set channel [open $report_file w]

# Routed nets
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $channel "signal_nets $signal_nets"
puts $channel "routed_nets $routed_nets"
puts $channel "wiring_faults [check_wiring]"

# Worst slack per corner and clock
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
                   -to [get_clocks $name] -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        set slack none
      } else {
        set slack [format %.1f [get_property [lindex $paths 0] slack]]
      }
      puts $channel "slack $check $corner $name $slack"
    }
  }
}
close $channel

# Failing paths, for the designers
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -slack_max 0 \
      -fields {fanout} > $::env(REPORTS_DIR)/6_failing_${check}_$corner.rpt
  }
}
