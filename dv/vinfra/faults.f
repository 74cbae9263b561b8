-f rtl/factory.f
-f dv/models/models.f
dv/bfm/cnm_tap_bfm.sv
dv/bfm/cnm_cache_bfm.sv
dv/vinfra/cnm_march_sim_pkg.sv
dv/top/tb_faults.sv
