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

// The top modules and the core take the logic BIST power-on settings under the
// parameter names of the specification, which the package also uses for the
// word offsets of the same registers. The offsets are not used in these files.
lint_off -rule VARHIDDEN -file "*rtl/cnm_mbist_factory.sv" -match "*'LBIST_*"
lint_off -rule VARHIDDEN -file "*rtl/cnm_mbist_field.sv" -match "*'LBIST_*"
lint_off -rule VARHIDDEN -file "*rtl/cnm_mbist_core.sv" -match "*'LBIST_*"

// The phase shifter package holds the generator's separation figure beside
// the taps, for the tests, and the logic BIST controller uses only the taps
lint_off -rule UNUSEDPARAM -file "*rtl/cnm_lbist_pkg.sv"

// The session checks read only the fields that have limits. MASK and EXPECT
// take any value.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cnm_pkg.sv" -match "*'cfg'*"
