set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK BY CORNER
# Recovery and removal are the late and early checks of the asynchronous path group. A design
# whose resets are all untimed has none, which is written as none and fails the layout check
# unless the unit's rst_n is the chip's own reset.
proc async_slack {corner delay} {
  set paths [find_timing_paths -path_group asynchronous -path_delay $delay -corner $corner \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
  puts $report [format "corner %s recovery_ps %s removal_ps %s" $corner \
    [async_slack $corner max] [async_slack $corner min]]
}

# WIRING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
# The wiring count comes from a hook of the router's own, and is left out without one, which
# fails the layout check.
if {[info exists ::env(WIRING_HOOK)] && $::env(WIRING_HOOK) ne ""} {
  source $::env(WIRING_HOOK)
  puts $report "wiring_faults [wiring_faults]"
}

# PORTS
# The port delays are checked against this list in the written SDC, because a port that drives
# nothing has no path to report.
foreach port [get_ports *] {
  puts $report "port [get_property $port direction] [get_full_name $port]"
}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    puts $report "clock_port [get_full_name $source]"
  }
}
close $report
write_sdc $::env(REPORTS_DIR)/6_signoff.sdc
