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
# At the top rst_n only clears the two synchronizer flops and is released through them, so it is
# not timed. A unit synthesized alone sees the synchronized reset on the same port, and its tree
# is timed only after placement. The RAM wrappers have no reset port.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
