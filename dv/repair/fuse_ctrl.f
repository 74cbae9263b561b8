rtl/cnm_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/models/fakeram_256x64.sv
dv/models/cnm_efuse_model.sv
rtl/cnm_ram_sp.sv
rtl/cnm_misr.sv
rtl/cnm_repair_dist.sv
rtl/cnm_fuse_ctrl.sv
dv/repair/cnm_repair_tb_pkg.sv
dv/repair/tb_cnm_fuse_ctrl.sv
