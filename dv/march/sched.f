rtl/cnm_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_sched.sv
dv/march/tb_cnm_sched.sv
