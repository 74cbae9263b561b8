rtl/cnm_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_online_pkg.sv
-f dv/models/models.f
dv/bfm/cnm_tap_bfm.sv
dv/ref/cnm_ref_pkg.sv
dv/bfm/cnm_cache_bfm.sv
dv/gls/cnm_gls_known.sv
dv/gls/bind_factory.sv
+incdir+dv/top
+define+CNM_NETLIST
rtl/cnm_clock_gate.sv
rtl/cnm_tp_ctrl.sv
rtl/cnm_tp_obs.sv
dv/lbist/cnm_cc_model.sv
dv/lbist/cnm_cc_hookup.sv
dv/top/cnm_factory_harness.sv
dv/top/tb_factory.sv
