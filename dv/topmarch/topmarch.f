-f rtl/factory.f
-f dv/models/models.f
dv/bfm/cnm_tap_bfm.sv
dv/bfm/cnm_cache_bfm.sv
dv/ref/cnm_ref_pkg.sv
dv/topmarch/cnm_march_gen_pkg.sv
dv/topmarch/tb_topmarch.sv
