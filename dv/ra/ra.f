rtl/cnm_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_ram_1r1w.sv
dv/models/fakeregfile_32x46.sv
rtl/cnm_ra_update.sv
rtl/cnm_ra_final.sv
rtl/cnm_ra.sv
rtl/cnm_fail_lanes.sv
dv/ra/cnm_ra_check_pkg.sv
dv/ra/cnm_ra_tb.sv
