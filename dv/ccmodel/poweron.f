rtl/cnm_pkg.sv
rtl/cnm_lbist_pkg.sv
dv/ref/cnm_ref_lbist_pkg.sv
dv/ref/cnm_ref_cc_pkg.sv
dv/ccmodel/tb_cc_poweron_gen.sv
