// The not-nominal flag against online slices and migrations, and a hold under a logic BIST session

// Port samples, taken at the rising edge that ends each cycle while a test
// watches, and the cycles of macro accesses. A macro access is seen at the
// falling edge after the edge that took it.
typedef struct packed {
  longint unsigned cycle;
  logic ready;  // any data, tag or snoop-filter port ready
  logic func_ready;
  logic ret_ack;
} flag_sample_t;

bit flag_watching = 1'b0;
flag_sample_t flag_trace[$];
longint unsigned flag_accesses[$];
realtime flag_access_seen = 0;

function automatic void flag_watch_start();
  flag_trace.delete();
  flag_accesses.delete();
  flag_access_seen = cnm_fault_pkg::last_access_time;
  flag_watching = 1'b1;
endfunction

function automatic void flag_trace_push(input flag_sample_t sample);
  flag_trace.push_back(sample);
endfunction

function automatic void flag_access_push(input longint unsigned at);
  flag_accesses.push_back(at);
endfunction

always @(posedge u_h.clk)
  if (flag_watching)
    flag_trace_push('{u_h.cycle, (u_h.dat_ready != '0 || u_h.tag_ready != '0 ||
                                  u_h.sf_ready != '0), u_h.func_ready, u_h.ret_ack});

always @(negedge u_h.clk) begin
  if (flag_watching && cnm_fault_pkg::last_access_time != flag_access_seen) flag_access_push(u_h.cycle - 1);
  flag_access_seen = cnm_fault_pkg::last_access_time;
end

class flag_online_tests;

  localparam int BANK = 6;
  localparam int WAY = 10;
  localparam int OTHER_BANK = 1;
  localparam int OTHER_WAY = 4;
  localparam int TRAFFIC_RATE = 60;
  localparam int STARVE = 4;
  localparam int RETRY = 3;
  localparam int LOCK_TIMEOUT = 20_000;
  localparam int MAX_PULSE = 12;
  localparam int MAX_DELAY = 256;
  localparam int POLL_SLACK = 64;
  localparam int STATE_PREDICT = 4;
  localparam int STATE_TEST_PASS = 5;
  localparam int STATUS_LOCKED = 12;
  localparam int STATUS_PINNED = 13;

  static int unsigned flag_rng = 32'h510E_527F;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  static function int unsigned below(input int unsigned limit);
    flag_rng ^= flag_rng << 13;
    flag_rng ^= flag_rng >> 17;
    flag_rng ^= flag_rng << 5;
    return (limit == 0) ? flag_rng : flag_rng % limit;
  endfunction

  // Pulse length and the first draws follow the seed
  static function void seed_draws();
    flag_rng ^= seed * 32'h9E37_79B9;
    if (flag_rng == 0) flag_rng = 32'h510E_527F;
    void'(below(0));
  endfunction

  static function int pulse_length();
    int length;
    if ($value$plusargs("PULSE=%d", length)) return length;
    return 1 + int'(below(MAX_PULSE));
  endfunction

  // A slice or migration that never ends keeps its lock, and the controller
  // then holds its writes to the way for good, so no later step could drain
  // the traffic. The test stops at once instead.
  static task give_up(input string msg);
    fail(msg);
    u_h.finish_test();
  endtask

  // Bounds
  // The specification bounds a slice in engine operations: ONL_RETRY aborted
  // attempts with their restores, the lock timeout and one locked run. We
  // allow every operation its starvation wait, the stolen cycle and four
  // cycles of read latency in the engine.
  static function longint unsigned operation_cycles(input longint unsigned operations);
    return operations * (STARVE + 5);
  endfunction

  static function longint unsigned slice_bound(input int alg);
    int reads;
    int writes;
    longint unsigned run;
    slice_op_counts(alg, reads, writes);
    run = 2 * (reads + writes);
    return operation_cycles(RETRY * (run + 3 * DAT_ROWS) + run) + LOCK_TIMEOUT;
  endfunction

  // Spare test and copy, 10 and 3 operations per word
  static function longint unsigned migration_bound();
    return operation_cycles(13 * DAT_ROWS) + LOCK_TIMEOUT;
  endfunction

  // The spurious acknowledge
  // `length` cycles of i_ret_ack with no request, in the state the engine
  // shows. The engine must still show it afterwards, so that the flag is
  // known to have met that state.
  static task pulse(input int length, input int state, input bit locked, input string label,
                    output longint unsigned first);
    logic [31:0] status;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    flag_watch_start();
    u_h.u_pm.spurious_ack(length);
    cycles(4);
    flag_watching = 1'b0;
    rec = supply_tests::last_record(cnm_pm_bfm_pkg::HS_SPURIOUS);
    first = rec.ack_rise;
    u_h.reg_read(REG_ONL_BASE + REG_ADDR_W'(ONL_STATUS), status);
    if (int'(status[3:0]) != state || !status[STATUS_IN_SLICE] || status[STATUS_LOCKED] !== locked)
      fail($sformatf("%s: ONL_STATUS %08h after the acknowledge, the case needs state %0d%s",
                     label, status, state, locked ? " locked" : ""));
    check_flag_window(first, length, label);
    supply_tests::check_ret_status(idle_error(RET_CAUSE_SPURIOUS), label);
    u_h.reg_write(REG_STATUS, 32'(1) << ST_RET_ERR);
    u_h.reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RET_ERR);
  endtask

  // With the pin high in cycles K to K + L - 1 the flag is set in cycles
  // K + 3 to K + L + 2, and no port is ready and no macro accessed in them
  static function void check_flag_window(input longint unsigned first, input int length,
                                         input string label);
    longint unsigned from;
    longint unsigned to;
    int seen;
    int pin_high;
    from = first + 3;
    to = first + longint'(length) + 2;
    seen = 0;
    pin_high = 0;
    if (first == 0) begin
      fail($sformatf("%s: no acknowledge pulse recorded", label));
      return;
    end
    foreach (flag_trace[i]) begin
      if (flag_trace[i].ret_ack === 1'b1) begin
        pin_high++;
        if (flag_trace[i].cycle < first || flag_trace[i].cycle >= first + longint'(length))
          fail($sformatf("%s: i_ret_ack high in cycle %0d, the pulse is cycles %0d to %0d", label,
                         flag_trace[i].cycle, first, first + longint'(length) - 1));
      end
      if (flag_trace[i].cycle < from || flag_trace[i].cycle > to) continue;
      seen++;
      if (flag_trace[i].ready !== 1'b0)
        fail($sformatf("%s: a port is ready in cycle %0d, flag cycle %0d of %0d", label,
                       flag_trace[i].cycle, flag_trace[i].cycle - from + 1, length));
    end
    if (pin_high != length)
      fail($sformatf("%s: i_ret_ack high for %0d cycles, %0d asked for", label, pin_high, length));
    if (seen != length) fail($sformatf("%s: %0d of %0d flag cycles sampled", label, seen, length));
    foreach (flag_accesses[i])
      if (flag_accesses[i] >= from && flag_accesses[i] <= to)
        fail($sformatf("%s: array access in cycle %0d under the flag (cycles %0d to %0d)", label,
                       flag_accesses[i], from, to));
    note($sformatf("%s: acknowledge in cycles %0d to %0d, flag %0d to %0d", label, first,
                   first + longint'(length) - 1, from, to));
  endfunction

  static task onl_status(output logic [31:0] status);
    u_h.reg_read(REG_ONL_BASE + REG_ADDR_W'(ONL_STATUS), status);
  endtask

  static task wait_locked_state(input int state, input bit locked, input string label);
    logic [31:0] status;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      onl_status(status);
      if (int'(status[3:0]) == state && status[STATUS_LOCKED] === locked) break;
      cycles(2);
    end while (u_h.cycle - start < 400_000);
    if (int'(status[3:0]) != state || status[STATUS_LOCKED] !== locked)
      give_up($sformatf("%s: engine not in state %0d%s within 400000 cycles, ONL_STATUS %08h",
                        label, state, locked ? " locked" : "", status));
  endtask

  // A slice of the way under reads and writes of its bank, the flag in
  // `state`. With `locked` the traffic writes the way too, so the slice
  // takes the lock after ONL_RETRY aborts and the flag meets the locked run.
  static task slice_case(input int alg, input int state, input int length, input bit locked,
                         input string label);
    logic [31:0] data;
    logic [31:0] status;
    onl_log_t none[$];
    longint unsigned first;
    longint unsigned bound;
    longint unsigned took;
    int base;
    int now;
    int id;

    id = dat_id(BANK, WAY);
    bound = slice_bound(alg) + longint'(length) + 3 + POLL_SLACK;
    online_tests::traffic(BANK, '1, locked ? '1 : ~(NUM_WAYS'(1) << WAY), TRAFFIC_RATE);
    online_tests::onl_configure('{id}, alg, 1, STARVE, RETRY, LOCK_TIMEOUT);
    online_tests::onl_enable(1'b1);
    wait_locked_state(state, locked, label);
    online_tests::onl_slices(base);
    cycles(below(MAX_DELAY));
    pulse(length, state, locked, label, first);

    // the slice goes on and ends
    do begin
      cycles(POLL_GAP);
      online_tests::onl_slices(now);
    end while (now == base && u_h.cycle - first < bound);
    took = u_h.cycle - first;
    if (now == base) begin
      onl_status(status);
      give_up($sformatf("%s: the slice has not ended %0d cycles after the acknowledge, ONL_STATUS %08h, lock request %b",
                        label, took, status, u_h.lock_req[BANK].req));
      return;
    end
    note($sformatf("%s: slice ended within %0d cycles of the acknowledge, bound %0d", label, took,
                   bound));

    online_tests::onl_stop(label);
    online_tests::traffic_stop();
    onl_status(status);
    if (status[STATUS_IN_SLICE] || status[STATUS_LOCKED] || status[STATUS_PINNED])
      fail($sformatf("%s: ONL_STATUS %08h after the stop", label, status));
    if (u_h.u_lock.open_locks() != 0) fail($sformatf("%s: a lock is still held", label));
    online_tests::expect_logs(none, label);
    migrate_tests::read_way(BANK, WAY, label);
  endtask

  static task slice_start(input string label);
    u_h.u_efuse.erase_all();
    supply_tests::pm_defaults();
    seed_draws();
    u_h.power_on(1'b0, "power-on");
    online_tests::fill_way(BANK, WAY);
  endtask

  // Tests

  static task test_slice(input int alg, input int state);
    string label;
    int length;
    slice_start("power-on");
    length = pulse_length();
    label = $sformatf("ALG %0d, %0d-cycle acknowledge in state %0d", alg, length, state);
    slice_case(alg, state, length, 1'b1, label);
  endtask

  // Every pulse length in both passes and both algorithms, locked for even
  // lengths and unlocked for odd ones
  static task test_sweep();
    string label;
    slice_start("power-on");
    for (int alg = 0; alg < 2; alg++)
    for (int state = STATE_PREDICT; state <= STATE_TEST_PASS; state++)
    for (int length = 1; length <= MAX_PULSE; length++) begin
      label = $sformatf("ALG %0d, %0d-cycle acknowledge in state %0d", alg, length, state);
      slice_case(alg, state, length, length % 2 == 0, label);
    end
  endtask

  // A migration by command meets the flag in its spare test or its copy. It
  // goes on and switches, and a later command to another pair is taken.
  static task test_migration(input int state);
    string label;
    int length;
    int id;
    longint unsigned first;
    longint unsigned bound;
    longint unsigned took;
    logic [31:0] status;
    bit running;
    int step;
    int way;
    int bank;

    u_h.u_efuse.erase_all();
    supply_tests::pm_defaults();
    seed_draws();
    migrate_tests::power_on("power-on");
    length = pulse_length();
    label = $sformatf("%0d-cycle acknowledge in migration state %0d", length, state);
    id = dat_id(BANK, WAY);
    bound = migration_bound() + longint'(length) + 3 + POLL_SLACK;
    migrate_tests::fill_way(BANK, WAY);
    migrate_tests::fill_way(OTHER_BANK, OTHER_WAY);
    migrate_tests::onl_setup('{}, ALG_MARCH_CM, 1'b1, LOCK_TIMEOUT, RETRY);
    migrate_tests::expect_clean_copy(BANK, WAY, 1'b0, 0, label);
    migrate_tests::start_traffic(BANK, '1, '1, TRAFFIC_RATE);
    migrate_tests::migrate(BANK, WAY);
    wait_locked_state(state, state == STATE_COPY, label);
    cycles(below(MAX_DELAY));
    pulse(length, state, state == STATE_COPY, label, first);

    // the migration goes on and switches
    do begin
      cycles(POLL_GAP);
      migrate_tests::migrate_status(running, step, way, bank);
      onl_status(status);
    end while ((running || status[STATUS_IN_SLICE]) && u_h.cycle - first < bound);
    took = u_h.cycle - first;
    if (running || status[STATUS_IN_SLICE]) begin
      give_up($sformatf("%s: the migration runs %0d cycles after the acknowledge, ONL_MIGRATE step %0d, ONL_STATUS %08h",
                        label, took, step, status));
      return;
    end
    note($sformatf("%s: migration ended within %0d cycles of the acknowledge, bound %0d", label,
                   took, bound));
    migrate_tests::stop_traffic();
    migration_done(BANK, WAY, 0);
    migrate_tests::expect_log(LOG_KIND_MIGRATED, id, 0, label);
    migrate_tests::expect_irq(1'b1, 1'b0, label);
    migrate_tests::expect_maps(label);
    migrate_tests::expect_status(1'b0, WAY, BANK, label);
    if (u_h.u_lock.open_locks() != 0) fail($sformatf("%s: a lock is still held", label));
    migrate_tests::read_way(BANK, WAY, label);

    label = "later migration";
    migrate_tests::migrate_clean(OTHER_BANK, OTHER_WAY, label);
    migrate_tests::read_way(OTHER_BANK, OTHER_WAY, label);
    migrate_tests::read_way(BANK, WAY, label);
    migrate_tests::expect_counts(label);
  endtask

  // A hold raised about 200 cycles into a logic BIST session by command. The
  // session runs as the reference says, ends under the hold, and the ports
  // stay down until the hold acknowledge falls and rise in the next cycle.
  static task test_lbist_hold();
    localparam int HOLD_AT = 200;
    lbist_settings_t s;
    lbist_outcome_t outcome;
    apb_txn_t cmd;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    logic [31:0] data;
    longint unsigned c0;
    longint unsigned done_at;
    longint unsigned start;
    longint unsigned ports_up;
    int index;
    int unsigned checked;
    string label;

    label = "hold in a logic BIST session";
    u_h.u_efuse.erase_all();
    supply_tests::pm_defaults();
    seed_draws();
    u_h.power_on(1'b0, "power-on");

    // contents that the session and the hold leave alone
    for (int b = 0; b < NUM_BANKS; b++)
    for (int w = 0; w < NUM_WAYS; w += 5) post_write(b, w, 7 * w + b, {4{below(0)}});
    u_h.u_cache.wait_idle();

    s.seed = 32'h6A09_E667 ^ seed;
    s.shift = 40;
    s.patterns = 40;
    s.div = 2;
    s.dead = 3;
    s.captures = 2;
    s.rst_len = 5;
    s.tp_en = 1'b1;
    s.repeat_run = 1'b1;
    s.mask = 32'hC000_0000;
    s.expect_sig = '0;
    s.expect_sig = lbist_tests::signature(s);
    outcome = lbist_tests::predict(s);
    if (!outcome.pass) fail("reference: the session does not pass on its own signature");
    done_at = outcome.runs * lbist_ref::run_cycles(s) + s.rst_len + 1;
    if (done_at < 4 * HOLD_AT) fail($sformatf("a session of %0d cycles is too short", done_at));
    lbist_tests::write_settings(s);
    lbist_tests::clear_flags();

    // the session, with the hold raised in it
    @(negedge u_h.clk);
    flag_watch_start();
    cc_trace_start();
    lbist_tests::command(32'(1) << CTRL_LBIST, cmd);
    start = u_h.cycle;
    while (u_h.func_ready === 1'b1 && u_h.cycle - start < 10_000) @(posedge u_h.clk);
    if (u_h.func_ready === 1'b1) begin
      give_up($sformatf("%s: no session started", label));
      return;
    end
    c0 = u_h.cycle;
    while (u_h.cycle < c0 + HOLD_AT) @(posedge u_h.clk);
    u_h.u_pm.hold_request(1);
    rec = supply_tests::last_record(cnm_pm_bfm_pkg::HS_HOLD);
    if (rec.hold_ack_rise == 0 || rec.hold_ack_rise >= c0 + done_at)
      fail($sformatf("%s: hold acknowledged in cycle %0d, session cycle 0 is %0d and it ends in %0d",
                     label, rec.hold_ack_rise, c0, c0 + done_at));
    else note($sformatf("%s: hold raised in session cycle %0d, acknowledged in %0d", label,
                        rec.req_rise - c0, rec.hold_ack_rise - c0));

    // the session ends under the hold, and the ports stay down
    start = u_h.cycle;
    do begin
      cycles(16);
      u_h.apb_read(REG_STATUS, data);
    end while (data[ST_BUSY] && u_h.cycle - start < 100_000);
    if (data[ST_BUSY]) begin
      give_up($sformatf("%s: STATUS %08h, the session does not end", label, data));
      return;
    end
    cycles(300);
    if (u_h.func_ready !== 1'b0 || u_h.pm_hold_ack !== 1'b1)
      fail($sformatf("%s: func_ready %b, o_pm_hold_ack %b after the session under the hold", label,
                     u_h.func_ready, u_h.pm_hold_ack));
    lbist_tests::expect_results(outcome, 1'b0, label);
    u_h.u_pm.hold_release();
    supply_tests::wait_func_ready(label, 10_000);
    cycles(4);
    flag_watching = 1'b0;
    cc_tracing = 1'b0;

    // controller ports cycle by cycle, func_ready left to the checks below
    index = lbist_tests::session_start(0, 1'b0);
    lbist_tests::check_session(s, outcome.runs, index, 1'b1, 1'b0, label);
    lbist_tests::check_scan_in(label);
    rec = supply_tests::last_record(cnm_pm_bfm_pkg::HS_HOLD);
    if (rec.hold_ack_fall == 0) fail($sformatf("%s: the hold acknowledge never fell", label));
    ports_up = 0;
    foreach (flag_trace[i]) begin
      if (flag_trace[i].cycle < c0) continue;
      if (flag_trace[i].func_ready === 1'b1 || flag_trace[i].ready !== 1'b0) begin
        ports_up = flag_trace[i].cycle;
        break;
      end
    end
    if (ports_up != rec.hold_ack_fall + 1)
      fail($sformatf("%s: ports up in cycle %0d, the hold acknowledge fell in %0d", label, ports_up,
                     rec.hold_ack_fall));
    else note($sformatf("%s: session cycles 0 to %0d, hold acknowledged %0d to %0d, ports up in %0d",
                        label, done_at, rec.hold_ack_rise - c0, rec.hold_ack_fall - c0,
                        ports_up - c0));
    foreach (flag_trace[i])
      if (flag_trace[i].cycle >= ports_up && flag_trace[i].func_ready !== 1'b1)
        fail($sformatf("%s: func_ready low again in cycle %0d", label, flag_trace[i].cycle));
    lbist_tests::expect_status(32'h1 << ST_FUNC_READY, 32'h1 << ST_BUSY | 32'h1 << ST_FUNC_READY,
                               label);

    // every word written before is still there
    checked = u_h.reads_checked;
    for (int b = 0; b < NUM_BANKS; b++)
    for (int w = 0; w < NUM_WAYS; w += 5) begin
      post_read(b, w, 7 * w + b);
      post_read(b, w, 7 * w + b + 1);
    end
    u_h.u_cache.wait_idle();
    repeat (2) @(negedge u_h.clk);
    if (u_h.reads_checked - checked != 2 * NUM_BANKS * 4)
      fail($sformatf("%s: %0d of %0d reads judged after the hold", label, u_h.reads_checked - checked,
                     2 * NUM_BANKS * 4));
    supply_tests::port_access(label);
  endtask

endclass
