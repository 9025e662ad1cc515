`verilator_config

// The checkers sample rst_n in assertions as well as using it as the asynchronous reset of their
// own flops, which is not a synthesis hazard because no checker is built.
lint_off -rule SYNCASYNCNET -file "*rtl/assert/*"

// The package holds constants for every unit, and a build of one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/rwb_pkg.sv"
