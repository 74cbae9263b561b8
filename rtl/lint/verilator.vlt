`verilator_config

// Macro declarations: black boxes with no body, whose outputs come from the PDK macro
lint_off -rule UNDRIVEN -file "*syn/cnm_macros.sv"
lint_off -rule UNUSEDSIGNAL -file "*syn/cnm_macros.sv"
lint_off -rule DECLFILENAME -file "*syn/cnm_macros.sv"

// Package constants: each unit and build uses only some of them, and the
// factory build reads the online package only for the core's field-only types
lint_off -rule UNUSEDPARAM -file "*rtl/cnm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cnm_online_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cnm_rec_pkg.sv"
