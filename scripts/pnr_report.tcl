source $::env(SCRIPTS_DIR)/load.tcl

proc give_up { message } {
  puts "pnr: $message"
  exit 1
}

proc read_report { name } {
  if { ![file readable $name] } {
    give_up "missing $name"
  }
  set file [open $name]
  set text [read $file]
  close $file
  return $text
}

# Last value of a metric in the flow's JSON, which repeats a key per step
proc metric { text key } {
  set values [regexp -all -inline -line "^\\s*\"$key\": (.*?),?\\s*\$" $text]
  if { [llength $values] < 2 } {
    give_up "no $key in the metrics"
  }
  set value [lindex $values end]
  if { ![string is double -strict $value] } {
    give_up "cannot parse $key: $value"
  }
  return $value
}

# FLOW REPORTS
set metrics [read_report $::env(LOG_DIR)/6_report.json]
set stdcells [metric $metrics finish__design__instance__count__stdcell]
set taps [metric $metrics finish__design__instance__count__class:tap_cell]
set cells [expr { int($stdcells - $taps) }]
set core_area [metric $metrics finish__design__core__area]
set utilization [expr { 100.0 * [metric $metrics finish__design__instance__utilization] }]
set flow_setup [metric $metrics finish__timing__setup__ws]
set flow_hold [metric $metrics finish__timing__hold__ws]

set drc_text [read_report $::env(REPORTS_DIR)/5_route_drc.rpt]
set drc_count [regexp -all -line {^\s*violation type:} $drc_text]
set route_log [read_report $::env(LOG_DIR)/5_2_route.log]
set counts [regexp -all -inline {Number of violations = (\d+)\.} $route_log]
if { [llength $counts] < 2 } {
  give_up "no violation count in the router log"
}
set route_count [lindex $counts end]
if { $drc_count != $route_count } {
  give_up "the DRC report lists $drc_count violations and the router log $route_count"
}

# FINAL DATABASE
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# A net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

# RESULTS
if { [lsort $::env(CORNERS)] ne {BC WC} } {
  give_up "corners are $::env(CORNERS), not WC and BC"
}
set failed [expr { $unrouted > 0 || $drc_count > 0 || $flow_setup < 0 || $flow_hold < 0 }]
puts [format "cells %d, core area %.1f um^2, utilization %.1f%%" $cells $core_area $utilization]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack -corner $corner $min_max]
    set total [total_negative_slack -corner $corner $min_max]
    # With no clocked path the slack comes back as a huge number
    if { abs($worst) > 1e6 } {
      give_up "$corner $check: no timed path"
    }
    puts [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps" \
      $corner $check $worst $total]
    if { $worst < 0 } {
      set failed 1
    }
  }
}
puts "unrouted nets $unrouted, router DRC violations $drc_count"
puts [format "flow metrics, worst of the corners: setup %.1f ps, hold %.1f ps" \
  $flow_setup $flow_hold]
if { $failed } {
  give_up FAIL
}
puts "pnr: pass"
