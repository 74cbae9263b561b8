# Remap never selects a failing resource nor a mapped-out array, under chain shifts, entry and map loads and resets
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal clock.v
read_slang -D SYNTHESIS cnm_pkg.sv cnm_clock_gate.sv cnm_io_shift.sv cnm_strobe_port.sv cnm_compare_slot.sv cnm_macros.sv cnm_ram_repairable.sv cnm_collar.sv cnm_bank_port.sv cnm_spare_array.sv remap.sv --top cnm_fml_remap
prep -flatten -top cnm_fml_remap
setundef -undriven -anyseq

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_clock_gate.sv
../../rtl/cnm_io_shift.sv
../../rtl/cnm_strobe_port.sv
../../rtl/cnm_compare_slot.sv
../../syn/cnm_macros.sv
../../rtl/cnm_ram_repairable.sv
../../rtl/cnm_collar.sv
../../rtl/cnm_bank_port.sv
../../rtl/cnm_spare_array.sv
remap.sv
clock.v
