rtl/cnm_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/models/fakeram7_256x32.sv
rtl/cnm_ram_sp.sv
rtl/cnm_result_file.sv
dv/repair/tb_cnm_result_file.sv
