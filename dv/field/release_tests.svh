// Field-build tests of the release rules, run by +TEST=<name>
class release_tests;

  localparam int STATE_IDLE = 0;
  localparam int STATE_TEST = 5;
  localparam int STATUS_IN_SLICE = 11;
  localparam int HOLD_INTERVAL = 24'hFF_FFFF;
  localparam int LOG_COUNT_W = 4;
  localparam int FUSE_LIMIT = 400_000;
  localparam int SKIP_TRIALS = 6;
  localparam int REPAIR_TRIALS = 4;

  typedef struct {
    longint unsigned call;
    int count;
  } poll_t;

  // Cycles of the o_irq rise and of the log polls of one slice
  static longint unsigned irq_rise;
  static int irq_rises;
  static poll_t polls[$];
  static bit polling;

  static int unsigned rng = 32'h3C6E_F372;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  static function logic [DAT_BITS-1:0] random_word();
    logic [DAT_BITS-1:0] word;
    for (int i = 0; i < DAT_BITS; i += 32) begin
      rng ^= rng << 13;
      rng ^= rng >> 17;
      rng ^= rng << 5;
      word[i+:32] = rng;
    end
    return word;
  endfunction

  // Common start: fuses as given, no faults, a power-on without BIST
  static task start(input logic [31:0] slots[$]);
    u_h.online_checks = 1'b1;
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    foreach (slots[s]) u_h.u_efuse.preset(7'(s), slots[s]);
    u_h.power_on(1'b0, "power-on");
  endtask

  // Online engine registers
  static task onl_write(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] data);
    u_h.reg_write(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task onl_read(input logic [UNIT_REG_W-1:0] offset, output logic [31:0] data);
    u_h.reg_read(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  // One slice of one array, then the engine stops after it
  static task onl_start(input int id, input int alg, input int interval = 16);
    logic [NUM_DAT_ARRAYS-1:0] mask;
    mask = '0;
    mask[id] = 1'b1;
    for (int k = 0; k < NUM_DAT_ARRAYS / 32; k++)
      onl_write(cnm_online_pkg::ONL_MASK0 + 5'(k), mask[32*k+:32]);
    onl_write(cnm_online_pkg::ONL_INTERVAL, 32'(interval));
    onl_write(cnm_online_pkg::ONL_STARVE, 32'd4);
    onl_write(cnm_online_pkg::ONL_RETRY, 32'd3);
    onl_write(cnm_online_pkg::ONL_TIMEOUT, 32'd100_000);
    onl_write(cnm_online_pkg::ONL_CTRL, 32'(1 | alg << 1));
  endtask

  static task onl_wait_state(input int state, input string label);
    logic [31:0] data;
    longint unsigned begin_cycle;
    begin_cycle = u_h.cycle;
    do onl_read(cnm_online_pkg::ONL_STATUS, data);
    while (int'(data[3:0]) != state && u_h.cycle - begin_cycle < 400_000);
    if (int'(data[3:0]) != state) fail($sformatf("%s: engine never in state %0d", label, state));
  endtask

  // Clearing EN lets the running slice finish and starts no other
  static task onl_stop_after_slice(input string label);
    logic [31:0] data;
    longint unsigned begin_cycle;
    begin_cycle = u_h.cycle;
    do onl_read(cnm_online_pkg::ONL_STATUS, data);
    while (!data[STATUS_IN_SLICE] && u_h.cycle - begin_cycle < 100_000);
    if (!data[STATUS_IN_SLICE]) fail($sformatf("%s: no slice started", label));
    onl_write(cnm_online_pkg::ONL_INTERVAL, HOLD_INTERVAL);
    onl_write(cnm_online_pkg::ONL_CTRL, 32'(ALG_MATS_PLUS << 1));
  endtask

  static task wait_idle_engine(input longint unsigned limit, input string label);
    logic [31:0] data;
    longint unsigned begin_cycle;
    begin_cycle = u_h.cycle;
    do begin
      cycles(16);
      onl_read(cnm_online_pkg::ONL_STATUS, data);
    end while ((data[3:0] != STATE_IDLE || data[STATUS_IN_SLICE]) &&
               u_h.cycle - begin_cycle < limit);
    if (data[3:0] != STATE_IDLE || data[STATUS_IN_SLICE])
      fail($sformatf("%s: engine not idle after %0d cycles (ONL_STATUS %08h)", label, limit,
                     data));
  endtask

  static task expect_logs(input onl_log_t want[$], input string label);
    logic [31:0] count;
    logic [31:0] data;
    onl_log_t got[$];
    onl_read(cnm_online_pkg::ONL_LOG_STATUS, count);
    for (int i = 0; i < int'(count[LOG_COUNT_W-1:0]); i++) begin
      onl_read(cnm_online_pkg::ONL_LOG, data);
      got.push_back('{int'(data[26:24]), int'(data[22:16]), int'(data[8:0])});
    end
    if (got.size() != want.size()) begin
      fail($sformatf("%s: %0d log entries, expected %0d", label, got.size(), want.size()));
      foreach (got[i]) note($sformatf("  got %s", log_string(got[i])));
      return;
    end
    foreach (want[i])
      if (got[i].kind != want[i].kind || got[i].id != want[i].id || got[i].addr != want[i].addr)
        fail($sformatf("%s: log entry %0d is %s, expected %s", label, i, log_string(got[i]),
                       log_string(want[i])));
  endtask

  static task expect_image(input int id, input string label);
    img_entry_t got;
    u_h.read_image(id, got);
    if (got !== img[id])
      fail($sformatf("%s: image of array %0d is %016h, expected %016h", label, id, got, img[id]));
  endtask

  // Traffic through the cache model, judged by the harness scoreboard
  static task post_write(input int id, input int row, input logic [DAT_BITS-1:0] data);
    void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_DAT, id / NUM_WAYS, 1'b1, id % NUM_WAYS, row,
                                                data)));
  endtask

  static task post_read(input int id, input int row);
    void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_DAT, id / NUM_WAYS, 1'b0, id % NUM_WAYS, row,
                                                '0)));
  endtask

  static task write_rows(input int id, input int first, input int count);
    for (int r = first; r < first + count; r++) post_write(id, r, random_word());
    u_h.u_cache.wait_idle();
  endtask

  static task read_way(input int id, input string label);
    int judged;
    judged = u_h.reads_checked;
    for (int r = 0; r < DAT_ROWS; r++) post_read(id, r);
    u_h.u_cache.wait_idle();
    cycles(2);
    if (u_h.reads_checked - judged != DAT_ROWS)
      fail($sformatf("%s: array %0d: %0d of %0d reads judged", label, id,
                     u_h.reads_checked - judged, DAT_ROWS));
  endtask

  // A stuck-at on a bit whose stored value it keeps, so the word stays
  // intact until the engine inverts it
  static task stuck_at_stored(input int id, input int row, input int col);
    logic [DAT_BITS-1:0] data;
    void'(func_read(id, row, data));
    void'(cnm_fault_pkg::add_stuck_at(id, phys_row(img[id], row), col, data[col]));
  endtask

  // Every free spare row of the array gets a cell stuck at the inverse of
  // the row's word, so a spare left in the remap would corrupt the row
  static task fail_free_spares(input int id, input int row);
    logic [DAT_BITS-1:0] data;
    void'(func_read(id, row, data));
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (!img[id].spare[s].valid && !img[id].retired[s])
        void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + s, 10 + 7 * s, !data[10+7*s]));
  endtask

  // A MATS+ slice over an array with a hard fault in `row`, with its log
  // entry and image entry checked against the model
  static task repair_slice(input int id, input int row, input bit repairable, input string label);
    slice_outcome_t want;
    img_entry_t prior;
    img_entry_t predicted;
    onl_log_t expected[$];
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    prior = img[id];
    want = predict_slice(id, prior, ALG_MATS_PLUS);
    if (!want.failed || !want.hard || want.located != row)
      fail($sformatf("%s: model locates %0d, hard %0d", label, want.located, want.hard));
    if (soft_repair(id, prior, row, predicted) != repairable)
      fail($sformatf("%s: model repair outcome is not the case", label));
    onl_start(id, ALG_MATS_PLUS);
    onl_stop_after_slice(label);
    wait_idle_engine(600_000, label);
    expected.push_back('{repairable ? LOG_KIND_REPAIRED : LOG_KIND_UNREPAIRABLE, id, row});
    expect_logs(expected, label);
    img[id] = predicted;
    expect_image(id, label);
  endtask

  // Interrupt against the log entry
  //
  // The online block's register read latency is not specified, so a poll of
  // ONL_LOG_STATUS sees a new entry at a fixed but unknown offset d from the
  // cycle the read was called. Each event brackets x = entry - rise - d
  // between two polls, and events with shifted polling narrow the bracket
  // to one cycle. A NOT_INIT skip sets bit 9 in the cycle after its entry,
  // and a REPAIRED entry appears in the cycle bit 8 rises, so x of a repair
  // must be one more than x of a skip, whatever d is.
  static task watch_irq(input longint unsigned limit);
    longint unsigned begin_cycle;
    logic last;
    begin_cycle = u_h.cycle;
    irq_rise = 0;
    irq_rises = 0;
    last = u_h.irq;
    while (polling && u_h.cycle - begin_cycle < limit) begin
      @(posedge u_h.clk);
      if (u_h.irq === 1'b1 && last !== 1'b1) begin
        if (irq_rises == 0) irq_rise = u_h.cycle;
        irq_rises++;
      end
      last = u_h.irq;
    end
  endtask

  // Polls start `delay` cycles after the call, or after the rise of the
  // lock request of `bank` when that is 0 or more
  static task poll_log(input int bank, input int delay, input longint unsigned limit);
    logic [31:0] data;
    logic err;
    longint unsigned begin_cycle;
    poll_t p;
    polls.delete();
    begin_cycle = u_h.cycle;
    if (bank >= 0) begin
      while (u_h.lock_req[bank].req !== 1'b1 && u_h.cycle - begin_cycle < limit)
        @(posedge u_h.clk);
      if (u_h.lock_req[bank].req !== 1'b1) fail("no lock request for the repair");
    end
    cycles(delay);
    begin_cycle = u_h.cycle;
    do begin
      p.call = u_h.cycle;
      u_h.u_apb.read(REG_ONL_BASE + REG_ADDR_W'(cnm_online_pkg::ONL_LOG_STATUS), data, err);
      if (err !== 1'b0) fail("ONL_LOG_STATUS read refused");
      p.count = int'(data[LOG_COUNT_W-1:0]);
      polls.push_back(p);
    end while (p.count == 0 && u_h.cycle - begin_cycle < limit);
    cycles(4);
    polling = 1'b0;
  endtask

  // One event of either kind on its own array. Returns the bracket (low,
  // high] of x and the poll period, or low > high when the event was not
  // seen.
  static task irq_trial(input bit repair, input int id, input int delay, output int low,
                        output int high, output int period);
    string label;
    int row;
    int first_seen;
    longint unsigned entry;
    logic [31:0] data;
    onl_log_t expected[$];
    label = $sformatf("%s on array %0d, polls %0d cycles late", repair ? "REPAIRED" : "NOT_INIT",
                      id, delay);
    row = 40;
    low = 1;
    high = 0;
    period = 1;
    u_h.reg_write(REG_IRQ_STATUS, '1);
    u_h.reg_write(REG_IRQ_ENABLE, repair ? 32'(1) << IRQ_ONL_REPAIR : 32'(1) << IRQ_ONL_ERROR);
    if (u_h.irq !== 1'b0) fail($sformatf("%s: o_irq high before the event", label));
    if (repair) begin
      // the way was overwritten by the RUN, so the row is written before
      // the fault that keeps its stored bit
      write_rows(id, row, 1);
      onl_read(cnm_online_pkg::ONL_INIT0 + 5'(id / 32), data);
      onl_write(cnm_online_pkg::ONL_INIT0 + 5'(id / 32), data | 32'(1) << (id % 32));
      stuck_at_stored(id, row, 33);
      @(negedge u_h.clk);
      @(negedge u_h.clk);
      onl_start(id, ALG_MATS_PLUS, 16);
      onl_stop_after_slice(label);
    end else begin
      onl_start(id, ALG_MATS_PLUS, 2_000);
    end

    // A repair takes the way lock for itself, so its polls start from the
    // lock request, and a skip's from the enable
    polling = 1'b1;
    fork
      watch_irq(400_000);
      poll_log(repair ? id / NUM_WAYS : -1, delay, 400_000);
    join
    if (repair) begin
      wait_idle_engine(200_000, label);
    end else begin
      onl_write(cnm_online_pkg::ONL_INTERVAL, HOLD_INTERVAL);
      onl_write(cnm_online_pkg::ONL_CTRL, 32'(ALG_MATS_PLUS << 1));
    end
    expected.push_back('{repair ? LOG_KIND_REPAIRED : LOG_KIND_NOT_INIT, id, repair ? row : 0});
    expect_logs(expected, label);
    if (irq_rises != 1 || u_h.irq !== 1'b1) begin
      fail($sformatf("%s: o_irq rose %0d times and is %b", label, irq_rises, u_h.irq));
      return;
    end
    first_seen = -1;
    foreach (polls[i])
      if (polls[i].count != 0 && first_seen < 0) first_seen = i;
    if (first_seen < 1) begin
      fail($sformatf("%s: no poll before and after the entry (%0d polls)", label, polls.size()));
      return;
    end

    // Whatever d is, a poll called in or after the entry's cycle shows it,
    // and one that ended before that cycle does not
    entry = repair ? irq_rise : irq_rise - 1;
    foreach (polls[i]) begin
      if (polls[i].count == 0 && polls[i].call >= entry)
        fail($sformatf("%s: poll called in cycle %0d, after the entry in %0d, shows none", label,
                       polls[i].call, entry));
      if (i + 1 < polls.size() && polls[i].count != 0 && polls[i+1].call < entry)
        fail($sformatf("%s: a poll that ended before cycle %0d shows the entry", label, entry));
    end
    low = int'(longint'(polls[first_seen-1].call) - longint'(irq_rise));
    high = int'(longint'(polls[first_seen].call) - longint'(irq_rise));
    period = int'(polls[first_seen].call - polls[first_seen-1].call);
    note($sformatf("%s: o_irq rose in cycle %0d, x in (%0d, %0d]", label, irq_rise, low, high));
    u_h.reg_write(REG_IRQ_STATUS, '1);
    if (u_h.irq !== 1'b0) fail($sformatf("%s: o_irq still high after the clear", label));
  endtask

  static function int shift(input int delay, input int target, input int seen_high,
                           input int period);
    int next;
    next = (delay + target - seen_high) % period;
    return (next < 0) ? next + period : next;
  endfunction

  // One more event of a kind, its bracket intersected with the earlier ones
  static task narrow(input bit repair, input int id, input int delay, inout int low,
                     inout int high, output int seen_high, output int period, output bit ok);
    int trial_low;
    int trial_high;
    irq_trial(repair, id, delay, trial_low, trial_high, period);
    seen_high = trial_high;
    ok = trial_low < trial_high;
    if (!ok) return;
    if (trial_low > low) low = trial_low;
    if (trial_high < high) high = trial_high;
    if (low >= high) begin
      fail($sformatf("%s events disagree on the entry cycle", repair ? "REPAIRED" : "NOT_INIT"));
      ok = 0;
    end
  endtask

  static task release_irq_log();
    logic [31:0] none[$];
    logic [31:0] data;
    int low[2];
    int high[2];
    int next_id;
    int delay;
    int period;
    int seen_high;
    int target;
    bit ok;
    longint unsigned begin_cycle;
    start(none);

    // A RUN of one tag array leaves every data array not initialized
    u_h.reg_write(REG_ALGO, 32'(ALG_MATS_PLUS));
    u_h.reg_write(REG_RANGE, 32'(TAG_ID_BASE << 8 | TAG_ID_BASE));
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RUN);
    begin_cycle = u_h.cycle;
    do u_h.reg_read(REG_STATUS, data);
    while (!data[ST_RUN_DONE] && u_h.cycle - begin_cycle < 200_000);
    if (!data[ST_RUN_DONE] || data[ST_BUSY]) fail($sformatf("RUN: STATUS %08h", data));
    func_forget(TAG_ID_BASE, TAG_ID_BASE);

    // Skips first, until their x is pinned to one cycle
    next_id = dat_id(4, 0);
    low[0] = -1000;
    high[0] = 1000;
    delay = 0;
    for (int trial = 0; trial < SKIP_TRIALS && high[0] - low[0] > 1; trial++) begin
      // The next event's polls are shifted to put a call at the target
      // offset, on the guess that events of a kind lie as far from their
      // start. A wrong guess costs a trial, never a wrong bracket.
      if (trial != 0) delay = shift(delay, low[0] + (high[0] - low[0]) / 2, seen_high, period);
      narrow(1'b0, next_id, delay, low[0], high[0], seen_high, period, ok);
      next_id++;
      if (!ok) return;
    end
    if (high[0] - low[0] != 1) begin
      fail($sformatf("NOT_INIT entry against o_irq not resolved: (%0d, %0d]", low[0], high[0]));
      return;
    end

    // then repairs, whose x must be one more
    target = high[0] + 1;
    low[1] = -1000;
    high[1] = 1000;
    delay = 0;
    for (int trial = 0; trial < REPAIR_TRIALS && high[1] - low[1] > 1; trial++) begin
      if (trial != 0) delay = shift(delay, (low[1] < target - 1) ? target - 1 : target, seen_high,
                                    period);
      narrow(1'b1, next_id, delay, low[1], high[1], seen_high, period, ok);
      next_id++;
      if (!ok) return;
      if (target <= low[1] || target > high[1]) begin
        fail($sformatf("REPAIRED entry against o_irq in (%0d, %0d], expected %0d: %s", low[1],
                       high[1], target, "the entry and bit 8 must appear in one cycle"));
        return;
      end
    end
    if (high[1] - low[1] != 1)
      fail($sformatf("REPAIRED entry against o_irq not resolved: (%0d, %0d]", low[1], high[1]));
    else
      note("REPAIRED entry in the cycle of its o_irq rise, NOT_INIT one cycle before it");
  endtask

  // RELOAD after UNREPAIRABLE slices
  //
  // Array 83 has row 77 on no spare and array 90 has row 300 on fused spare
  // 0, which fails. Every free spare fails its test, so both slices give up
  // and put the collar back. The RELOAD then loads what the collars hold and
  // must move no row: every word of both ways reads back.
  static task release_reload_unrepairable();
    logic [31:0] slots[$];
    logic [31:0] data;
    longint unsigned begin_cycle;
    int ids[2];
    int rows[2];
    ids = '{dat_id(5, 3), dat_id(5, 10)};
    rows = '{77, 300};
    slots.push_back(fuse_record(FREC_ROW, ids[1], 0, rows[1]));
    start(slots);
    if (!img[ids[1]].spare[0].valid) fail("model: the fused row map did not load");
    foreach (ids[k]) begin
      write_rows(ids[k], 0, DAT_ROWS);
      fail_free_spares(ids[k], rows[k]);
      stuck_at_stored(ids[k], rows[k], 64);
      repair_slice(ids[k], rows[k], 1'b0, $sformatf("array %0d", ids[k]));
      read_way(ids[k], "after the slice");
    end

    u_h.reg_write(REG_STATUS, '1);
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RELOAD);
    begin_cycle = u_h.cycle;
    do u_h.reg_read(REG_STATUS, data);
    while (!data[ST_RUN_DONE] && u_h.cycle - begin_cycle < 200_000);
    if (!data[ST_RUN_DONE] || data[ST_BUSY] || data[ST_CHAIN_ERR] || data[ST_CMD_ERR] ||
        !data[ST_FUNC_READY])
      fail($sformatf("RELOAD: STATUS %08h at the end", data));
    foreach (ids[k]) begin
      expect_image(ids[k], "after the RELOAD");
      read_way(ids[k], "after the RELOAD");
    end
  endtask

  // Settings written while a RUN waits for a slice
  //
  // A RUN of tag arrays 128 to 131 with MATS+, solid background and budget
  // 16 is accepted in the test pass of a March C- slice. While it waits,
  // ALGO, BGSEL, RANGE and BUDGET are rewritten. The sessions seen at the
  // macros must be those of the values taken at acceptance, and the next
  // RUN must use the new ones.
  static task run_sessions(input int first, input int last, input int budget, input int alg,
                           input bit [NUM_BG-1:0] bgsel, input int checked_from,
                           input string label);
    march_elem_t none[MAX_ELEMS];
    logic [31:0] data;
    longint unsigned begin_cycle;
    string msg;
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    plan_run(first, last, budget, '0, '0);
    begin_cycle = u_h.cycle;
    while (u_h.func_ready === 1'b1 && u_h.cycle - begin_cycle < 100_000) @(posedge u_h.clk);
    if (u_h.func_ready === 1'b1) begin
      fail($sformatf("%s: the ports never stopped", label));
      return;
    end
    cnm_fault_pkg::activity_start();
    while (u_h.func_ready !== 1'b1 && u_h.cycle - begin_cycle < 400_000) @(posedge u_h.clk);
    cnm_fault_pkg::activity_stop($realtime);
    if (u_h.func_ready !== 1'b1) fail($sformatf("%s: func_ready not back", label));
    msg = check_sessions(cnm_fault_pkg::activity, alg, bgsel, none, 0);
    if (msg != "") fail($sformatf("%s: %s", label, msg));
    note($sformatf("%s: %0d sessions seen at the macros", label, cnm_fault_pkg::activity.size()));
    do u_h.reg_read(REG_STATUS, data);
    while (!data[ST_RUN_DONE] && u_h.cycle - begin_cycle < 500_000);
    if (!data[ST_RUN_DONE] || data[ST_BUSY] || data[ST_CMD_ERR] || data[ST_UNREPAIRABLE])
      fail($sformatf("%s: STATUS %08h at the end", label, data));
    u_h.reg_write(REG_STATUS, data);
    for (int id = checked_from; id < TAG_ID_BASE + 8; id++) begin
      result_t res;
      u_h.reg_write(REG_SEL, 32'(id));
      u_h.reg_read(REG_RESULT, data);
      res = result_t'(data);
      if (res.tested != (id >= first && id <= last) || res.failed || res.repaired)
        fail($sformatf("%s: result of array %0d is %08h", label, id, data));
      if (id >= first && id <= last) func_forget(id, id);
    end
  endtask

  static task release_settings_wait();
    logic [31:0] none[$];
    logic [31:0] data;
    onl_log_t no_logs[$];
    int id;
    id = dat_id(6, 2);
    start(none);
    write_rows(id, 0, 64);
    u_h.reg_write(REG_ALGO, 32'(ALG_MATS_PLUS));
    u_h.reg_write(REG_BGSEL, 32'h1);
    u_h.reg_write(REG_BUDGET, 32'd16);
    u_h.reg_write(REG_RANGE, 32'((TAG_ID_BASE + 3) << 8 | TAG_ID_BASE));

    onl_start(id, ALG_MARCH_CM);
    onl_wait_state(STATE_TEST, "slice");
    cycles(1_000);
    onl_write(cnm_online_pkg::ONL_INTERVAL, HOLD_INTERVAL);
    onl_write(cnm_online_pkg::ONL_CTRL, 32'(ALG_MARCH_CM << 1));
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RUN);
    u_h.reg_write(REG_ALGO, 32'(ALG_MARCH_CM));
    u_h.reg_write(REG_BGSEL, 32'h3);
    u_h.reg_write(REG_RANGE, 32'((TAG_ID_BASE + 7) << 8 | (TAG_ID_BASE + 4)));
    u_h.reg_write(REG_BUDGET, 32'd1);
    u_h.reg_read(REG_STATUS, data);
    if (!data[ST_BUSY] || !data[ST_FUNC_READY] || data[ST_CMD_ERR] || u_h.func_ready !== 1'b1)
      fail($sformatf("the RUN is not waiting for the slice after the writes, STATUS %08h", data));
    u_h.reg_read(REG_BGSEL, data);
    if (data != 32'h3) fail($sformatf("BGSEL reads %08h while the RUN waits", data));
    u_h.reg_read(REG_RANGE, data);
    if (data[15:0] != 16'((TAG_ID_BASE + 7) << 8 | (TAG_ID_BASE + 4)))
      fail($sformatf("RANGE reads %08h while the RUN waits", data));
    u_h.reg_read(REG_BUDGET, data);
    if (data[5:0] != 1) fail($sformatf("BUDGET reads %08h while the RUN waits", data));

    run_sessions(TAG_ID_BASE, TAG_ID_BASE + 3, 16, ALG_MATS_PLUS, NUM_BG'(1), TAG_ID_BASE,
                 "RUN accepted during the slice");
    wait_idle_engine(100_000, "slice ended by the RUN");
    expect_logs(no_logs, "slice ended by the RUN");

    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RUN);
    run_sessions(TAG_ID_BASE + 4, TAG_ID_BASE + 7, 1, ALG_MARCH_CM, NUM_BG'(3), TAG_ID_BASE + 4,
                 "next RUN");
    read_way(id, "after both runs");
  endtask

  // Fuse records that fail or find no slot
  //
  // Row 7 of array 51 is on fused spare 1, and spare 0 holds row 3. Spare
  // row 1 fails in the field and the soft repair moves row 7 to spare 2, so
  // the image holds a row map (spare 2) and a retire (spare 1) as
  // candidates. Slots 2 to 124 hold bad records and the three slots left
  // cannot hold bit 29 (slots 125 and 126) or are free (127). The first
  // FUSE_PROG fails the map in both slots and must hold the retire back.
  // The second writes the map into the last slot and stops on FUSE_FULL
  // before the retire. The power-on after it applies the map alone.
  static task release_fuse_map_retire();
    localparam int LAST_BAD = 124;
    logic [31:0] slots[$];
    logic [31:0] recs[NUM_FUSE_RECORDS];
    logic [31:0] status;
    logic [31:0] data;
    logic [DAT_BITS-1:0] word;
    img_entry_t repaired;
    logic stuck_value;
    int id;
    int row;
    int count;
    id = dat_id(3, 3);
    row = 7;
    slots.push_back(fuse_record(FREC_ROW, id, 1, row));
    slots.push_back(fuse_record(FREC_ROW, id, 0, 3));
    for (int s = 2; s <= LAST_BAD; s++) slots.push_back(32'h0000_0100 | 32'(s));
    start(slots);
    u_h.reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != LAST_BAD + 1 || int'(data[15:8]) != LAST_BAD - 1)
      fail($sformatf("FUSE %08h after the power-on", data));
    u_h.u_efuse.set_stuck_low_bit(7'(LAST_BAD + 1), 5'd29);
    u_h.u_efuse.set_stuck_low_bit(7'(LAST_BAD + 2), 5'd29);

    // spare row 1 fails, and so does main row 7 at a bit the test writes
    write_rows(id, 0, 16);
    void'(func_read(id, row, word));
    stuck_value = word[88];
    void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + 1, 88, stuck_value));
    void'(cnm_fault_pkg::add_stuck_at(id, row, 5, 1));
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    repair_slice(id, row, 1'b1, "soft repair");
    repaired = img[id];
    if (!repaired.spare[2].valid || !repaired.spare[2].cand || !repaired.retired[1])
      fail($sformatf("model: image %016h is not the case", repaired));

    // first programming: the map fails twice, the retire is held back
    count = program_records(img, recs);
    if (count != 2 || recs[0][30:29] != FREC_ROW || recs[1][30:29] != FREC_RETIRE)
      fail($sformatf("model: %0d records expected, not a map and a retire", count));
    u_h.reg_write(REG_STATUS, '1);
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    wait_fuse_done("first programming", status);
    if (!status[ST_FUSE_ERR] || status[ST_FUSE_FULL] || status[ST_CMD_ERR])
      fail($sformatf("first programming: STATUS %08h", status));
    for (int s = LAST_BAD + 1; s <= LAST_BAD + 2; s++) begin
      data = u_h.u_efuse.peek(7'(s));
      if (data == '0 || data[31])
        fail($sformatf("fuse slot %0d holds %08h, expected an unsealed failed map", s, data));
    end
    if (u_h.u_efuse.peek(7'(LAST_BAD + 3)) != '0)
      fail($sformatf("the retire was written after its map failed twice: slot %0d holds %08h",
                     LAST_BAD + 3, u_h.u_efuse.peek(7'(LAST_BAD + 3))));
    u_h.reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != LAST_BAD + 3 || int'(data[15:8]) != LAST_BAD + 1)
      fail($sformatf("FUSE %08h after the first programming", data));
    expect_image(id, "after the first programming");

    // second programming: the map takes the last slot, then FUSE_FULL
    u_h.reg_write(REG_STATUS, '1);
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    wait_fuse_done("second programming", status);
    if (!status[ST_FUSE_FULL] || status[ST_FUSE_ERR] || status[ST_CMD_ERR])
      fail($sformatf("second programming: STATUS %08h", status));
    if (!record_matches(u_h.u_efuse.peek(7'(LAST_BAD + 3)), recs[0]))
      fail($sformatf("fuse slot %0d holds %08h, expected %08h", LAST_BAD + 3,
                     u_h.u_efuse.peek(7'(LAST_BAD + 3)), recs[0]));
    img[id].spare[2].cand = 1'b0;
    img[id].spare[2].fused = 1'b1;
    expect_image(id, "after the second programming");

    // the map alone moves row 7 off spare 1
    u_h.power_on(1'b0, "power-on from the fuses");
    if (phys_row(img[id], row) != DAT_ROWS + 2)
      fail($sformatf("model: row %0d reads physical row %0d after the fuse load", row,
                     phys_row(img[id], row)));
    expect_image(id, "power-on from the fuses");
    u_h.reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != NUM_FUSE_RECORDS || int'(data[15:8]) != LAST_BAD + 1)
      fail($sformatf("FUSE %08h after the last power-on", data));
    word = random_word();
    word[5] = 1'b0;
    word[88] = !stuck_value;
    post_write(id, row, word);
    post_read(id, row);
    u_h.u_cache.wait_idle();
    write_rows(id, 0, 16);
    for (int r = 0; r < 16; r++) post_read(id, r);
    u_h.u_cache.wait_idle();
  endtask

  static task wait_fuse_done(input string label, output logic [31:0] status);
    longint unsigned begin_cycle;
    begin_cycle = u_h.cycle;
    do begin
      cycles(256);
      u_h.reg_read(REG_STATUS, status);
    end while (!status[ST_FUSE_DONE] && u_h.cycle - begin_cycle < FUSE_LIMIT);
    if (!status[ST_FUSE_DONE]) fail($sformatf("%s: no FUSE_DONE, STATUS %08h", label, status));
  endtask

endclass
