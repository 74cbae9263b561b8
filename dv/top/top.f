-f rtl/factory.f
-f dv/models/models.f
dv/bfm/cnm_tap_bfm.sv
dv/ref/cnm_ref_pkg.sv
dv/bfm/cnm_cache_bfm.sv
dv/top/tb_top.sv
