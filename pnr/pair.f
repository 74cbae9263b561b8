rtl/cnm_pkg.sv
rtl/cnm_online_pkg.sv
rtl/cnm_clock_gate.sv
rtl/cnm_io_shift.sv
rtl/cnm_ram_repairable.sv
rtl/cnm_collar.sv
rtl/cnm_strobe_port.sv
rtl/cnm_compare_slot.sv
rtl/cnm_bank_port.sv
rtl/cnm_spare_array.sv
rtl/cnm_online_port.sv
pnr/cnm_bank_pair.sv
