# The mutated cast sits in the power-on settings, which reach only the logic
# BIST controller, so we compare the controller as the core elaborates it,
# and every other unit of the core is read as a black box. SYNTHESIS is
# defined, so the core's assertion block, which reaches into a pair module
# kept here as a hierarchy, is left out, and the assertions of the units
# read are dropped. Only registers and ports are matched, which
# keeps the partitions few. One proof per legal LBIST_DIV.
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_lbist_pkg.sv gold_rtl/cnm_ra_pkg.sv gold_rtl/cnm_online_pkg.sv gold_rtl/cnm_sync.sv gold_rtl/cnm_ram_sp.sv gold_rtl/cnm_ram_1r1w.sv gold_rtl/cnm_lfsr.sv gold_rtl/cnm_misr.sv gold_rtl/cnm_tap.sv gold_rtl/cnm_tck_cdc.sv gold_rtl/cnm_regs.sv gold_rtl/cnm_result_file.sv gold_rtl/cnm_sched.sv gold_rtl/cnm_march_rom.sv gold_rtl/cnm_march.sv gold_rtl/cnm_ret_ctrl.sv gold_rtl/cnm_clock_gate.sv gold_rtl/cnm_ram_repairable.sv gold_rtl/cnm_collar.sv gold_rtl/cnm_io_shift.sv gold_rtl/cnm_strobe_port.sv gold_rtl/cnm_compare_slot.sv gold_rtl/cnm_bank_port.sv gold_rtl/cnm_fail_lanes.sv gold_rtl/cnm_ra_update.sv gold_rtl/cnm_ra_final.sv gold_rtl/cnm_ra.sv gold_rtl/cnm_repair_dist.sv gold_rtl/cnm_fuse_ctrl.sv gold_rtl/cnm_tp_ctrl.sv gold_rtl/cnm_tp_obs.sv gold_rtl/cnm_lbist.sv gold_rtl/cnm_spare_array.sv gold_rtl/cnm_spare_alloc.sv gold_rtl/cnm_online_port.sv gold_rtl/cnm_bank_pair.sv gold_rtl/cnm_mbist_core.sv syn/cnm_macros.sv --top cnm_mbist_core -D SYNTHESIS --ignore-assertions --blackboxed-module cnm_tap --blackboxed-module cnm_tck_cdc --blackboxed-module cnm_regs --blackboxed-module cnm_result_file --blackboxed-module cnm_sched --blackboxed-module cnm_march --blackboxed-module cnm_ret_ctrl --blackboxed-module cnm_bank_port --blackboxed-module cnm_fail_lanes --blackboxed-module cnm_ra --blackboxed-module cnm_repair_dist --blackboxed-module cnm_fuse_ctrl --blackboxed-module cnm_spare_array --blackboxed-module cnm_spare_alloc --blackboxed-module cnm_online_port --keep-hierarchy
hierarchy -top cnm_mbist_core
prep -flatten -top cnm_lbist$cnm_mbist_core.u_lbist
rename cnm_lbist$cnm_mbist_core.u_lbist cnm_core_lbist

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_lbist_pkg.sv rtl/cnm_ra_pkg.sv rtl/cnm_online_pkg.sv rtl/cnm_sync.sv rtl/cnm_ram_sp.sv rtl/cnm_ram_1r1w.sv rtl/cnm_lfsr.sv rtl/cnm_misr.sv rtl/cnm_tap.sv rtl/cnm_tck_cdc.sv rtl/cnm_regs.sv rtl/cnm_result_file.sv rtl/cnm_sched.sv rtl/cnm_march_rom.sv rtl/cnm_march.sv rtl/cnm_ret_ctrl.sv rtl/cnm_clock_gate.sv rtl/cnm_ram_repairable.sv rtl/cnm_collar.sv rtl/cnm_io_shift.sv rtl/cnm_strobe_port.sv rtl/cnm_compare_slot.sv rtl/cnm_bank_port.sv rtl/cnm_fail_lanes.sv rtl/cnm_ra_update.sv rtl/cnm_ra_final.sv rtl/cnm_ra.sv rtl/cnm_repair_dist.sv rtl/cnm_fuse_ctrl.sv rtl/cnm_tp_ctrl.sv rtl/cnm_tp_obs.sv rtl/cnm_lbist.sv rtl/cnm_spare_array.sv rtl/cnm_spare_alloc.sv rtl/cnm_online_port.sv rtl/cnm_bank_pair.sv rtl/cnm_mbist_core.sv syn/cnm_macros.sv --top cnm_mbist_core -D SYNTHESIS --ignore-assertions --blackboxed-module cnm_tap --blackboxed-module cnm_tck_cdc --blackboxed-module cnm_regs --blackboxed-module cnm_result_file --blackboxed-module cnm_sched --blackboxed-module cnm_march --blackboxed-module cnm_ret_ctrl --blackboxed-module cnm_bank_port --blackboxed-module cnm_fail_lanes --blackboxed-module cnm_ra --blackboxed-module cnm_repair_dist --blackboxed-module cnm_fuse_ctrl --blackboxed-module cnm_spare_array --blackboxed-module cnm_spare_alloc --blackboxed-module cnm_online_port --keep-hierarchy
hierarchy -top cnm_mbist_core
prep -flatten -top cnm_lbist$cnm_mbist_core.u_lbist
rename cnm_lbist$cnm_mbist_core.u_lbist cnm_core_lbist

[match *]
nodefault
gold-match *_r
gold-match o_*
gold-match i_*

[strategy sat]
use sat
depth 5
