# DESIGN
foreach lib $::env(SX_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SX_NETLIST)
link_design $::env(SX_TOP)
read_sdc $::env(SX_SDC)

# Resets are unbuffered before placement, so recovery and removal are left out.
set sta_recovery_removal_checks_enabled 0

# ENDPOINTS
# Every endpoint with its own worst path. The unit is the first part of the
# instance name, which is a hierarchical instance in a netlist that keeps
# the units and a prefix before the first dot in a flat one.
set ends [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint]
if { [llength $ends] == 0 } {
  puts "sta: no timed endpoint"
  exit 1
}

proc unit_of { pin } {
  set name [get_full_name $pin]
  regsub {^g_[A-Za-z0-9_]+[/.]} $name {} name
  if { [regexp {^([^/.]+)[/.]} $name -> unit] && [string match u_* $unit] } {
    return $unit
  }
  if { [llength [get_ports -quiet $name]] } {
    return ports
  }
  return other
}

set worst 0
set total 0
foreach end $ends {
  set pin [get_property $end endpoint]
  set slack [get_property $end slack]
  set unit [unit_of $pin]
  if { ![info exists unit_worst($unit)] } {
    set unit_worst($unit) $slack
    set unit_pin($unit) $pin
    set unit_total($unit) 0
    set unit_fail($unit) 0
    set unit_ends($unit) 0
  }
  incr unit_ends($unit)
  if { $slack < $unit_worst($unit) } {
    set unit_worst($unit) $slack
    set unit_pin($unit) $pin
  }
  if { $slack < 0 } {
    set unit_total($unit) [expr { $unit_total($unit) + $slack }]
    incr unit_fail($unit)
    set total [expr { $total + $slack }]
  }
  if { $slack < $worst } {
    set worst $slack
  }
}

# REPORT
set report [open $::env(SX_REPORT) w]
puts [format "%-8s %10s %12s %9s %8s  %s" unit "slack ps" "TNS ps" endpoints failing "worst path"]
foreach unit [lsort [array names unit_worst]] {
  set path [lindex [find_timing_paths -path_delay max -to $unit_pin($unit)] 0]
  set from [get_full_name [get_property $path startpoint]]
  set line [format "%-8s %10.1f %12.1f %9d %8d  %s -> %s" $unit \
    $unit_worst($unit) $unit_total($unit) $unit_ends($unit) $unit_fail($unit) \
    $from [get_full_name $unit_pin($unit)]]
  puts $line
  puts $report "== $unit"
  close $report
  report_checks -path_delay max -to $unit_pin($unit) -fields {fanout cap slew} -digits 1 \
    >> $::env(SX_REPORT)
  set report [open $::env(SX_REPORT) a]
}
close $report
puts [format "WNS %.1f ps, TNS %.1f ps, %d endpoints, clock period %.0f ps" \
  [expr { min($worst, 0) }] $total [llength $ends] [get_property [get_clocks core_clock] period]]
puts "worst path of every unit: $::env(SX_REPORT)"
if { $worst < 0 } {
  puts "timing not met"
  exit 1
}
