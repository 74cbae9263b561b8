# The bank port, its arrays and the pair's spare return the last functional write of every data word, through a migration's spare operations and map switch
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal clock.v
read_slang -D SYNTHESIS cnm_pkg.sv cnm_clock_gate.sv cnm_io_shift.sv cnm_strobe_port.sv cnm_compare_slot.sv macros.sv cnm_ram_repairable.sv cnm_collar.sv cnm_bank_port.sv cnm_spare_array.sv read_write_bank.sv --top cnm_fml_read_write_bank
prep -flatten -top cnm_fml_read_write_bank
cutpoint c:u_bp.g_tag* c:u_bp.g_sf* c:u_bp.g_slot* c:u_bp.u_tag_port* c:u_bp.u_sf_port*
opt_clean
memory_map
opt_clean
setundef -undriven -anyseq

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_clock_gate.sv
../../rtl/cnm_io_shift.sv
../../rtl/cnm_strobe_port.sv
../../rtl/cnm_compare_slot.sv
../../rtl/cnm_ram_repairable.sv
../../rtl/cnm_collar.sv
../../rtl/cnm_bank_port.sv
../../rtl/cnm_spare_array.sv
macros.sv
read_write_bank.sv
clock.v
