# Fail lane queues: every queued report reaches the analysis once and in order
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cnm_pkg.sv cnm_ra_pkg.sv cnm_fail_lanes.sv fail_lanes.sv --top cnm_fml_fail_lanes
prep -top cnm_fml_fail_lanes

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_ra_pkg.sv
../../rtl/cnm_fail_lanes.sv
fail_lanes.sv
