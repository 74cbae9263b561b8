rtl/cnm_pkg.sv
rtl/cnm_spare_alloc.sv
dv/ra/tb_cnm_spare_alloc.sv
