# CLOCK
set clock_period 2353
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# PORT DELAYS
# External logic takes a fifth of the period on each side, and at least 50 ps on inputs.
set input_max [expr {$clock_period * 0.2}]
set output_max [expr {$clock_period * 0.2}]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# RESET
# The chip's rst_n clears only the synchronizer's two flops and is released through them, so it is
# not timed where the synchronizer is part of the design (the top, or rwb_reset_sync alone).
# Below it, rst_n carries the synchronized reset, which clears the control flops of a unit
# asynchronously and is released on a clock edge. The release is timed at recovery and removal
# against a budget. The synchronizer must put it on its output within reset_sync_out_max of the
# edge, and every unit must take it from reset_in_min to reset_in_max after the edge, which
# leaves the top's reset tree the difference. The RAM wrappers have no reset port.
set reset_sync_out_max [expr {$clock_period * 0.2}]
set reset_in_max [expr {$clock_period * 0.5}]
set reset_in_min 50

set reset_port [get_ports -quiet rst_n]
set sync_output [get_ports -quiet rst_sync_n]
set sync_cells [get_cells -quiet u_reset_sync.*]
if {[llength $sync_output] > 0 || [llength $sync_cells] > 0} {
  set_false_path -from $reset_port
} elseif {[llength $reset_port] > 0} {
  set_input_delay -max $reset_in_max -clock clk $reset_port
  set_input_delay -min $reset_in_min -clock clk $reset_port
}
if {[llength $sync_output] > 0} {
  set_output_delay -max [expr {$clock_period - $reset_sync_out_max}] -clock clk $sync_output
}
