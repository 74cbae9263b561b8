// Offline commands that stop a migration, by command and step

class migrate_stop_tests;

  localparam int CMD_RELOAD = 0;
  localparam int CMD_LBIST = 1;

  localparam int NO_STEP = -1;
  localparam int STATUS_LOCKED = 12;
  localparam int STATUS_PINNED = 13;
  localparam logic [31:0] READBACK_MASK = 32'h0000_07F1;
  localparam logic [31:0] STEP_MASK = 32'h0000_0006;

  static bit session_known = 1'b0;
  static lbist_settings_t session_settings;
  static lbist_outcome_t session_outcome;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static function string command_name(input int cmd);
    return (cmd == CMD_RELOAD) ? "RELOAD" : "LBIST";
  endfunction

  static function logic [31:0] command_bits(input int cmd);
    return 32'(1) << ((cmd == CMD_RELOAD) ? CTRL_RELOAD : CTRL_LBIST);
  endfunction

  // A write straight on the APB, returning the cycle in which PREADY is
  // high. After a command, BUSY reads 1 from that cycle.
  static task write_now(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                        output longint unsigned ready_cycle);
    apb_txn_t txn;
    u_h.u_apb.transfer(1'b1, {addr, 2'b00}, data, 4'hF, 3'b001, txn);
    if (txn.err !== 1'b0) fail($sformatf("write of 0x%03h: pslverr %b", addr, txn.err));
    ready_cycle = txn.end_cycle;
  endtask

  // The session that the LBIST registers hold after reset, predicted once
  static function void predict_session();
    if (session_known) return;
    session_settings = lbist_tests::poweron_settings();
    session_outcome = lbist_tests::predict(session_settings);
    session_known = 1'b1;
  endfunction

  static task wait_done(input int cmd, input string label);
    logic [31:0] status;
    logic [31:0] lbist;
    longint unsigned start;
    bit done;
    start = u_h.cycle;
    do begin
      migrate_tests::cycles(32);
      u_h.reg_read(REG_STATUS, status);
      lbist = '0;
      if (cmd == CMD_LBIST) u_h.reg_read(REG_LBIST_BASE + REG_ADDR_W'(LBIST_STATUS), lbist);
      done = !status[ST_BUSY] && status[ST_FUNC_READY] &&
          ((cmd == CMD_LBIST) ? lbist[LBIST_ST_DONE] : status[ST_RUN_DONE]);
    end while (!done && u_h.cycle - start < 300_000);
    if (!done) fail($sformatf("%s: %s not done (STATUS %08h)", label, command_name(cmd), status));
    if (status[ST_CMD_ERR]) fail($sformatf("%s: CMD_ERR (STATUS %08h)", label, status));
    u_h.reg_write(REG_STATUS, status);
  endtask

  static task expect_init(input logic [31:0] want, input string label);
    logic [31:0] data;
    for (int k = 0; k < NUM_DAT_ARRAYS / 32; k++) begin
      migrate_tests::onl_read(ONL_INIT0 + 5'(k), data);
      if (data !== want)
        fail($sformatf("%s: ONL_INIT%0d %08h, expected %08h", label, k, data, want));
    end
  endtask

  // One migration of (bank, way) stopped by `cmd` over the APB once
  // ONL_STATUS shows `state`, with traffic on every way of the bank from
  // then until the checks. The stop must fall in `want_step`, or with
  // NO_STEP the entry tells the step, and the rest is judged against that.
  // `step` returns the step of the entry, or NO_STEP when there is none. The
  // step field of ONL_MIGRATE is left to test_step_field.
  static task stop_case(input int bank, input int way, input int cmd, input int state,
                        input int want_step, input string label, output int step);
    int pair;
    int id;
    int c0;
    int judged_step;
    logic [31:0] slices;
    logic [31:0] data;
    logic [31:0] want_readback;
    longint unsigned busy;
    longint unsigned first_op;
    longint unsigned c0_cycle;
    onl_log_t got[$];
    mig_stop_t want;

    pair = pair_of_bank(bank);
    id = dat_id(bank, way);
    step = NO_STEP;
    first_op = 0;
    if (cmd == CMD_LBIST) predict_session();
    migrate_tests::onl_read(ONL_SLICES, slices);
    u_h.reg_write(REG_STATUS, '1);
    u_h.u_lock.clear_history();
    u_h.u_mon.count_start(spare_id(pair));
    if (cmd == CMD_LBIST) cc_trace_start();

    migrate_tests::migrate(bank, way);
    migrate_tests::wait_state(state, 200_000, label);
    migrate_tests::start_traffic(bank, '1, '1, 30);
    write_now(REG_CTRL, command_bits(cmd), busy);
    wait_done(cmd, label);
    migrate_tests::cycles(4);
    cc_tracing = 1'b0;
    migrate_tests::wait_migration_end(label);
    u_h.u_mon.count_stop();
    if (u_h.u_mon.counted_ops != 0) begin
      first_op = migrate_tests::cycle_at(u_h.u_mon.first_op_at);
      note($sformatf("%s: %0d operations at the spare, cycles %0d to %0d, BUSY from %0d", label,
                     u_h.u_mon.counted_ops, first_op,
                     migrate_tests::cycle_at(u_h.u_mon.last_op_at), busy));
    end

    // The one log entry and what the step implies
    migrate_tests::read_logs(got);
    if (got.size() != 1) begin
      fail($sformatf("%s: %0d log entries, expected one", label, got.size()));
      foreach (got[i]) note($sformatf("  got %s", log_string(got[i])));
      return;
    end
    if (got[0].kind == LOG_KIND_MIGRATE_STOPPED) step = got[0].addr;
    judged_step = (want_step != NO_STEP) ? want_step : step;
    if (judged_step == NO_STEP) begin
      fail($sformatf("%s: log entry %s, the command did not stop the migration", label,
                     log_string(got[0])));
      if (got[0].kind == LOG_KIND_MIGRATED) migration_done(bank, way, 0);
      return;
    end
    want = predict_stop(bank, way, judged_step);
    migrate_tests::count_entry(want.entry.kind);
    if (got[0].kind != want.entry.kind || got[0].id != want.entry.id ||
        got[0].addr != want.entry.addr)
      fail($sformatf("%s: log entry %s, expected %s", label, log_string(got[0]),
                     log_string(want.entry)));
    if (!want.spare_used && u_h.u_mon.counted_ops != 0)
      fail($sformatf("%s: %0d operations at the spare in a migration stopped in step 0", label,
                     u_h.u_mon.counted_ops));
    if (want.locks != (u_h.u_lock.history.size() != 0))
      fail($sformatf("%s: %0d lock requests in a migration stopped in step %0d", label,
                     u_h.u_lock.history.size(), judged_step));
    if (u_h.u_lock.open_locks() != 0) fail($sformatf("%s: the lock is still held", label));

    // Engine registers
    migrate_tests::onl_read(ONL_STATUS, data);
    if (data[STATUS_IN_SLICE] || data[STATUS_LOCKED] || data[STATUS_PINNED] ||
        int'(data[3:0]) > 1)
      fail($sformatf("%s: ONL_STATUS %08h after the stop", label, data));
    want_readback = migrate_readback(1'b0, judged_step, bank, way) & READBACK_MASK;
    migrate_tests::onl_read(migrate_tests::ONL_MIGRATE, data);
    if ((data & READBACK_MASK) !== want_readback)
      fail($sformatf("%s: ONL_MIGRATE %08h, expected %08h outside the step field", label,
                     data & READBACK_MASK, want_readback));
    migrate_tests::onl_read(ONL_SLICES, data);
    if (data[15:0] != slices[15:0] + 16'd1)
      fail($sformatf("%s: ONL_SLICES %08h, %08h before", label, data, slices));
    migrate_tests::expect_irq(1'b0, 1'b1, label);

    // Map word and image entries as they were
    migrate_tests::expect_maps(label);
    migrate_tests::expect_entry(spare_id(pair), img[spare_id(pair)], label);
    migrate_tests::expect_entry(id, img[id], label);

    // The command itself
    case (cmd)
      CMD_RELOAD: expect_init('1, label);
      default: begin
        expect_init('1, label);
        c0 = lbist_tests::session_start(0, 1'b0);
        lbist_tests::check_session(session_settings, session_outcome.runs, c0, 1'b0, 1'b0, label);
        lbist_tests::expect_results(session_outcome, 1'b0, label);
        if (c0 >= 0) begin
          c0_cycle = cc_trace[c0].cycle;
          if (u_h.u_mon.counted_ops != 0 &&
              migrate_tests::cycle_at(u_h.u_mon.last_op_at) >= c0_cycle)
            fail($sformatf("%s: spare operation in cycle %0d, session cycle 0 is %0d", label,
                           migrate_tests::cycle_at(u_h.u_mon.last_op_at), c0_cycle));
          if (u_h.u_lock.history.size() != 0 && u_h.u_lock.history[0].release_cycle >= c0_cycle)
            fail($sformatf("%s: lock released in cycle %0d, session cycle 0 is %0d", label,
                           u_h.u_lock.history[0].release_cycle, c0_cycle));
        end
      end
    endcase

    migrate_tests::stop_traffic();
    migrate_tests::read_way(bank, way, label);
  endtask

  // A RELOAD and a session in the spare test and a session in the copy,
  // each with traffic on every way of the bank, then a migration of the
  // same way that completes and serves the way from the spare
  static task test_steps();
    int bank;
    int way;
    int step;
    bank = 3;
    way = 2;
    u_h.u_efuse.erase_all();
    migrate_tests::power_on("power-on");
    migrate_tests::fill_way(bank, way);
    migrate_tests::onl_setup('{}, ALG_MARCH_CM);

    stop_case(bank, way, CMD_RELOAD, STATE_SPARE_TEST, MIG_STEP_SPARE_TEST, "RELOAD in step 1",
              step);
    stop_case(bank, way, CMD_LBIST, STATE_SPARE_TEST, MIG_STEP_SPARE_TEST, "LBIST in step 1",
              step);
    stop_case(bank, way, CMD_LBIST, STATE_COPY, MIG_STEP_COPY, "LBIST in step 2", step);

    migrate_tests::migrate_clean(bank, way, "migration after the stops");
    migrate_tests::read_way(bank, way, "after the migration");
    migrate_tests::replaced_traffic(bank, way, "after the migration");
    migrate_tests::expect_counts("steps: end");
  endtask

  // ONL_MIGRATE [2:1] once a migration has ended: the step it stopped in,
  // then 3 after a migration that switched
  static task expect_step_field(input int bank, input int way, input int step,
                                input string label);
    logic [31:0] data;
    logic [31:0] want;
    want = migrate_readback(1'b0, step, bank, way);
    migrate_tests::onl_read(migrate_tests::ONL_MIGRATE, data);
    if ((data & (READBACK_MASK | STEP_MASK)) !== want)
      fail($sformatf("%s: ONL_MIGRATE %08h, expected %08h", label,
                     data & (READBACK_MASK | STEP_MASK), want));
  endtask

  static task test_step_field();
    int bank;
    int way;
    int step;
    bank = 0;
    way = 7;
    u_h.u_efuse.erase_all();
    migrate_tests::power_on("power-on");
    migrate_tests::fill_way(bank, way);
    migrate_tests::onl_setup('{}, ALG_MARCH_CM);
    stop_case(bank, way, CMD_LBIST, STATE_SPARE_TEST, MIG_STEP_SPARE_TEST, "LBIST in step 1",
              step);
    expect_step_field(bank, way, MIG_STEP_SPARE_TEST, "stopped in step 1");
    migrate_tests::migrate_clean(bank, way, "migration that switches");
    expect_step_field(bank, way, MIG_STEP_SWITCH, "after the switch");
    migrate_tests::expect_counts("step field: end");
  endtask

endclass
