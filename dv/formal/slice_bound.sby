# A slice ends within its retry bound
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions cnm_pkg.sv cnm_online_pkg.sv cnm_lfsr.sv cnm_misr.sv cnm_ram_sp.sv cnm_macros.sv cnm_online_regs.sv cnm_online_lock.sv cnm_online_seq.sv cnm_online_repair.sv cnm_online_migrate.sv cnm_online.sv slice_bound.sv --top cnm_fml_slice_bound
prep -flatten -top cnm_fml_slice_bound
add -assume env_ok
add -assert bound_ok
add -assert lemmas_ok
cutpoint w:u_dut.cfg w:u_dut.init
opt_clean
memory_map
opt_clean
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_online_pkg.sv
../../rtl/cnm_lfsr.sv
../../rtl/cnm_misr.sv
../../rtl/cnm_ram_sp.sv
../../syn/cnm_macros.sv
../../rtl/cnm_online_regs.sv
../../rtl/cnm_online_lock.sv
../../rtl/cnm_online_seq.sv
../../rtl/cnm_online_repair.sv
../../rtl/cnm_online_migrate.sv
../../rtl/cnm_online.sv
slice_bound.sv
