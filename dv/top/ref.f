rtl/cnm_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/ref/cnm_ref_pkg.sv
dv/top/tb_ref_check.sv
