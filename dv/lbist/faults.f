+incdir+dv/lbist
rtl/cnm_pkg.sv
rtl/cnm_lbist_pkg.sv
rtl/cnm_lfsr.sv
rtl/cnm_misr.sv
rtl/cnm_lbist.sv
dv/ref/cnm_ref_lbist_pkg.sv
dv/ref/cnm_ref_cc_pkg.sv
dv/lbist/tb_lbist_faults.sv
