# The restore walk's first-word flag held at 1. The fault turns every later
# restore step into a restore start, which only a port can tell from a step,
# so the unit is the online engine with its eight ports, on 8-word ways. Both
# copies power up in one state, reset is asserted in the first cycle, and
# every output of the two must agree for any inputs. The lemmas say how far
# the two may differ: the flag only outside a test pass, the command code
# only as a restore start for a step in a port that is restoring or has no
# slice, and restoring_r only in a port with no slice.
[options]
mode prove
# The lemmas make the property inductive in two steps
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal miter_check.v
read_slang -D SYNTHESIS --ignore-assertions cnm_pkg.sv cnm_online_pkg.sv cnm_lfsr.sv cnm_misr.sv cnm_ram_sp.sv cnm_online_regs.sv cnm_online_lock.sv cnm_online_seq.sv cnm_online_repair.sv cnm_online_migrate.sv cnm_online.sv cnm_online_port.sv macros.sv --libfile gate=gate/cnm_lfsr.sv --libfile gate=gate/cnm_misr.sv --libfile gate=gate/cnm_ram_sp.sv --libfile gate=gate/cnm_online_regs.sv --libfile gate=gate/cnm_online_lock.sv --libfile gate=gate/cnm_online_seq.sv --libfile gate=gate/cnm_online_repair.sv --libfile gate=gate/cnm_online_migrate.sv --libfile gate=gate/cnm_online.sv --libfile gate=gate/cnm_online_port.sv miter.sv --top miter_config
prep -flatten -top miter
setundef -undriven -anyseq
setundef -anyseq

[file miter.sv]
package miter_pkg;
  import cnm_pkg::*;
  import cnm_online_pkg::*;

  typedef struct packed {
    logic                       idle;
    reg_rsp_t                   reg_rsp;
    lock_req_t [NUM_BANKS-1:0]  lock_req;
    entry_load_t                entry_load;
    img_req_t                   img_req;
    logic                       irq_repair;
    logic                       irq_error;
    logic [NUM_BANKS-1:0]       dat_ready;
    dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
    dat_req_t [NUM_BANKS-1:0]   bp_req;
    logic [NUM_BANKS-1:0]       bp_spare;
  } online_out_t;
endpackage

// The online engine and its ports as the core connects them
module miter_online
  import cnm_pkg::*;
  import cnm_online_pkg::*;
  import miter_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_func_en,
    input  logic                                              i_poweron_done,
    input  logic                                              i_fuse_busy,
    input  logic                                              i_not_nominal,
    input  logic                                              i_stop,
    input  logic                                              i_hold,
    input  logic                                              i_reload,
    input  reg_req_t                                          i_reg_req,
    input  logic         [NUM_BANKS-1:0]                      i_lock_gnt,
    input  spare_map_t   [NUM_SPARE_ARRAYS-1:0]               i_spare_map,
    input  spare_entry_t [NUM_SPARE_ARRAYS-1:0][NUM_SPARE_ROWS-1:0] i_spare_entries,
    input  logic         [NUM_SPARE_ARRAYS-1:0]               i_spare_usable,
    input  img_rsp_t                                          i_img_rsp,
    input  dat_req_t     [NUM_BANKS-1:0]                      i_dat_req,
    input  logic         [NUM_BANKS-1:0]                      i_bp_ready,
    input  logic         [NUM_BANKS-1:0]                      i_bp_test_mode,
    input  dat_rdata_t   [NUM_BANKS-1:0]                      i_bp_rdata,
    output online_out_t                                       o_out
);

  onl_cmd_t cmd;
  onl_rsp_t [NUM_BANKS-1:0] rsp;

  cnm_online #(
      .DEPTH(8)
  ) u_online (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_en      (i_func_en),
      .i_poweron_done (i_poweron_done),
      .i_fuse_busy    (i_fuse_busy),
      .i_not_nominal  (i_not_nominal),
      .i_stop         (i_stop),
      .i_hold         (i_hold),
      .i_reload       (i_reload),
      .o_idle         (o_out.idle),
      .i_reg_req      (i_reg_req),
      .o_reg_rsp      (o_out.reg_rsp),
      .o_cmd          (cmd),
      .i_rsp          (rsp),
      .o_lock_req     (o_out.lock_req),
      .i_lock_gnt     (i_lock_gnt),
      .i_spare_map    (i_spare_map),
      .i_spare_entries(i_spare_entries),
      .i_spare_usable (i_spare_usable),
      .o_entry_load   (o_out.entry_load),
      .o_img_req      (o_out.img_req),
      .i_img_rsp      (i_img_rsp),
      .o_irq_repair   (o_out.irq_repair),
      .o_irq_error    (o_out.irq_error)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    cnm_online_port #(
        .BANK (b),
        .DEPTH(8)
    ) u_port (
        .i_clk      (i_clk),
        .i_rst_n      (i_rst_n),
        .i_dat_req  (i_dat_req[b]),
        .o_dat_ready(o_out.dat_ready[b]),
        .o_dat_rdata(o_out.dat_rdata[b]),
        .o_bp_req   (o_out.bp_req[b]),
        .o_bp_spare (o_out.bp_spare[b]),
        .i_bp_ready (i_bp_ready[b]),
        .i_bp_test_mode(i_bp_test_mode[b]),
        .i_bp_rdata (i_bp_rdata[b]),
        .i_cmd      (cmd),
        .o_rsp      (rsp[b])
    );
  end

endmodule

module miter
  import cnm_pkg::*;
  import cnm_online_pkg::*;
  import miter_pkg::*;
(
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_func_en,
    input logic                                              i_poweron_done,
    input logic                                              i_fuse_busy,
    input logic                                              i_not_nominal,
    input logic                                              i_stop,
    input logic                                              i_hold,
    input logic                                              i_reload,
    input reg_req_t                                          i_reg_req,
    input logic         [NUM_BANKS-1:0]                      i_lock_gnt,
    input spare_map_t   [NUM_SPARE_ARRAYS-1:0]               i_spare_map,
    input spare_entry_t [NUM_SPARE_ARRAYS-1:0][NUM_SPARE_ROWS-1:0] i_spare_entries,
    input logic         [NUM_SPARE_ARRAYS-1:0]               i_spare_usable,
    input img_rsp_t                                          i_img_rsp,
    input dat_req_t     [NUM_BANKS-1:0]                      i_dat_req,
    input logic         [NUM_BANKS-1:0]                      i_bp_ready,
    input logic         [NUM_BANKS-1:0]                      i_bp_test_mode,
    input dat_rdata_t   [NUM_BANKS-1:0]                      i_bp_rdata
);

  online_out_t gold_out;
  online_out_t gate_out;

  miter_online gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_en      (i_func_en),
      .i_poweron_done (i_poweron_done),
      .i_fuse_busy    (i_fuse_busy),
      .i_not_nominal  (i_not_nominal),
      .i_stop         (i_stop),
      .i_hold         (i_hold),
      .i_reload       (i_reload),
      .i_reg_req      (i_reg_req),
      .i_lock_gnt     (i_lock_gnt),
      .i_spare_map    (i_spare_map),
      .i_spare_entries(i_spare_entries),
      .i_spare_usable (i_spare_usable),
      .i_img_rsp      (i_img_rsp),
      .i_dat_req      (i_dat_req),
      .i_bp_ready     (i_bp_ready),
      .i_bp_test_mode (i_bp_test_mode),
      .i_bp_rdata     (i_bp_rdata),
      .o_out          (gold_out)
  );

  miter_online gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_en      (i_func_en),
      .i_poweron_done (i_poweron_done),
      .i_fuse_busy    (i_fuse_busy),
      .i_not_nominal  (i_not_nominal),
      .i_stop         (i_stop),
      .i_hold         (i_hold),
      .i_reload       (i_reload),
      .i_reg_req      (i_reg_req),
      .i_lock_gnt     (i_lock_gnt),
      .i_spare_map    (i_spare_map),
      .i_spare_entries(i_spare_entries),
      .i_spare_usable (i_spare_usable),
      .i_img_rsp      (i_img_rsp),
      .i_dat_req      (i_dat_req),
      .i_bp_ready     (i_bp_ready),
      .i_bp_test_mode (i_bp_test_mode),
      .i_bp_rdata     (i_bp_rdata),
      .o_out          (gate_out)
  );

  // Registers of the engine, but for the first-word flag and the command
  // code. The two copies start equal in all of them and stay equal in these.
  logic same_engine;
  assign same_engine = gold.u_online.abort_pulse_r == gate.u_online.abort_pulse_r &&
      gold.u_online.alg_r == gate.u_online.alg_r &&
      gold.u_online.attempts_r == gate.u_online.attempts_r &&
      gold.u_online.bank_r == gate.u_online.bank_r &&
      gold.u_online.cand_r == gate.u_online.cand_r &&
      gold.u_online.closing_r == gate.u_online.closing_r &&
      gold.u_online.diff1_r == gate.u_online.diff1_r &&
      gold.u_online.fail_addr_r == gate.u_online.fail_addr_r &&
      gold.u_online.interval_cnt_r == gate.u_online.interval_cnt_r &&
      gold.u_online.located_r == gate.u_online.located_r &&
      gold.u_online.lock_return_r == gate.u_online.lock_return_r &&
      gold.u_online.log_r == gate.u_online.log_r &&
      gold.u_online.log_valid_r == gate.u_online.log_valid_r &&
      gold.u_online.mig_step_r == gate.u_online.mig_step_r &&
      gold.u_online.migrating_r == gate.u_online.migrating_r &&
      gold.u_online.op_r == gate.u_online.op_r &&
      gold.u_online.pin_addr_r == gate.u_online.pin_addr_r &&
      gold.u_online.pin_r == gate.u_online.pin_r &&
      gold.u_online.pin_valid_r == gate.u_online.pin_valid_r &&
      gold.u_online.held_r == gate.u_online.held_r &&
      gold.u_online.repair_start_r == gate.u_online.repair_start_r &&
      gold.u_online.retest_addr_r == gate.u_online.retest_addr_r &&
      gold.u_online.run_r == gate.u_online.run_r &&
      gold.u_online.slice_done_r == gate.u_online.slice_done_r &&
      gold.u_online.state_r == gate.u_online.state_r &&
      gold.u_online.way_r == gate.u_online.way_r &&
      gold.u_online.wb_return_r == gate.u_online.wb_return_r &&
      gold.u_online.why_r == gate.u_online.why_r &&
      gold.u_online.u_lock.cnt_r == gate.u_online.u_lock.cnt_r &&
      gold.u_online.u_lock.gnt_low_seen_r == gate.u_online.u_lock.gnt_low_seen_r &&
      gold.u_online.u_lock.locked_r == gate.u_online.u_lock.locked_r &&
      gold.u_online.u_lock.quiet_r == gate.u_online.u_lock.quiet_r &&
      gold.u_online.u_lock.req_r == gate.u_online.u_lock.req_r &&
      gold.u_online.u_migrate.bad_r == gate.u_online.u_migrate.bad_r &&
      gold.u_online.u_migrate.cand_r == gate.u_online.u_migrate.cand_r &&
      gold.u_online.u_migrate.close_r == gate.u_online.u_migrate.close_r &&
      gold.u_online.u_migrate.done_r == gate.u_online.u_migrate.done_r &&
      gold.u_online.u_migrate.fused_r == gate.u_online.u_migrate.fused_r &&
      gold.u_online.u_migrate.irq_r == gate.u_online.u_migrate.irq_r &&
      gold.u_online.u_migrate.load_r == gate.u_online.u_migrate.load_r &&
      gold.u_online.u_migrate.map_r == gate.u_online.u_migrate.map_r &&
      gold.u_online.u_migrate.state_r == gate.u_online.u_migrate.state_r &&
      gold.u_online.u_migrate.switch_r == gate.u_online.u_migrate.switch_r &&
      gold.u_online.u_migrate.wb_r == gate.u_online.u_migrate.wb_r &&
      gold.u_online.u_regs.aborts_r == gate.u_online.u_regs.aborts_r &&
      gold.u_online.u_regs.ack_r == gate.u_online.u_regs.ack_r &&
      gold.u_online.u_regs.alg_r == gate.u_online.u_regs.alg_r &&
      gold.u_online.u_regs.enable_r == gate.u_online.u_regs.enable_r &&
      gold.u_online.u_regs.err_r == gate.u_online.u_regs.err_r &&
      gold.u_online.u_regs.errors_r == gate.u_online.u_regs.errors_r &&
      gold.u_online.u_regs.func_en_q == gate.u_online.u_regs.func_en_q &&
      gold.u_online.u_regs.init_r == gate.u_online.u_regs.init_r &&
      gold.u_online.u_regs.interval_r == gate.u_online.u_regs.interval_r &&
      gold.u_online.u_regs.log_count_r == gate.u_online.u_regs.log_count_r &&
      gold.u_online.u_regs.log_rd_r == gate.u_online.u_regs.log_rd_r &&
      gold.u_online.u_regs.log_wr_r == gate.u_online.u_regs.log_wr_r &&
      gold.u_online.u_regs.lost_r == gate.u_online.u_regs.lost_r &&
      gold.u_online.u_regs.mask_r == gate.u_online.u_regs.mask_r &&
      gold.u_online.u_regs.mig_r == gate.u_online.u_regs.mig_r &&
      gold.u_online.u_regs.not_init_r == gate.u_online.u_regs.not_init_r &&
      gold.u_online.u_regs.poweron_done_q == gate.u_online.u_regs.poweron_done_q &&
      gold.u_online.u_regs.rdata_r == gate.u_online.u_regs.rdata_r &&
      gold.u_online.u_regs.repaired_r == gate.u_online.u_regs.repaired_r &&
      gold.u_online.u_regs.retry_r == gate.u_online.u_regs.retry_r &&
      gold.u_online.u_regs.slices_r == gate.u_online.u_regs.slices_r &&
      gold.u_online.u_regs.starve_r == gate.u_online.u_regs.starve_r &&
      gold.u_online.u_regs.timeout_r == gate.u_online.u_regs.timeout_r &&
      gold.u_online.u_regs.transient_r == gate.u_online.u_regs.transient_r &&
      gold.u_online.u_repair.abandoned_r == gate.u_online.u_repair.abandoned_r &&
      gold.u_online.u_repair.bad_r == gate.u_online.u_repair.bad_r &&
      gold.u_online.u_repair.cur_r == gate.u_online.u_repair.cur_r &&
      gold.u_online.u_repair.cur_valid_r == gate.u_online.u_repair.cur_valid_r &&
      gold.u_online.u_repair.done_r == gate.u_online.u_repair.done_r &&
      gold.u_online.u_repair.give_up_r == gate.u_online.u_repair.give_up_r &&
      gold.u_online.u_repair.img_r == gate.u_online.u_repair.img_r &&
      gold.u_online.u_repair.img_req_r == gate.u_online.u_repair.img_req_r &&
      gold.u_online.u_repair.irq_r == gate.u_online.u_repair.irq_r &&
      gold.u_online.u_repair.load_r == gate.u_online.u_repair.load_r &&
      gold.u_online.u_repair.loaded_r == gate.u_online.u_repair.loaded_r &&
      gold.u_online.u_repair.new_r == gate.u_online.u_repair.new_r &&
      gold.u_online.u_repair.o_op == gate.u_online.u_repair.o_op &&
      gold.u_online.u_repair.o_pin == gate.u_online.u_repair.o_pin &&
      gold.u_online.u_repair.o_pin_data == gate.u_online.u_repair.o_pin_data &&
      gold.u_online.u_repair.ok_r == gate.u_online.u_repair.ok_r &&
      gold.u_online.u_repair.old_r == gate.u_online.u_repair.old_r &&
      gold.u_online.u_repair.old_valid_r == gate.u_online.u_repair.old_valid_r &&
      gold.u_online.u_repair.phase_r == gate.u_online.u_repair.phase_r &&
      gold.u_online.u_repair.settle_r == gate.u_online.u_repair.settle_r &&
      gold.u_online.u_repair.state_r == gate.u_online.u_repair.state_r &&
      gold.u_online.u_repair.step_r == gate.u_online.u_repair.step_r &&
      gold.u_online.u_seq.addr_r == gate.u_online.u_seq.addr_r &&
      gold.u_online.u_seq.cur_pol_r == gate.u_online.u_seq.cur_pol_r &&
      gold.u_online.u_seq.current_q == gate.u_online.u_seq.current_q &&
      gold.u_online.u_seq.done_rd_q == gate.u_online.u_seq.done_rd_q &&
      gold.u_online.u_seq.elem_r == gate.u_online.u_seq.elem_r &&
      gold.u_online.u_seq.high_pol_r == gate.u_online.u_seq.high_pol_r &&
      gold.u_online.u_seq.hit_addr_q == gate.u_online.u_seq.hit_addr_q &&
      gold.u_online.u_seq.hit_q == gate.u_online.u_seq.hit_q &&
      gold.u_online.u_seq.hold_r == gate.u_online.u_seq.hold_r &&
      gold.u_online.u_seq.low_pol_r == gate.u_online.u_seq.low_pol_r &&
      gold.u_online.u_seq.opi_r == gate.u_online.u_seq.opi_r &&
      gold.u_online.u_seq.ptr_r == gate.u_online.u_seq.ptr_r &&
      gold.u_online.u_seq.rd_q == gate.u_online.u_seq.rd_q &&
      gold.u_online.u_seq.readback_r == gate.u_online.u_seq.readback_r &&
      gold.u_online.u_seq.seq_r == gate.u_online.u_seq.seq_r &&
      gold.u_online.u_seq.touched_r == gate.u_online.u_seq.touched_r &&
      gold.u_online.u_seq.u_pred_misr.state_r == gate.u_online.u_seq.u_pred_misr.state_r &&
      gold.u_online.u_seq.u_test_misr.state_r == gate.u_online.u_seq.u_test_misr.state_r &&
      gold.u_online.u_seq.wb_step_r == gate.u_online.u_seq.wb_step_r &&
      gold.u_online.pcmd_r.ptr == gate.u_online.pcmd_r.ptr &&
      gold.u_online.pcmd_r.low == gate.u_online.pcmd_r.low &&
      gold.u_online.pcmd_r.high == gate.u_online.pcmd_r.high &&
      gold.u_online.pcmd_r.cur == gate.u_online.pcmd_r.cur &&
      gold.u_online.u_regs.log_mem_r == gate.u_online.u_regs.log_mem_r &&
      gold.u_online.u_seq.u_hash.g_tile[0].g_32x46.u_macro.u_macro.mem ==
          gate.u_online.u_seq.u_hash.g_tile[0].g_32x46.u_macro.u_macro.mem;

  // Registers of each port, but for restoring_r
  logic [NUM_BANKS-1:0] same_port;
  logic [NUM_BANKS-1:0] same_restoring;
  logic [NUM_BANKS-1:0] hidden;
  logic [NUM_BANKS-1:0] gold_walk;
  logic [NUM_BANKS-1:0] restoring_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign same_port[b] = gold.g_port[b].u_port.active_r == gate.g_port[b].u_port.active_r &&
        gold.g_port[b].u_port.way_r == gate.g_port[b].u_port.way_r &&
        gold.g_port[b].u_port.ptr_r == gate.g_port[b].u_port.ptr_r &&
        gold.g_port[b].u_port.low_pol_r == gate.g_port[b].u_port.low_pol_r &&
        gold.g_port[b].u_port.high_pol_r == gate.g_port[b].u_port.high_pol_r &&
        gold.g_port[b].u_port.cur_pol_r == gate.g_port[b].u_port.cur_pol_r &&
        gold.g_port[b].u_port.rptr_r == gate.g_port[b].u_port.rptr_r &&
        gold.g_port[b].u_port.rcur_pol_r == gate.g_port[b].u_port.rcur_pol_r &&
        gold.g_port[b].u_port.abort_r == gate.g_port[b].u_port.abort_r &&
        gold.g_port[b].u_port.cancel_r == gate.g_port[b].u_port.cancel_r &&
        gold.g_port[b].u_port.wait_ahead_r == gate.g_port[b].u_port.wait_ahead_r &&
        gold.g_port[b].u_port.steal_r == gate.g_port[b].u_port.steal_r &&
        gold.g_port[b].u_port.rd_pol_q == gate.g_port[b].u_port.rd_pol_q &&
        gold.g_port[b].u_port.rd_pin_q == gate.g_port[b].u_port.rd_pin_q;
    assign same_restoring[b] = gold.g_port[b].u_port.restoring_r == gate.g_port[b].u_port.restoring_r;

    // Only the mutated copy's port may be restoring, and only with no slice
    assign restoring_ok[b] = same_restoring[b] ||
        (gate.g_port[b].u_port.restoring_r && !gold.g_port[b].u_port.active_r);

    // A port in which restoring_r is set or no slice is active
    assign hidden[b] = gold.g_port[b].u_port.restoring_r || !gold.g_port[b].u_port.active_r;

    // Past the first word of a walk, the design's port of the bank is
    // restoring or has lost its slice, or the restore start is on its way
    assign gold_walk[b] = !(gold.u_online.state_r == ONL_RESTORE && !gold.u_online.u_seq.first_word_r &&
        gold.u_online.bank_r == BANK_W'(b)) || hidden[b] || gold.u_online.pcmd_r.cmd == PCMD_RESTORE;
  end

  logic same_first_word;
  logic same_cmd;
  assign same_first_word = gold.u_online.u_seq.first_word_r == gate.u_online.u_seq.first_word_r;
  assign same_cmd = gold.u_online.pcmd_r.cmd == gate.u_online.pcmd_r.cmd;

  // Return states that the engine sets, and the port commands that it can
  // have out when it enters the restore walk
  logic gold_steps;
  assign gold_steps = gold.u_online.wb_return_r inside {ONL_PRED, ONL_RELEASE} &&
      gold.u_online.lock_return_r inside {ONL_BEGIN, ONL_REPAIR, ONL_COPY} &&
      !(gold.u_online.state_r == ONL_RESTORE &&
        gold.u_online.pcmd_r.cmd inside {PCMD_BEGIN, PCMD_END});

  // How far the two may differ
  logic apart_ok;
  always_comb begin
    apart_ok = same_engine && (&same_port) && (&gold_walk) && gold_steps;
    if (!same_first_word) begin
      apart_ok &= !gold.u_online.u_seq.first_word_r && gold.u_online.state_r != ONL_TEST;
    end
    if (!same_cmd) begin
      apart_ok &= gold.u_online.pcmd_r.cmd == PCMD_RSTEP && gate.u_online.pcmd_r.cmd == PCMD_RESTORE &&
          gold.u_online.state_r == ONL_RESTORE && hidden[gold.u_online.bank_r];
    end
    apart_ok &= &restoring_ok;
  end

  miter_check u_check (
      .same_start  (same_engine && (&same_port) && (&same_restoring) && same_first_word && same_cmd),
      .reset       (!i_rst_n),
      .same_outputs(gold_out == gate_out),
      .lemmas      (apart_ok)
  );

endmodule

// The gate instance takes its modules from the mutated copy
config miter_config;
  design work.miter;
  instance miter.gate liblist gate work;
endconfig

[files]
miter_check.v dv/mutants/equiv/miter_check.v
macros.sv dv/formal/macros.sv
cnm_pkg.sv gold_rtl/cnm_pkg.sv
cnm_online_pkg.sv gold_rtl/cnm_online_pkg.sv
cnm_lfsr.sv gold_rtl/cnm_lfsr.sv
cnm_misr.sv gold_rtl/cnm_misr.sv
cnm_ram_sp.sv gold_rtl/cnm_ram_sp.sv
cnm_online_regs.sv gold_rtl/cnm_online_regs.sv
cnm_online_lock.sv gold_rtl/cnm_online_lock.sv
cnm_online_seq.sv gold_rtl/cnm_online_seq.sv
cnm_online_repair.sv gold_rtl/cnm_online_repair.sv
cnm_online_migrate.sv gold_rtl/cnm_online_migrate.sv
cnm_online.sv gold_rtl/cnm_online.sv
cnm_online_port.sv gold_rtl/cnm_online_port.sv
gate/cnm_lfsr.sv rtl/cnm_lfsr.sv
gate/cnm_misr.sv rtl/cnm_misr.sv
gate/cnm_ram_sp.sv rtl/cnm_ram_sp.sv
gate/cnm_online_regs.sv rtl/cnm_online_regs.sv
gate/cnm_online_lock.sv rtl/cnm_online_lock.sv
gate/cnm_online_seq.sv rtl/cnm_online_seq.sv
gate/cnm_online_repair.sv rtl/cnm_online_repair.sv
gate/cnm_online_migrate.sv rtl/cnm_online_migrate.sv
gate/cnm_online.sv rtl/cnm_online.sv
gate/cnm_online_port.sv rtl/cnm_online_port.sv
