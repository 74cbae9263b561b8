# No array chip enable and no ready port of a bank pair while the supply is not nominal, with the supply handshake controller driving the pair's flag and every input free
[options]
mode prove
depth 4
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal clock.v
read_slang -D SYNTHESIS cnm_pkg.sv cnm_online_pkg.sv cnm_sync.sv cnm_ret_ctrl.sv cnm_clock_gate.sv cnm_io_shift.sv cnm_strobe_port.sv cnm_compare_slot.sv cnm_macros.sv cnm_ram_repairable.sv cnm_collar.sv cnm_bank_port.sv cnm_spare_array.sv cnm_online_port.sv cnm_bank_pair.sv not_nominal.sv --top cnm_fml_not_nominal
prep -flatten -top cnm_fml_not_nominal
opt_clean
setundef -undriven -anyseq

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_online_pkg.sv
../../rtl/cnm_sync.sv
../../rtl/cnm_ret_ctrl.sv
../../rtl/cnm_clock_gate.sv
../../rtl/cnm_io_shift.sv
../../rtl/cnm_strobe_port.sv
../../rtl/cnm_compare_slot.sv
../../syn/cnm_macros.sv
../../rtl/cnm_ram_repairable.sv
../../rtl/cnm_collar.sv
../../rtl/cnm_bank_port.sv
../../rtl/cnm_spare_array.sv
../../rtl/cnm_online_port.sv
../../rtl/cnm_bank_pair.sv
not_nominal.sv
clock.v
