rtl/cnm_pkg.sv
rtl/cnm_march_rom.sv
rtl/cnm_sync.sv
rtl/cnm_ret_ctrl.sv
rtl/cnm_march.sv
dv/march/tb_cnm_march.sv
