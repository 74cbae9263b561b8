-f rtl/field.f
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
dv/lbist/cnm_cc_model.sv
dv/lbist/cnm_cc_hookup.sv
+incdir+dv/lbist
+incdir+dv/field
dv/field/cnm_field_harness.sv
dv/field/tb_field.sv
