rtl/cnm_pkg.sv
rtl/cnm_lbist_pkg.sv
rtl/cnm_lfsr.sv
rtl/cnm_misr.sv
rtl/cnm_lbist.sv
dv/ref/cnm_ref_lbist_pkg.sv
dv/lbist/tb_cc_stub.sv
dv/lbist/tb_lbist_pair.sv
dv/lbist/tb_cnm_lbist.sv
