rtl/cnm_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_online_pkg.sv
rtl/cnm_rec_pkg.sv
rtl/cnm_lbist_pkg.sv
-f dv/models/models.f
dv/ref/cnm_ref_pkg.sv
dv/ref/cnm_ref_field_pkg.sv
dv/ref/cnm_ref_online_pkg.sv
dv/ref/cnm_ref_lbist_pkg.sv
dv/ref/cnm_ref_cc_pkg.sv
dv/ref/cnm_ref_ret_pkg.sv
dv/bfm/cnm_tap_bfm.sv
dv/bfm/cnm_apb_bfm.sv
dv/bfm/cnm_event_bfm.sv
dv/bfm/cnm_cache_bfm.sv
dv/bfm/cnm_lock_bfm.sv
dv/bfm/cnm_online_monitor.sv
dv/bfm/cnm_pm_bfm.sv
dv/gls/cnm_gls_known.sv
dv/gls/bind_field.sv
+define+CNM_NETLIST
+incdir+dv/field
rtl/cnm_clock_gate.sv
rtl/cnm_tp_ctrl.sv
rtl/cnm_tp_obs.sv
dv/lbist/cnm_cc_model.sv
dv/lbist/cnm_cc_hookup.sv
dv/field/cnm_field_harness.sv
dv/field/tb_field.sv
