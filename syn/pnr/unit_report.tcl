# Unit figures at each corner

set report_name $::env(REPORTS_DIR)/6_unit.rpt
set report [open $report_name w]

# Record the worst slack and total negative slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set slack [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check $slack $total]
  }
}

# Record the worst recovery and removal slack of each corner
# These checks are part of the setup and hold figures above and are given apart here.
set async_pins [all_registers -async_pins]
puts $report "async pins [llength $async_pins]"
foreach corner $::env(CORNERS) {
  foreach {check side} {recovery max removal min} {
    if {[llength $async_pins] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set paths [find_timing_paths -to $async_pins -path_delay $side -corner $corner \
                 -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "slack $corner $check unconstrained"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $report [format "slack %s %s worst %.2f" $corner $check $slack]
  }
}

# Count routed and unrouted signal nets
# A signal net with two or more pins and no wire was left unrouted by the router.
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts $report "unrouted [$net getName]"
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted_nets"

# Count logic cells and macros, leaving out fill, tap and other physical cells
set logic_cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE" && [llength [$inst getITerms]] > 0
            && ![$master isFiller] && ![string match TAP* [$master getName]]} {
    incr logic_cells
  }
}
puts $report "cells logic $logic_cells macros $macros"

# Keep the worst paths of each corner beside the figures
foreach corner $::env(CORNERS) {
  puts $report "paths $corner"
  close $report
  report_checks -path_delay max -corner $corner -format full_clock_expanded >> $report_name
  report_checks -path_delay min -corner $corner -format full_clock_expanded >> $report_name
  if {[llength $async_pins] > 0} {
    report_checks -to $async_pins -path_delay min_max -corner $corner \
      -format full_clock_expanded >> $report_name
  }
  set report [open $report_name a]
}
puts $report "end"
close $report
