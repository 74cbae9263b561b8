-f rtl/factory.f
-f dv/models/models.f
dv/bfm/cnm_tap_bfm.sv
dv/chain/tb_chain_top.sv
