# =============================================================================
# synth.tcl : gatesyn synthesis and timing of one top
# =============================================================================

set top         ""
set out         ""
set sdc         ""
set effort      medium
set memory_bits ""
set libs        {}
set lists       {}
set defines     {}
set params      {}
set boxes       {}
set keeps       {}

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: unexpected word '$word'"
  }
  switch -- $key {
    top         { set top $value }
    out         { set out $value }
    sdc         { set sdc $value }
    effort      { set effort $value }
    memory_bits { set memory_bits $value }
    lib         { lappend libs $value }
    list        { lappend lists $value }
    define      { lappend defines $value }
    param       { lappend params $value }
    blackbox    { lappend boxes $value }
    keep        { lappend keeps $value }
    default     { error "synth.tcl: unknown key '$key'" }
  }
}

foreach needed {top out sdc} {
  if {[set $needed] eq ""} {
    error "synth.tcl: $needed= is missing"
  }
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

set sources {}
set incdirs {}

proc read_file_list {path} {
  global sources incdirs defines
  if {![file isfile $path]} {
    error "synth.tcl: file list $path not found"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel

  regsub -all -line {//.*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      read_file_list [lindex $words $i]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend incdirs $dir }
      }
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend defines $define }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: option '$word' in $path is not handled"
    } else {
      lappend sources $word
    }
  }
}

foreach list $lists {
  read_file_list $list
}

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

file mkdir $out

foreach lib $libs {
  read_liberty $lib
}

# Fractional-size and scan cells are left to layout, as in the platform setup
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set read_options [list -top $top]
foreach dir $incdirs {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
foreach param $params {
  lappend read_options -parameter $param
}
foreach box $boxes {
  lappend read_options -blackbox $box
}
if {$memory_bits ne ""} {
  set_memory_limit $memory_bits
}
# Keep the polarity of every register so that equivalence checks pair them
set_design_rules -same_polarity

read_rtl {*}$read_options {*}$sources

# Kept modules keep the ports of the text, so that each can be proved
# against its own RTL
if {[llength $keeps] > 0} {
  set_keep_hierarchy -in_place {*}$keeps
}
link_design $top
read_sdc -read_dir [file dirname $sdc] $sdc

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------

synthesize -effort $effort -stages $out/stages

report_results                                    > $out/results.rpt
report_cell_usage                                 > $out/cells.rpt
report_checks -path_count 1                       > $out/worst_path.rpt
report_checks -path_count 50 -slack_max 0         > $out/failing_paths.rpt
report_checks -path_count 2000 -slack_max 0 -format end > $out/failing_ends.rpt
report_estimate -path_count 4                     > $out/estimate.rpt
write_netlist $out/netlist.v

# Worst setup slack of the paths that each clock captures
set clock_slacks {}
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  report_checks -path_count 1 -to [get_clocks $name] > $out/worst_path_$name.rpt
  set channel [open $out/worst_path_$name.rpt]
  set report [read $channel]
  close $channel
  if {![regexp -line {^Endpoint .*, slack (-?[0-9.]+)} $report -> slack]} {
    set slack none
  }
  lappend clock_slacks $name $slack
}

set wns [worst_slack -max]
set tns [total_negative_slack -max]
set channel [open $out/slack.txt w]
puts $channel "worst_setup_slack_ps $wns"
puts $channel "total_negative_slack_ps $tns"
foreach {clock slack} $clock_slacks {
  puts $channel "worst_setup_slack_ps_$clock $slack"
}
close $channel
puts "synth.tcl: $top worst setup slack $wns ps, total negative slack $tns ps"
