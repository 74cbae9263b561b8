# Way-lock request and grant handshake against any controller
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cnm_pkg.sv cnm_online_pkg.sv cnm_online_lock.sv way_lock.sv --top cnm_fml_way_lock
prep -top cnm_fml_way_lock

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_online_pkg.sv
../../rtl/cnm_online_lock.sv
way_lock.sv
