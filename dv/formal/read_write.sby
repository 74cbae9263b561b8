# Functional reads return the last functional write, whatever the online engine does
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cnm_pkg.sv cnm_online_pkg.sv cnm_online_port.sv read_write.sv --top cnm_fml_read_write
prep -top cnm_fml_read_write

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_online_pkg.sv
../../rtl/cnm_online_port.sv
read_write.sv
