rtl/cnm_pkg.sv
-f dv/vinfra/sram_models.f
dv/vinfra/cnm_march_sim_pkg.sv
dv/vinfra/cnm_vinfra_models_tb.sv
