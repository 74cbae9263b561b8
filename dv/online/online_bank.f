rtl/cnm_pkg.sv
rtl/cnm_online_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/ref/cnm_ref_pkg.sv
dv/ref/cnm_ref_online_pkg.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/models/fakeram_512x8.sv
dv/models/fakeram_32x46.sv
rtl/cnm_misr.sv
rtl/cnm_ram_sp.sv
rtl/cnm_clock_gate.sv
rtl/cnm_io_shift.sv
rtl/cnm_ram_repairable.sv
rtl/cnm_collar.sv
rtl/cnm_strobe_port.sv
rtl/cnm_compare_slot.sv
rtl/cnm_bank_port.sv
rtl/cnm_online_regs.sv
rtl/cnm_online_repair.sv
rtl/cnm_online_port.sv
rtl/cnm_online_seq.sv
rtl/cnm_online_lock.sv
rtl/cnm_online_migrate.sv
rtl/cnm_online.sv
dv/online/tb_online_pkg.sv
dv/online/tb_online_bank.sv
dv/online/tb_cnm_online.sv
dv/online/tb_cnm_online_bank.sv
