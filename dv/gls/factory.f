rtl/cnm_pkg.sv
rtl/cnm_lbist_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_online_pkg.sv
-f dv/models/models.f
+incdir+dv/top
+incdir+dv/lbist
dv/bfm/cnm_tap_bfm.sv
dv/ref/cnm_ref_pkg.sv
dv/ref/cnm_ref_lbist_pkg.sv
dv/ref/cnm_ref_cc_pkg.sv
dv/topmarch/cnm_march_gen_pkg.sv
dv/vinfra/cnm_march_sim_pkg.sv
dv/bfm/cnm_cache_bfm.sv
dv/gls/cnm_gls_known.sv
dv/gls/bind_factory.sv
+define+CNM_NETLIST
rtl/cnm_clock_gate.sv
rtl/cnm_tp_ctrl.sv
rtl/cnm_tp_obs.sv
dv/lbist/cnm_cc_model.sv
dv/lbist/cnm_cc_hookup.sv
dv/top/cnm_factory_harness.sv
dv/top/tb_factory.sv
