# Recorder numbering: contiguous sequence numbers, every loss counted
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cnm_pkg.sv cnm_rec_pkg.sv cnm_misr.sv cnm_ram_sp.sv cnm_macros.sv cnm_rec_queue.sv cnm_recorder.sv rec_contiguous.sv --top cnm_rec_formal
prep -top cnm_rec_formal

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_rec_pkg.sv
../../rtl/cnm_misr.sv
../../rtl/cnm_ram_sp.sv
../../syn/cnm_macros.sv
../../rtl/cnm_rec_queue.sv
../../rtl/cnm_recorder.sv
rec_contiguous.sv
