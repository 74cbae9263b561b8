rtl/cnm_pkg.sv
rtl/cnm_sync.sv
rtl/cnm_ret_ctrl.sv
dv/retctl/tb_cnm_ret_ctrl.sv
