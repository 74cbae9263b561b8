rtl/cnm_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/bfm/cnm_pm_bfm.sv
dv/vinfra/cnm_vinfra_pm_tb.sv
