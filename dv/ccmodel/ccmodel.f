+incdir+dv/lbist
-f dv/lbist/cc_model.f
rtl/cnm_lbist_pkg.sv
dv/ref/cnm_ref_lbist_pkg.sv
dv/ref/cnm_ref_cc_pkg.sv
dv/ccmodel/tb_cc_model_pkg.sv
dv/ccmodel/tb_cnm_cc_model.sv
