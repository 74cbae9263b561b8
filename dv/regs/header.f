rtl/cnm_pkg.sv
rtl/cnm_online_pkg.sv
rtl/cnm_rec_pkg.sv
dv/regs/tb_regs_header.sv
dv/regs/regs_header.c
