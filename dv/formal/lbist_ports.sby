# No bank port is ready or takes a request while the logic BIST test mode is set
# The neighbours of the scheduler, the controller and one bank port are free
# inputs, and the macros are black boxes with free read data
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal clock.v
read_slang -D SYNTHESIS cnm_pkg.sv cnm_ra_pkg.sv cnm_lbist_pkg.sv cnm_lfsr.sv cnm_misr.sv cnm_sched.sv cnm_lbist.sv cnm_clock_gate.sv cnm_io_shift.sv cnm_strobe_port.sv cnm_compare_slot.sv cnm_macros.sv cnm_ram_repairable.sv cnm_collar.sv cnm_bank_port.sv lbist_ports.sv --top cnm_fml_lbist_ports
prep -flatten -top cnm_fml_lbist_ports
setundef -undriven -anyseq

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_ra_pkg.sv
../../rtl/cnm_lbist_pkg.sv
../../rtl/cnm_lfsr.sv
../../rtl/cnm_misr.sv
../../rtl/cnm_sched.sv
../../rtl/cnm_lbist.sv
../../rtl/cnm_clock_gate.sv
../../rtl/cnm_io_shift.sv
../../rtl/cnm_strobe_port.sv
../../rtl/cnm_compare_slot.sv
../../syn/cnm_macros.sv
../../rtl/cnm_ram_repairable.sv
../../rtl/cnm_collar.sv
../../rtl/cnm_bank_port.sv
lbist_ports.sv
clock.v
