rtl/cnm_pkg.sv
rtl/cnm_lbist_pkg.sv
rtl/cnm_ra_pkg.sv
rtl/cnm_online_pkg.sv
rtl/cnm_rec_pkg.sv
rtl/cnm_sync.sv
rtl/cnm_ram_sp.sv
rtl/cnm_ram_1r1w.sv
rtl/cnm_lfsr.sv
rtl/cnm_misr.sv
rtl/cnm_tap.sv
rtl/cnm_tck_cdc.sv
rtl/cnm_reg_arb.sv
rtl/cnm_apb.sv
rtl/cnm_regs.sv
rtl/cnm_result_file.sv
rtl/cnm_sched.sv
rtl/cnm_march_rom.sv
rtl/cnm_march.sv
rtl/cnm_ret_ctrl.sv
rtl/cnm_clock_gate.sv
rtl/cnm_ram_repairable.sv
rtl/cnm_collar.sv
rtl/cnm_io_shift.sv
rtl/cnm_strobe_port.sv
rtl/cnm_compare_slot.sv
rtl/cnm_bank_port.sv
rtl/cnm_spare_array.sv
rtl/cnm_fail_lanes.sv
rtl/cnm_ra_update.sv
rtl/cnm_ra_final.sv
rtl/cnm_ra.sv
rtl/cnm_spare_alloc.sv
rtl/cnm_repair_dist.sv
rtl/cnm_fuse_ctrl.sv
rtl/cnm_tp_ctrl.sv
rtl/cnm_tp_obs.sv
rtl/cnm_lbist.sv
rtl/cnm_online_regs.sv
rtl/cnm_online_repair.sv
rtl/cnm_online_seq.sv
rtl/cnm_online_lock.sv
rtl/cnm_online_migrate.sv
rtl/cnm_online.sv
rtl/cnm_online_port.sv
rtl/cnm_bank_pair.sv
rtl/cnm_rec_queue.sv
rtl/cnm_recorder.sv
rtl/cnm_mbist_core.sv
rtl/cnm_mbist_field.sv
