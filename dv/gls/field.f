rtl/cnm_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_online_pkg.sv
rtl/cnm_rec_pkg.sv
-f dv/models/models.f
dv/ref/cnm_ref_pkg.sv
dv/ref/cnm_ref_field_pkg.sv
dv/ref/cnm_ref_online_pkg.sv
dv/bfm/cnm_tap_bfm.sv
dv/bfm/cnm_apb_bfm.sv
dv/bfm/cnm_event_bfm.sv
dv/bfm/cnm_cache_bfm.sv
dv/bfm/cnm_lock_bfm.sv
dv/bfm/cnm_online_monitor.sv
dv/gls/cnm_gls_known.sv
dv/gls/bind_field.sv
+define+CNM_NETLIST
+incdir+dv/field
dv/field/cnm_field_harness.sv
dv/field/tb_field.sv
