rtl/cnm_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/models/fakeram_256x64.sv
rtl/cnm_ram_sp.sv
rtl/cnm_repair_dist.sv
dv/repair/cnm_repair_tb_pkg.sv
dv/repair/tb_cnm_repair_dist.sv
