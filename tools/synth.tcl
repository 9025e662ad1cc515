proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth: $name is not set"
    exit 2
  }
  return [string trim $::env($name)]
}

set top [setting SYNTH_TOP]
set out_dir [setting SYNTH_OUT]
set sdc_file [setting SYNTH_SDC]
set liberty_files [setting SYNTH_LIBS]
set lef_files [setting SYNTH_LEFS]
set dont_use [setting SYNTH_DONT_USE]
set sources [setting SYNTH_SOURCES]
set library_dirs [setting SYNTH_LIBRARY_DIRS]
set threads [setting SYNTH_THREADS]
set effort [setting SYNTH_EFFORT]
set stages_dir [expr {[info exists ::env(SYNTH_STAGES)] ? [string trim $::env(SYNTH_STAGES)] : ""}]

file mkdir $out_dir

# LIBRARIES
# The standard cells must come first because the first library sets the units (ps), and the
# macros' Liberty files are in ns.
read_liberty -dont_use $dont_use $liberty_files
read_lef $lef_files

# DESIGN
# A unit for the equivalence check keeps the polarity of every register, so that the checker can
# pair them. The whole top is not checked and is left free.
if {$stages_dir ne ""} {
  set_design_rules -same_polarity
}
set rtl_options [list -top $top -ignore_assertions]
foreach dir $library_dirs {
  lappend rtl_options -library_dir $dir
}
read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc_file

# SYNTHESIS
# The stages, where asked for, guide the equivalence check and leave the netlist as it is.
set_thread_count $threads
set synth_options [list -effort $effort]
if {$stages_dir ne ""} {
  file delete -force $stages_dir
  lappend synth_options -stages $stages_dir
}
synthesize {*}$synth_options

# REPORTS
# Every slack is taken at the period of the constraints, so that a clock out of reach is never
# reported at a relaxed period.
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_checks -as_given -digits 1 > $out_dir/worst_path.txt
report_checks -as_given -digits 1 -from [all_registers] -to [all_registers -data_pins] \
  > $out_dir/worst_register_path.txt
report_checks -as_given -digits 1 -path_count 40 -format end > $out_dir/endpoints.txt
report_checks -as_given -digits 1 -to [all_registers -async_pins] > $out_dir/recovery_path.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types -digits 1 > $out_dir/design_rules.txt
write_netlist $out_dir/$top.v

# SLACK BY BLOCK
# Register inputs are grouped by the leading instances of their names (u_*), so a generate block
# or a RAM below a unit counts with the unit.
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set levels {}
  foreach level [lrange [split $name .] 0 end-1] {
    if {![string match u_* $level]} {
      break
    }
    lappend levels $level
  }
  set block [expr {[llength $levels] > 0 ? [join $levels .] : $top}]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  if {![info exists block_slack($block)] || $slack < $block_slack($block)} {
    set block_slack($block) $slack
    set block_pin($block) $name
  }
  if {![info exists block_failing($block)]} {
    set block_failing($block) 0
  }
  if {$slack < 0} {
    incr block_failing($block)
  }
}
set block_report [open $out_dir/slack_by_block.txt w]
puts $block_report [format "%-48s %10s %8s  %s" block slack_ps failing "worst register input"]
foreach block [lsort [array names block_slack]] {
  puts $block_report [format "%-48s %10.1f %8d  %s" $block $block_slack($block) \
    $block_failing($block) $block_pin($block)]
}
close $block_report

# SUMMARY
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc fail {message} {
  puts stderr "synth: $message"
  exit 1
}

proc result_value {text name} {
  if {![regexp -line "^$name\\s+(\\S+)\\s*\$" $text -> value]} {
    fail "no '$name' in results.txt"
  }
  return $value
}

# Levels count the cells after the launching register or port. A unit without registers has no
# register path, which is written as none.
proc path_summary {path {optional 0}} {
  set text [read_text $path]
  if {![regexp -line {^Endpoint (\S+), slack (\S+)} $text -> endpoint slack]} {
    if {$optional && [llength [all_registers]] == 0} {
      return [list none none none none]
    }
    fail "no endpoint in [file tail $path]"
  }
  if {![regexp -line {^Startpoint (\S+),} $text -> startpoint]} {
    fail "no startpoint in [file tail $path]"
  }
  set levels 0
  foreach line [split $text "\n"] {
    if {[regexp {(\S+) -> \S+ \(} $line -> from_pin] && $from_pin ne $startpoint} {
      incr levels
    }
  }
  return [list $startpoint $endpoint $slack $levels]
}

# Recovery is timed like setup. A design whose resets are all untimed (the top's rst_n, or a unit
# under the false path) has no recovery path, which is written as none.
proc recovery_slack {path} {
  if {[regexp -line {^Endpoint \S+, slack (\S+)} [read_text $path] -> slack]} {
    return $slack
  }
  return none
}

set results [read_text $out_dir/results.txt]
set cells [result_value $results cells]
set registers [result_value $results registers]
set area [result_value $results area]
set tns [result_value $results {total negative slack}]
set worst_slack [format %.1f [worst_slack -as_given]]
if {$worst_slack >= 1e29} {
  fail "no timed path"
}

set macros 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macros
  }
}

lassign [path_summary $out_dir/worst_path.txt] start end slack levels
set register_path [path_summary $out_dir/worst_register_path.txt 1]

set summary [open $out_dir/summary.txt w]
puts $summary "unit $top"
puts $summary "cells $cells"
puts $summary "registers $registers"
puts $summary "macros $macros"
puts $summary "area_um2 $area"
puts $summary "worst_slack_ps $worst_slack"
puts $summary "tns_ps $tns"
puts $summary "worst_start $start"
puts $summary "worst_end $end"
puts $summary "worst_levels $levels"
puts $summary "register_start [lindex $register_path 0]"
puts $summary "register_end [lindex $register_path 1]"
puts $summary "register_slack_ps [lindex $register_path 2]"
puts $summary "register_levels [lindex $register_path 3]"
puts $summary "recovery_slack_ps [recovery_slack $out_dir/recovery_path.txt]"
close $summary
