rtl/cnm_pkg.sv
rtl/cnm_rec_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/models/fakeram_32x46.sv
rtl/cnm_misr.sv
rtl/cnm_ram_sp.sv
rtl/cnm_rec_queue.sv
rtl/cnm_recorder.sv
dv/recorder/tb_cnm_recorder.sv
dv/recorder/tb_cnm_recorder_small.sv
