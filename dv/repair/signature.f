rtl/cnm_pkg.sv
rtl/cnm_lfsr.sv
rtl/cnm_misr.sv
dv/repair/cnm_repair_tb_pkg.sv
dv/repair/tb_cnm_signature.sv
