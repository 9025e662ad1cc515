`verilator_config

// Only the design is measured
coverage_off -file "dv/*"
coverage_off -file "rtl/assert/*"
coverage_off -file "rtl/macros/*"

// Every entry of the generated tables is a case item ending in return, which Verilator does not
// count. The construct bench checks the tables through the frozen sets and interleavers it reads.
coverage_off -file "rtl/rwb_construct_rom.sv"
