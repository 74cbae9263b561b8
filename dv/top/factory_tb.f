-f rtl/factory.f
-f dv/models/models.f
+incdir+dv/top
dv/bfm/cnm_tap_bfm.sv
dv/bfm/cnm_cache_bfm.sv
dv/ref/cnm_ref_pkg.sv
dv/topmarch/cnm_march_gen_pkg.sv
dv/vinfra/cnm_march_sim_pkg.sv
dv/top/cnm_factory_harness.sv
dv/top/tb_factory.sv
