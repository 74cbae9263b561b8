`timescale 1ns / 1ps
// Top-level tests of the field build, chosen by +TEST=<name>
module tb_field;
  import cnm_pkg::*;
  import cnm_online_pkg::ONL_CTRL;
  import cnm_online_pkg::ONL_MASK0;
  import cnm_online_pkg::ONL_INTERVAL;
  import cnm_online_pkg::ONL_STARVE;
  import cnm_online_pkg::ONL_RETRY;
  import cnm_online_pkg::ONL_TIMEOUT;
  import cnm_online_pkg::ONL_STATUS;
  import cnm_online_pkg::ONL_SLICES;
  import cnm_online_pkg::ONL_COUNTS;
  import cnm_online_pkg::ONL_LOG_STATUS;
  import cnm_online_pkg::ONL_LOG;
  import cnm_online_pkg::ONL_INIT0;
  import cnm_ref_pkg::*;
  import cnm_ref_field_pkg::*;
  import cnm_ref_online_pkg::*;
  import cnm_ref_ret_pkg::*;
  import cnm_cache_bfm_pkg::*;
  import cnm_apb_bfm_pkg::*;

  cnm_field_harness u_h ();

  string test_name;
  int unsigned seed;

  // Recorder actions. A write to the recorder goes over the APB and is kept
  // with the cycles of its transfer. The recorder takes it in some cycle of
  // that span, so the model applies it at the end of the span, or at a
  // chosen cycle of it for a command given under traffic.
  typedef struct {
    longint first;
    longint last;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] data;
  } rec_action_t;

  typedef struct {
    logic [31:0] regs[REC_NUM_REGS];
    logic [63:0] window[$];
  } rec_readout_t;

  rec_action_t rec_actions[$];
  longint rec_origin;
  coh_evt_t idle_events[NUM_BANKS];

  // Queues of the testbench change only in its own functions, which the
  // simulator's random start state needs
  function automatic void rec_log(input rec_action_t action);
    rec_actions.push_back(action);
  endfunction

  function automatic void rec_clear();
    rec_actions.delete();
    u_h.u_evt.log.delete();
  endfunction

  // Online register fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_ALG_LSB = 1;
  localparam int STATUS_STATE_LSB = 0;
  localparam int STATUS_STATE_W = 4;
  localparam int STATE_IDLE = 0;
  localparam int STATE_TEST = 5;
  localparam int STATE_RESTORE = 6;
  localparam int LOG_COUNT_W = 4;
  localparam int LOG_ADDR_LSB = 0;
  localparam int LOG_ID_LSB = 16;
  localparam int LOG_KIND_LSB = 24;
  localparam int STATUS_IN_SLICE = 11;
  localparam int HOLD_INTERVAL = 24'hFF_FFFF;

  localparam int POLL_GAP = 32;
  localparam int SNOOP_LIMIT = 8;

  int current_alg = ALG_MARCH_CM;

  // Test data
  int unsigned rng = 32'h2545_F491;
  int unsigned repair_rng = 32'h6A09_E667;

  // Log entries by kind, kept by the test and checked against ONL_COUNTS
  int counted[4] = '{default: 0};

  // Every data request goes through the cache model and the scoreboard
  function automatic void post_write(input int bank, input int way, input int row,
                                     input logic [DAT_BITS-1:0] data);
    void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_DAT, bank, 1'b1, way, row, data)));
  endfunction

  function automatic void post_read(input int bank, input int way, input int row);
    void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_DAT, bank, 1'b0, way, row, '0)));
  endfunction

  // Background traffic of one bank: reads of read_ways and writes of
  // write_ways at random rows, about `rate` percent of the cycles
  bit traffic_on[NUM_BANKS] = '{default: 1'b0};
  logic [NUM_WAYS-1:0] traffic_reads[NUM_BANKS];
  logic [NUM_WAYS-1:0] traffic_writes[NUM_BANKS];
  int traffic_rate[NUM_BANKS] = '{default: 50};
  int traffic_rows = DAT_ROWS;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_traffic
    int unsigned state = 32'h1357_9BDF + b;

    function automatic int unsigned pick(input int unsigned limit);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return (limit == 0) ? 0 : state % limit;
    endfunction

    initial begin
      int way;
      logic [DAT_BITS-1:0] word;
      forever begin
        @(posedge u_h.clk);
        if (!traffic_on[b] || u_h.u_cache.queued(PORT_DAT, b) >= 2) continue;
        if (pick(100) >= traffic_rate[b]) continue;
        way = pick(NUM_WAYS);
        if (pick(2) == 0 && traffic_writes[b] != '0) begin
          while (!traffic_writes[b][way]) way = (way + 1) % NUM_WAYS;
          for (int i = 0; i < DAT_BITS; i += 32) word[i+:32] = pick(0) ^ state;
          post_write(b, way, pick(traffic_rows), word);
        end else if (traffic_reads[b] != '0) begin
          while (!traffic_reads[b][way]) way = (way + 1) % NUM_WAYS;
          post_read(b, way, pick(traffic_rows));
        end
      end
    end
  end

  // Snoops, one at a time, cycling over a list of words
  bit snoop_on = 1'b0;
  int snoop_bank;
  int snoop_ways[$];
  int snoop_rows[$];

  initial begin
    logic [DAT_BITS-1:0] data;
    int index;
    index = 0;
    forever begin
      if (!snoop_on || snoop_rows.size() == 0) begin
        @(posedge u_h.clk);
        continue;
      end
      index = (index + 1) % snoop_rows.size();
      u_h.u_cache.snoop(snoop_bank, snoop_ways[index], snoop_rows[index], data);
    end
  end

  // Collar repair registers of the data arrays
  repair_reg_t collar[NUM_DAT_ARRAYS];

  // Image read grants of the online engine
  logic image_read_grant;

  // A gate-level netlist keeps neither the collar registers nor the image
  // grant, so the repair tests refuse to run on one (CNM_NETLIST).
`ifndef CNM_NETLIST
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign collar[b*NUM_WAYS+w] =
          u_h.u_dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_dat[w].u_collar.repair;
    end
  end

  assign image_read_grant = u_h.u_dut.u_core.u_repair_dist.o_onl_img_rsp.gnt &&
      !u_h.u_dut.u_core.u_repair_dist.i_onl_img_req.write;
`else
  assign collar = '{default: '0};
  assign image_read_grant = 1'b0;
`endif

  // What the remap uses: valid entries with their rows, the column when valid
  function automatic repair_reg_t remap_view(input repair_reg_t r);
    repair_reg_t v;
    v = '0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (r.spare[s].valid && !r.spare[s].retired) begin
        v.spare[s].valid = 1'b1;
        v.spare[s].row = r.spare[s].row;
      end
    if (r.col.valid) v.col = r.col;
    return v;
  endfunction

  // The collar as the chain loads it from an image entry
  function automatic repair_reg_t image_view(input img_entry_t e);
    repair_reg_t v;
    v = '0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (e.spare[s].valid && !e.retired[s]) begin
        v.spare[s].valid = 1'b1;
        v.spare[s].row = e.spare[s].row;
      end
    if (e.col.valid && !e.spio_retired) begin
      v.col.valid = 1'b1;
      v.col.idx = e.col.idx;
    end
    return v;
  endfunction

  // Monitors of the watched array: collar loads, writes of one row at the
  // macro models, FUSE_PROG at the APB and the interrupt line
  int watch_id = -1;
  int watch_row = 0;
  repair_reg_t last_view;
  repair_reg_t load_views[$];
  longint unsigned load_cycles[$];
  cnm_fault_pkg::word_t last_word;
  int row_changes = 0;
  longint unsigned change_cycles[$];
  longint unsigned prog_cycle = 0;
  longint unsigned irq_cycle = 0;
  longint unsigned lock_cycles[$];
  logic [NUM_BANKS-1:0] last_lock = '0;

  // Grants of the online engine's image reads, cycle g of a soft repair
  longint unsigned grant_cycles[$];

  always @(posedge u_h.clk) begin
    if (watch_id >= 0) begin
      if (remap_view(collar[watch_id]) !== last_view) begin
        last_view = remap_view(collar[watch_id]);
        load_views.push_back(last_view);
        load_cycles.push_back(u_h.cycle);
      end
      // the macro models commit a write at the falling edge after it
      if (cnm_fault_pkg::cells[watch_id].size() != 0 &&
          cnm_fault_pkg::cells[watch_id][watch_row] !== last_word) begin
        last_word = cnm_fault_pkg::cells[watch_id][watch_row];
        row_changes++;
        change_cycles.push_back(u_h.cycle);
      end
      if (u_h.lock_req[watch_id/NUM_WAYS].req && !last_lock[watch_id/NUM_WAYS])
        lock_cycles.push_back(u_h.cycle);
      if (image_read_grant) grant_cycles.push_back(u_h.cycle);
    end
    for (int b = 0; b < NUM_BANKS; b++) last_lock[b] = u_h.lock_req[b].req;
    // p is the last wait state of the FUSE_PROG write
    if (u_h.apb_req.psel && u_h.apb_req.penable && u_h.apb_req.pwrite &&
        u_h.apb_req.paddr == {REG_CTRL, 2'b00} && u_h.apb_req.pwdata[CTRL_FUSE_PROG] &&
        u_h.apb_rsp.pready)
      prog_cycle = u_h.cycle - 1;
    if (u_h.irq === 1'b1 && irq_cycle == 0) irq_cycle = u_h.cycle;
  end

  // Written here, not in the class, because the simulator's random start
  // state refuses a testbench queue that a class method empties.
  function automatic void watch_start(input int id, input int row);
    watch_id = id;
    watch_row = row;
    last_view = remap_view(collar[id]);
    load_views.delete();
    load_cycles.delete();
    row_changes = 0;
    change_cycles.delete();
    last_word = (cnm_fault_pkg::cells[id].size() != 0) ? cnm_fault_pkg::cells[id][row] : 'x;
    prog_cycle = 0;
    irq_cycle = 0;
    lock_cycles.delete();
    grant_cycles.delete();
  endfunction

  // Soft repair against fuse programming
  //
  // Each trial repairs a stuck-at in row 40 of a fresh array with MATS+. The
  // main run inverts rows 0 to 39 and stops at row 40, its restore puts them
  // back, and each retest inverts and restores every row, so the sixth write
  // of row 8 seen at the macro models lies a few rows before the end of the
  // last retest (the anchor). FUSE_PROG is then written at a chosen cycle,
  // and p, the cycle before FUSE_BUSY reads 1, is taken from the APB.
  localparam int TRIAL_ROW = 40;
  localparam int ANCHOR_ROW = 8;
  localparam int ANCHOR_CHANGES = 6;

  typedef enum int {
    PROG_NONE,
    PROG_AFTER_ANCHOR,
    PROG_AFTER_LOAD
  } prog_when_e;

  typedef struct {
    int id;
    bit programmed;  // a FUSE_PROG was written
    bit prog_first;  // FUSE_DONE came before the collar load
    bit waited;  // seen in state 9 while FUSE_BUSY was 1
    longint unsigned anchor;
    longint unsigned p;
    longint unsigned load;
    longint unsigned done;
    longint unsigned grant;  // first image read granted after the anchor, 0 if none
    longint unsigned start;  // first cycle of a FUSE_PROG transfer timed from the anchor
  } trial_t;

  trial_t trials[$];
  int fuse_slots = 0;

  function automatic void add_trial(input trial_t t);
    trials.push_back(t);
  endfunction

  // Test steps and tests are static methods of one class per group, so that
  // each body is built once by Verilator instead of inlined at every call
  `include "field_tests.svh"
  `include "online_tests.svh"
  `include "repair_tests.svh"
  `include "release_tests.svh"
  `include "lbist_tests.svh"
  `include "migrate_tests.svh"
  `include "migrate_stop_tests.svh"
  `include "spare_tests.svh"
  `include "screen_tests.svh"
  `include "supply_tests.svh"
  `include "flag_online_tests.svh"
  `include "flag_poweron_tests.svh"
  `include "result_tests.svh"
  `include "status_tests.svh"
  `include "status_probe_tests.svh"

  typedef enum int {
    GROUP_FIELD,
    GROUP_ONLINE,
    GROUP_REPAIR,
    GROUP_RELEASE
  } test_group_e;

  function automatic test_group_e group_of(input string name);
    if (name inside {"field_repair_no_spare", "field_fuse_vs_repair", "field_reload_mid_slice"})
      return GROUP_REPAIR;
    if (name.len() > 7 && name.substr(0, 6) == "online_") return GROUP_ONLINE;
    if (name.len() > 14 && name.substr(0, 13) == "field_release_") return GROUP_RELEASE;
    return GROUP_FIELD;
  endfunction

  // The online and repair tests watch the ports for online test, which the
  // offline runs of the other tests would trip.
  initial begin
    test_group_e group;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "field_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    group = group_of(test_name);
    u_h.test_name = test_name;
    u_h.online_checks = group != GROUP_FIELD;
    u_h.watchdog_limit = (group == GROUP_ONLINE) ? 3_000_000 :
        (group == GROUP_REPAIR) ? 4_000_000 : 20_000_000;
    void'($value$plusargs("WATCHDOG=%d", u_h.watchdog_limit));

    // The TAP starts from a random state, so it is reset before its first TCK edge
    if (group == GROUP_FIELD) begin
      void'($urandom(seed));
      u_h.u_apb.seed(seed);
      u_h.u_evt.seed(seed);
      u_h.tap_reset();
      repeat (4) @(negedge u_h.clk);
      if (cnm_fault_pkg::arrays_registered() != NUM_ALL_ARRAYS) begin
        u_h.fail($sformatf("%0d of %0d arrays have fault-injecting macro models",
                           cnm_fault_pkg::arrays_registered(), NUM_ALL_ARRAYS));
        u_h.finish_test();
      end
    end else begin
      u_h.tap_reset();
      @(negedge u_h.clk);
      u_h.u_efuse.erase_all();
      cnm_fault_pkg::clear_all_faults();
    end

`ifdef CNM_NETLIST
    if (group == GROUP_REPAIR) begin
      u_h.fail("the repair tests watch signals that a netlist does not keep");
      u_h.finish_test();
    end
`endif

    case (test_name)
      "field_regs": field_tests::test_regs();
      "field_irq": field_tests::test_irq();
      "field_apb_errors": field_tests::test_apb_errors();
      "field_offline": field_tests::test_offline();
      "field_resets": field_tests::test_resets();
      "field_rec_basic": field_tests::test_rec_basic();
      "field_rec_saturate": field_tests::test_rec_saturate();
      "field_rec_trigger": field_tests::test_rec_trigger();
      "field_rec_freeze": field_tests::test_rec_freeze();
      "online_clean": online_tests::test_clean();
      "online_clean_all": online_tests::test_clean_all(1'b1);
      "online_clean_banks": online_tests::test_clean_all(1'b0);
      "online_stuck_at": online_tests::test_stuck_at();
      "online_transition": online_tests::test_transition();
      "online_coupling": online_tests::test_coupling();
      "online_decoder": online_tests::test_decoder();
      "online_transient": online_tests::test_transient();
      "online_spare_fault": online_tests::test_spare_fault();
      "online_respare": online_tests::test_respare();
      "online_no_spare": online_tests::test_no_spare();
      "online_repair_traffic": online_tests::test_repair_traffic();
      "online_write_half": online_tests::test_write_half();
      "online_march_b": online_tests::test_march_b(1'b0);
      "online_snoop_rmw": online_tests::test_snoop_rmw();
      "online_lock_writes": online_tests::test_lock_writes();
      "online_reset_clk": online_tests::test_reset_clk();
      "online_reset_tap": online_tests::test_reset_tap();
      "online_cx_grant_timeout": online_tests::test_cx_grant_timeout();
      "online_cx_release_before_grant": online_tests::test_cx_release_before_grant();
      "online_cx_restore_writes": online_tests::test_cx_restore_writes();
      "online_cx_stalled_write": online_tests::test_cx_stalled_write();
      "online_cx_inflight_write": online_tests::test_cx_inflight_write();
      "online_cx_snoop_march_b": online_tests::test_march_b(1'b1);
      "online_snoop_latency": online_tests::test_snoop_latency();
      "online_pin_window": online_tests::test_pin_window();
      "field_repair_no_spare": repair_tests::test_no_spare();
      "field_fuse_vs_repair": repair_tests::test_fuse_vs_repair();
      "field_reload_mid_slice": repair_tests::test_reload_mid_slice();
      "field_release_irq_log": release_tests::release_irq_log();
      "field_release_reload_unrepairable": release_tests::release_reload_unrepairable();
      "field_release_settings_wait": release_tests::release_settings_wait();
      "field_release_fuse_map_retire": release_tests::release_fuse_map_retire();
      "field_lbist_apb": lbist_tests::test_apb();
      "field_lbist_slice": lbist_tests::test_slice();
      "field_lbist_quiet": lbist_tests::test_quiet();
      "field_lbist_refusals": lbist_tests::test_refusals();
      "field_lbist_poweron": lbist_tests::test_poweron();
      "field_spare_r38": spare_field_tests::test_r38();
      "field_spare_records": spare_field_tests::test_records();
      "field_spare_fused": begin
        int ids[$];
        spare_field_tests::test_fused(ids);
      end
      "online_mig_slice": migrate_tests::test_slice();
      "online_mig_command": migrate_tests::test_command();
      "online_mig_refused": migrate_tests::test_refused();
      "online_mig_pinned": migrate_tests::test_pinned(1'b0);
      "online_mig_pin_window": migrate_tests::test_pinned(1'b1);
      "online_mig_lock_timeout": migrate_tests::test_lock_timeout();
      "online_mig_spare_bad": migrate_tests::test_spare_bad();
      "online_mig_readback": migrate_tests::test_readback();
      "online_mig_stop": migrate_tests::test_stop();
      "online_mig_stop12": migrate_stop_tests::test_steps();
      "online_mig_step_field": migrate_stop_tests::test_step_field();
      "online_mig_reset": migrate_tests::test_reset();
      "online_mig_fuse": migrate_tests::test_fuse();
      "online_mig_after": migrate_tests::test_after();
      "field_ret_rise_first": supply_tests::test_error(RET_CAUSE_RISE, supply_tests::AT_FIRST_RUN);
      "field_ret_rise_retest": supply_tests::test_error(RET_CAUSE_RISE, supply_tests::AT_RETEST);
      "field_ret_fall_first": supply_tests::test_error(RET_CAUSE_FALL, supply_tests::AT_FIRST_RUN);
      "field_ret_fall_retest": supply_tests::test_error(RET_CAUSE_FALL, supply_tests::AT_RETEST);
      "field_ret_fall_idle": supply_tests::test_error(RET_CAUSE_FALL, supply_tests::AT_IDLE);
      "field_ret_withdraw_first":
      supply_tests::test_error(RET_CAUSE_WITHDRAW, supply_tests::AT_FIRST_RUN);
      "field_ret_withdraw_retest":
      supply_tests::test_error(RET_CAUSE_WITHDRAW, supply_tests::AT_RETEST);
      "field_ret_spurious_first":
      supply_tests::test_error(RET_CAUSE_SPURIOUS, supply_tests::AT_FIRST_RUN);
      "field_ret_spurious_retest":
      supply_tests::test_error(RET_CAUSE_SPURIOUS, supply_tests::AT_RETEST);
      "field_ret_spurious_idle": supply_tests::test_error(RET_CAUSE_SPURIOUS, supply_tests::AT_IDLE);
      "field_ret_late_ack": supply_tests::test_late_ack();
      "field_ret_resets": supply_tests::test_reset_phases();
      "field_ret_poweron": supply_tests::test_poweron();
      "field_ret_regs_pause": supply_tests::test_regs_pause();
      "field_ret_hold_run": supply_tests::test_hold_run();
      "field_ret_hold_screen": supply_tests::test_hold_screen();
      "field_ret_fall_held_run": supply_tests::test_error_held_run();
      "online_ret_hold_slice": supply_tests::test_hold_online();
      "online_ret_hold_migration": supply_tests::test_hold_migration();
      "online_ret_screen_slice": supply_tests::test_screen_in_slice();
      "online_flag_test_mats": flag_online_tests::test_slice(ALG_MATS_PLUS, STATE_TEST);
      "online_flag_test_march_x": flag_online_tests::test_slice(ALG_MARCH_X, STATE_TEST);
      "online_flag_predict": 
      flag_online_tests::test_slice(ALG_MATS_PLUS, flag_online_tests::STATE_PREDICT);
      "online_flag_mig_spare_test": flag_online_tests::test_migration(STATE_SPARE_TEST);
      "online_flag_mig_copy": flag_online_tests::test_migration(STATE_COPY);
      "field_lbist_hold": flag_online_tests::test_lbist_hold();
      "field_ret_flag_sweep": flag_poweron_tests::test_sweep(1);
      "field_ret_flag_sweeps": flag_poweron_tests::test_sweep(6);
      "field_ret_flag_spare": flag_poweron_tests::test_bist(1'b0, 1);
      "field_ret_flag_bist": flag_poweron_tests::test_bist(1'b1, 2);
      "field_result_rise_retest", "field_result_rise_rerun", "field_result_spurious_between",
          "field_result_spurious_sweep_a", "field_result_spurious_sweep_b",
          "field_result_retired_spares":
      result_field_tests::run(test_name);
      "field_status_done": status_field_tests::test_done();
      "field_status_sweep_1", "field_status_sweep_2": status_field_tests::test_sweep();
      "field_status_probe": probe_tests::test(1'b0);
      "field_status_probe_full": probe_tests::test(1'b1);
      default:
        if (test_name.len() > 13 && test_name.substr(0, 12) == "field_screen_")
          screen_field_tests::run(test_name);
        else if (test_name.len() >= 17 && test_name.substr(0, 16) == "online_flag_sweep")
          flag_online_tests::test_sweep();
        else u_h.fail($sformatf("unknown test %s", test_name));
    endcase
    if (group != GROUP_FIELD && u_h.u_lock.open_locks() != 0)
      u_h.fail("a lock is still held at the end");
    u_h.finish_test();
  end

endmodule
