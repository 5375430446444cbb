# WORST PATHS
set report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

proc worst_path {report check corner delay args} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    puts $report "$check $corner none"
    return
  }
  set path [lindex $paths 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $report [format "%s %s %.1f %s %s" $check $corner [get_property $path slack] $start $end]
}

foreach corner $::env(CORNERS) {
  worst_path $report setup $corner max
  worst_path $report hold $corner min
}

# RESET
# Recovery and removal, and any reset to output path, as timed from the
# clock tree step on
set reset [get_ports -quiet rst_ni]
if {[llength [get_pins -quiet -of_objects [get_nets -quiet rst_ni]]] > 0} {
  foreach corner $::env(CORNERS) {
    worst_path $report reset_setup $corner max -from $reset
    worst_path $report reset_hold $corner min -from $reset
  }
} else {
  puts $report "reset unused"
}

# ROUTING
# Signal nets with two or more terminals and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

close $report
