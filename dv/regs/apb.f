rtl/cnm_pkg.sv
rtl/cnm_apb.sv
rtl/cnm_reg_arb.sv
rtl/cnm_regs.sv
dv/regs/tb_regs_dut.sv
dv/regs/tb_regs_apb.sv
