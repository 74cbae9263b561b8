`verilator_config

// Macro declarations: black boxes with no body, whose outputs come from the PDK macro
lint_off -rule UNDRIVEN -file "*syn/cnm_macros.sv"
lint_off -rule UNUSEDSIGNAL -file "*syn/cnm_macros.sv"
lint_off -rule DECLFILENAME -file "*syn/cnm_macros.sv"

// Shared package constants: each unit and build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/cnm_pkg.sv"

// BUILD selects the field-only units, which the core does not hold yet
lint_off -rule UNUSEDPARAM -file "*rtl/cnm_mbist_core.sv" -match "*'BUILD'*"
