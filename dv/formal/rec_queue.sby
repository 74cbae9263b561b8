# Recorder FIFO: nothing lost without a loss record, nothing duplicated
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cnm_pkg.sv cnm_rec_pkg.sv cnm_misr.sv cnm_rec_queue.sv rec_queue.sv --top cnm_fml_rec_queue
prep -top cnm_fml_rec_queue

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_rec_pkg.sv
../../rtl/cnm_misr.sv
../../rtl/cnm_rec_queue.sv
rec_queue.sv
