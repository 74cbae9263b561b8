rtl/cnm_pkg.sv
dv/bfm/cnm_cache_bfm.sv
dv/vinfra/cnm_vinfra_port_stub.sv
dv/vinfra/cnm_vinfra_bfm_tb.sv
