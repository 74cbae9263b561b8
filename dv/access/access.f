rtl/cnm_pkg.sv
rtl/cnm_sync.sv
rtl/cnm_tap.sv
rtl/cnm_tck_cdc.sv
rtl/cnm_regs.sv
dv/bfm/cnm_tap_bfm.sv
dv/access/tb_access_dut.sv
dv/access/tb_access.sv
