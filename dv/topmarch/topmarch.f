-f rtl/factory.f
-f dv/models/models.f
dv/bfm/cnm_tap_bfm.sv
dv/topmarch/cnm_march_gen_pkg.sv
dv/topmarch/tb_topmarch.sv
