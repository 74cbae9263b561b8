rtl/cnm_pkg.sv
dv/models/cnm_fault_pkg.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/models/fakeram_512x8.sv
dv/models/fakeram_32x46.sv
rtl/cnm_clock_gate.sv
rtl/cnm_io_shift.sv
rtl/cnm_ram_repairable.sv
rtl/cnm_collar.sv
rtl/cnm_strobe_port.sv
rtl/cnm_compare_slot.sv
rtl/cnm_bank_port.sv
rtl/cnm_sync.sv
rtl/cnm_ret_ctrl.sv
rtl/cnm_march_rom.sv
rtl/cnm_march.sv
dv/array/tb_bank_march.sv
