# Functional reads return the last functional write, whatever the online engine does
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal clock.v
read_slang -D SYNTHESIS cnm_pkg.sv cnm_online_pkg.sv cnm_clock_gate.sv cnm_io_shift.sv cnm_strobe_port.sv cnm_compare_slot.sv macros.sv cnm_ram_repairable.sv cnm_collar.sv cnm_bank_port.sv cnm_online_port.sv read_write.sv --top cnm_fml_read_write
prep -flatten -top cnm_fml_read_write
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_online_pkg.sv
../../rtl/cnm_clock_gate.sv
../../rtl/cnm_io_shift.sv
../../rtl/cnm_strobe_port.sv
../../rtl/cnm_compare_slot.sv
../../rtl/cnm_ram_repairable.sv
../../rtl/cnm_collar.sv
../../rtl/cnm_bank_port.sv
../../rtl/cnm_online_port.sv
macros.sv
read_write.sv
clock.v
