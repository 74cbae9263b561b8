`verilator_config

// Line and branch points of the testbench are never reported and slow the
// models down, so only rtl/ and the cover modules keep theirs
coverage_off -file "dv/*"
coverage_on -file "dv/coverage/*"
