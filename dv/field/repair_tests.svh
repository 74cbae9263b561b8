// Soft repair failures, fuse programming against soft repair, offline commands in a slice

class repair_tests;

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
      repair_rng ^= repair_rng << 13;
      repair_rng ^= repair_rng >> 17;
      repair_rng ^= repair_rng << 5;
      word[i+:32] = repair_rng;
    end
    return word;
  endfunction

  static task watch(input int id, input int row);
    @(negedge u_h.clk);
    watch_start(id, row);
  endtask

  // Register access
  static task onl_write(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] data);
    u_h.reg_write(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task onl_read(input logic [UNIT_REG_W-1:0] offset, output logic [31:0] data);
    u_h.reg_read(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  // Mask of one array, MATS+ unless told otherwise
  static task onl_start(input int id, input int alg = ALG_MATS_PLUS);
    logic [NUM_DAT_ARRAYS-1:0] mask;
    mask = '0;
    mask[id] = 1'b1;
    for (int k = 0; k < NUM_DAT_ARRAYS / 32; k++) onl_write(ONL_MASK0 + 5'(k), mask[32*k+:32]);
    onl_write(ONL_INTERVAL, 32'd16);
    onl_write(ONL_STARVE, 32'd4);
    onl_write(ONL_RETRY, 32'd3);
    onl_write(ONL_TIMEOUT, 32'd100_000);
    onl_write(ONL_CTRL, 32'(1 | alg << 1));
  endtask

  // Clearing EN lets the running slice finish and starts no other
  static task onl_stop_after_slice(input string label);
    logic [31:0] data;
    longint unsigned start;
    start = u_h.cycle;
    do onl_read(ONL_STATUS, data);
    while (!data[STATUS_IN_SLICE] && u_h.cycle - start < 100_000);
    if (!data[STATUS_IN_SLICE]) fail($sformatf("%s: no slice started", label));
    onl_write(ONL_INTERVAL, HOLD_INTERVAL);
    onl_write(ONL_CTRL, 32'(ALG_MATS_PLUS << 1));
  endtask

  static task wait_idle_engine(input longint unsigned limit, input string label);
    logic [31:0] data;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      cycles(16);
      onl_read(ONL_STATUS, data);
    end while ((data[3:0] != STATE_IDLE || data[STATUS_IN_SLICE]) && u_h.cycle - start < limit);
    if (data[3:0] != STATE_IDLE || data[STATUS_IN_SLICE])
      fail($sformatf("%s: engine not idle after %0d cycles (ONL_STATUS %08h)", label, limit, data));
  endtask

  static task read_logs(output onl_log_t logs[$]);
    logic [31:0] count;
    logic [31:0] data;
    logs.delete();
    onl_read(ONL_LOG_STATUS, count);
    for (int i = 0; i < int'(count[LOG_COUNT_W-1:0]); i++) begin
      onl_read(ONL_LOG, data);
      logs.push_back('{int'(data[26:24]), int'(data[22:16]), int'(data[8:0])});
    end
  endtask

  static task expect_logs(input onl_log_t want[$], input string label);
    onl_log_t got[$];
    read_logs(got);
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
    if (remap_view(collar[id]) !== image_view(got))
      fail($sformatf("%s: collar of array %0d holds %013h, the image gives %013h", label, id,
                     remap_view(collar[id]), image_view(got)));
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

  static task read_way(input int id);
    int judged;
    judged = u_h.reads_checked;
    for (int r = 0; r < DAT_ROWS; r++) post_read(id, r);
    u_h.u_cache.wait_idle();
    // the scoreboard takes the last completion at the next falling edge
    cycles(2);
    if (u_h.reads_checked - judged != DAT_ROWS)
      fail($sformatf("array %0d: %0d of %0d reads judged", id, u_h.reads_checked - judged,
                     DAT_ROWS));
  endtask

  static task write_rows(input int id, input int first, input int count);
    for (int r = first; r < first + count; r++) post_write(id, r, random_word());
    u_h.u_cache.wait_idle();
  endtask

  // A stuck-at on a bit whose stored value it keeps, so the word stays intact
  // until the engine inverts it
  static task stuck_at_stored(input int id, input int row, input int col);
    logic [DAT_BITS-1:0] data;
    void'(func_read(id, row, data));
    void'(cnm_fault_pkg::add_stuck_at(id, phys_row(img[id], row), col, data[col]));
  endtask

  // Collar states that a soft repair giving up passes through: every free
  // spare set to the row in turn, clearing the one before (first the row's
  // own spare), then the row's own spare set back or the last one cleared
  static function void give_up_views(input img_entry_t prior, input int row,
                                        output repair_reg_t views[$]);
    repair_reg_t state;
    int current;
    int holder;
    views.delete();
    state = image_view(prior);
    holder = -1;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (prior.spare[s].valid && !prior.retired[s] && int'(prior.spare[s].row) == row) holder = s;
    current = holder;
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      if (prior.spare[s].valid || prior.retired[s]) continue;
      if (current >= 0) state.spare[current] = '0;
      state.spare[s].valid = 1'b1;
      state.spare[s].row = ROW_W'(row);
      views.push_back(state);
      current = s;
    end
    if (current < 0 || current == holder) return;
    state.spare[current] = '0;
    if (holder >= 0) begin
      state.spare[holder].valid = 1'b1;
      state.spare[holder].row = ROW_W'(row);
    end
    views.push_back(state);
  endfunction

  static function void check_views(input repair_reg_t want[$], input string label);
    if (load_views.size() != want.size()) begin
      fail($sformatf("%s: the collar changed %0d times, expected %0d loads", label,
                     load_views.size(), want.size()));
      foreach (load_views[i])
        note($sformatf("  seen in cycle %0d: %013h", load_cycles[i], load_views[i]));
      foreach (want[i]) note($sformatf("  expected: %013h", want[i]));
      return;
    end
    foreach (want[i])
      if (load_views[i] !== want[i])
        fail($sformatf("%s: collar state %0d is %013h, expected %013h", label, i, load_views[i],
                       want[i]));
  endfunction

  // Every free spare row fails its test. Array 21 has no spare on the
  // faulty row, array 38 has it on fused spare 0, which fails in the field.
  static task test_no_spare();
    int ids[2];
    int rows[2];
    img_entry_t prior;
    img_entry_t predicted;
    repair_reg_t views[$];
    slice_outcome_t want;
    onl_log_t expected[$];
    logic [DAT_BITS-1:0] data;
    logic [31:0] status;
    ids = '{21, 38};
    rows = '{77, 300};
    u_h.u_efuse.erase_all();
    u_h.u_efuse.preset(0, fuse_record(FREC_ROW, 38, 0, 300));
    u_h.power_on(1'b0, "power-on");
    if (!img[38].spare[0].valid) fail("model: the fused row map did not load");
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);

    foreach (ids[k]) begin
      string label;
      int id;
      int row;
      id = ids[k];
      row = rows[k];
      label = (k == 0) ? "no spare on the row" : "row on a failing spare";
      write_rows(id, 0, DAT_ROWS);
      void'(func_read(id, row, data));

      // every free spare gets a cell stuck at the inverse of the word's bit,
      // so a spare left in the remap would corrupt the row
      for (int s = 0; s < NUM_SPARE_ROWS; s++)
        if (!img[id].spare[s].valid && !img[id].retired[s])
          void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + s, 10 + 7 * s, !data[10+7*s]));
      stuck_at_stored(id, row, 64);
      @(negedge u_h.clk);
      @(negedge u_h.clk);
      prior = img[id];
      want = predict_slice(id, prior, ALG_MATS_PLUS);
      if (!want.failed || !want.hard || want.located != row)
        fail($sformatf("%s: model expects located %0d hard %0d", label, want.located, want.hard));
      if (soft_repair(id, prior, row, predicted)) fail($sformatf("%s: model finds a spare", label));
      give_up_views(prior, row, views);

      watch(id, 0);
      onl_start(id);
      onl_stop_after_slice(label);
      wait_idle_engine(400_000, label);
      watch_id = -1;

      expected.delete();
      expected.push_back('{LOG_KIND_UNREPAIRABLE, id, row});
      expect_logs(expected, label);
      u_h.reg_read(REG_IRQ_STATUS, status);
      if (status[IRQ_ONL_REPAIR] || !status[IRQ_ONL_ERROR])
        fail($sformatf("%s: IRQ_STATUS %08h", label, status));
      u_h.reg_write(REG_IRQ_STATUS, status);
      check_views(views, label);
      img[id] = predicted;
      expect_image(id, label);
      read_way(id);
    end
  endtask

  // Candidates the model expects to be programmed now, and the image after
  static function int expected_records(output logic [31:0] recs[NUM_FUSE_RECORDS]);
    return program_records(img, recs);
  endfunction

  static function void mark_programmed();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      for (int s = 0; s < NUM_SPARE_ROWS; s++)
        if (img[id].spare[s].cand) begin
          img[id].spare[s].cand = 1'b0;
          if (!img[id].retired[s]) img[id].spare[s].fused = 1'b1;
        end
      if (img[id].col.cand) begin
        img[id].col.cand = 1'b0;
        img[id].col.fused = 1'b1;
      end
    end
  endfunction

  static task check_slots(input logic [31:0] recs[NUM_FUSE_RECORDS], input int count,
                             input string label);
    logic [31:0] data;
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(7'(fuse_slots + s)), recs[s]))
        fail($sformatf("%s: fuse slot %0d holds %08h, expected %08h", label, fuse_slots + s,
                       u_h.u_efuse.peek(7'(fuse_slots + s)), recs[s]));
    fuse_slots += count;
    if (u_h.u_efuse.peek(7'(fuse_slots)) != '0)
      fail($sformatf("%s: fuse slot %0d written", label, fuse_slots));
    u_h.reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != fuse_slots || data[15:8] != 0)
      fail($sformatf("%s: FUSE %08h, expected %0d slots used", label, data, fuse_slots));
  endtask

  // FUSE_PROG straight from the APB model, which gives the cycles of the
  // transfer for the trial's note
  static task fuse_prog_now(input longint unsigned anchor, input string label,
                            output longint unsigned start);
    apb_txn_t txn;
    u_h.u_apb.transfer(1'b1, {REG_CTRL, 2'b00}, 32'(1) << CTRL_FUSE_PROG, 4'hF, 3'b001, txn);
    if (txn.err !== 1'b0) fail($sformatf("%s: FUSE_PROG write ended with pslverr %b", label, txn.err));
    note($sformatf("%s: FUSE_PROG write from %0d to %0d after the anchor, %0d wait states", label,
                   txn.start_cycle - anchor, txn.end_cycle - anchor, txn.waits));
    start = txn.start_cycle;
  endtask

  static task repair_trial(input int id, input prog_when_e when, input int offset,
                              input string label, output trial_t t);
    img_entry_t prior;
    img_entry_t predicted;
    slice_outcome_t want;
    onl_log_t expected[$];
    logic [31:0] pre_recs[NUM_FUSE_RECORDS];
    logic [31:0] post_recs[NUM_FUSE_RECORDS];
    logic [31:0] status;
    logic [31:0] data;
    int pre_count;
    int post_count;
    longint unsigned start;

    t.id = id;
    t.programmed = when != PROG_NONE;
    t.prog_first = 1'b0;
    t.p = 0;
    t.load = 0;
    t.done = 0;
    t.grant = 0;
    t.start = 0;
    write_rows(id, TRIAL_ROW - 2, 5);
    stuck_at_stored(id, TRIAL_ROW, 33);
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    prior = img[id];
    want = predict_slice(id, prior, ALG_MATS_PLUS);
    if (!want.failed || !want.hard || want.located != TRIAL_ROW)
      fail($sformatf("%s: model expects located %0d hard %0d", label, want.located, want.hard));
    if (!soft_repair(id, prior, TRIAL_ROW, predicted))
      fail($sformatf("%s: model finds no spare", label));
    pre_count = expected_records(pre_recs);

    watch(id, ANCHOR_ROW);
    u_h.reg_write(REG_IRQ_STATUS, '1);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_FUSE_DONE);
    irq_cycle = 0;
    onl_start(id);
    onl_stop_after_slice(label);
    start = u_h.cycle;
    if (when == PROG_AFTER_ANCHOR) begin
      while (row_changes < ANCHOR_CHANGES && u_h.cycle - start < 200_000) @(posedge u_h.clk);
      if (row_changes < ANCHOR_CHANGES) fail($sformatf("%s: anchor not seen", label));
      t.anchor = change_cycles[ANCHOR_CHANGES-1];
      while (u_h.cycle < t.anchor + offset) @(posedge u_h.clk);
      fuse_prog_now(t.anchor, label, t.start);
    end else if (when == PROG_AFTER_LOAD) begin
      while (load_views.size() == 0 && u_h.cycle - start < 200_000) @(posedge u_h.clk);
      u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    end
    if (t.programmed) begin
      u_h.reg_read(REG_STATUS, status);
      if (status[ST_CMD_ERR]) fail($sformatf("%s: FUSE_PROG refused, STATUS %08h", label, status));
    end

    // while programming runs, a repair that has started waits in state 9
    t.waited = 1'b0;
    while (when == PROG_AFTER_ANCHOR && status[ST_FUSE_BUSY] && !t.waited) begin
      onl_read(ONL_STATUS, data);
      u_h.reg_read(REG_STATUS, status);
      if (data[3:0] == 4'd9 && status[ST_FUSE_BUSY]) t.waited = 1'b1;
    end
    wait_idle_engine(400_000, label);
    if (t.programmed) begin
      start = u_h.cycle;
      while (irq_cycle == 0 && u_h.cycle - start < 100_000) @(posedge u_h.clk);
      if (irq_cycle == 0) fail($sformatf("%s: no FUSE_DONE", label));
    end
    watch_id = -1;
    if (change_cycles.size() >= ANCHOR_CHANGES) t.anchor = change_cycles[ANCHOR_CHANGES-1];
    else fail($sformatf("%s: row %0d changed %0d times", label, ANCHOR_ROW, change_cycles.size()));
    t.p = prog_cycle;
    t.done = irq_cycle;
    t.grant = 0;
    foreach (grant_cycles[i])
      if (grant_cycles[i] > t.anchor && t.grant == 0) t.grant = grant_cycles[i];
    if (load_cycles.size() != 1)
      fail($sformatf("%s: %0d collar loads, expected one", label, load_cycles.size()));
    else t.load = load_cycles[0];
    t.prog_first = t.programmed && t.done < t.load;
    note($sformatf("%s: anchor %0d, g %0d, p %0d, load %0d, FUSE_DONE %0d, lock %0d, %s", label,
                   t.anchor, (t.grant != 0) ? longint'(t.grant) - longint'(t.anchor) : 0,
                   longint'(t.p) - longint'(t.anchor),
                   longint'(t.load) - longint'(t.anchor), longint'(t.done) - longint'(t.anchor),
                   (lock_cycles.size() != 0) ? longint'(lock_cycles[0]) - longint'(t.anchor) : 0,
                   !t.programmed ? "no programming" : t.prog_first ? "programming first" :
                   "repair first"));

    expected.delete();
    expected.push_back('{LOG_KIND_REPAIRED, id, TRIAL_ROW});
    expect_logs(expected, label);
    u_h.reg_read(REG_STATUS, status);
    if (status[ST_CMD_ERR] || status[ST_FUSE_ERR] || status[ST_FUSE_FULL] || status[ST_FUSE_BUSY])
      fail($sformatf("%s: STATUS %08h", label, status));
    u_h.reg_write(REG_STATUS, status);

    // Programming first takes the candidates from before the repair and
    // leaves the repair's for later. The repair first gets its own
    // candidates programmed after it.
    if (t.programmed && t.prog_first) begin
      if (lock_cycles.size() != 0 && lock_cycles[0] < t.done)
        fail($sformatf("%s: lock requested in cycle %0d while programming ran to %0d", label,
                       lock_cycles[0], t.done));
      if (lock_cycles.size() == 0) fail($sformatf("%s: no lock request for the repair", label));
      check_slots(pre_recs, pre_count, label);
      mark_programmed();
      img[id] = predicted;
    end else begin
      img[id] = predicted;
      if (t.programmed) begin
        post_count = expected_records(post_recs);
        check_slots(post_recs, post_count, label);
        mark_programmed();
      end
    end
    expect_image(id, label);
    post_read(id, TRIAL_ROW);
    u_h.u_cache.wait_idle();
    add_trial(t);
  endtask

  static task test_fuse_vs_repair();
    trial_t t;
    int next_id;
    int lo;
    int hi;
    int a_max;
    int b_min;
    int latency;
    int grant;
    int aims[$];
    bit hi_tried;
    logic [31:0] recs[NUM_FUSE_RECORDS];
    logic [31:0] status;
    int count;
    u_h.u_efuse.erase_all();
    u_h.power_on(1'b0, "power-on");
    next_id = 1;

    // FUSE_PROG once the repair has loaded the collar. The lock request of
    // the repair comes after it has taken the image, so it bounds g, and the
    // grant of its image read shows g itself.
    repair_trial(next_id++, PROG_AFTER_LOAD, 0, "repair first", t);
    if (t.prog_first) fail("FUSE_PROG after the collar load was not held back");
    if (lock_cycles.size() == 0 || lock_cycles[0] <= t.anchor)
      fail("no lock request of the repair after the anchor");
    else hi = int'(lock_cycles[0] - t.anchor);
    grant = (t.grant != 0) ? int'(t.grant - t.anchor) : -1;
    if (grant < 0) fail("no image read of the repair was granted after the anchor");

    // programming started right after the anchor, with the candidates of an
    // earlier repair or none, comes before the repair takes the image
    repair_trial(next_id++, PROG_AFTER_ANCHOR, 0, "programming first", t);
    if (!t.prog_first) fail("FUSE_PROG right after the anchor did not come first");
    if (!t.waited) fail("the repair was not seen waiting in state 9 while programming ran");
    lo = int'(t.p - t.anchor);
    // the transfer starts in the cycle after the wait for the offset ends
    latency = int'(t.p - t.start) + 1;

    // The boundary p = g. The next trials aim at g - 1 and g, and halving
    // the span of offsets from the anchor takes over where an aim misses.
    // Every trial must agree with one boundary.
    if (grant > 0) aims = '{grant - 1, grant};
    hi_tried = 1'b0;
    while ((hi - lo > 1 || !hi_tried) && next_id < 12) begin
      int mid;
      if (aims.size() != 0) begin
        mid = aims.pop_front();
        if (mid <= lo || mid > hi) continue;
      end else begin
        mid = (hi - lo > 1) ? (lo + hi) / 2 : hi;
      end
      repair_trial(next_id++, PROG_AFTER_ANCHOR, mid - latency, $sformatf("offset %0d", mid), t);
      // the APB path may take a cycle more or less than at first
      latency += int'(t.p - t.anchor) - mid;
      if (t.prog_first) begin
        lo = int'(t.p - t.anchor);
      end else begin
        hi = int'(t.p - t.anchor);
        hi_tried = 1'b1;
      end
    end
    a_max = -1000;
    b_min = 1000;
    foreach (trials[i]) begin
      int d;
      if (!trials[i].programmed) continue;
      d = int'(longint'(trials[i].p) - longint'(trials[i].anchor));
      if (trials[i].prog_first && d > a_max) a_max = d;
      if (!trials[i].prog_first && d < b_min) b_min = d;
      // a repair that went first took the image at the same offset every time
      if (!trials[i].prog_first && trials[i].grant != 0 &&
          int'(trials[i].grant - trials[i].anchor) != grant)
        fail($sformatf("array %0d: image read granted at offset %0d, at %0d in the first trial",
                       trials[i].id, trials[i].grant - trials[i].anchor, grant));
    end
    if (a_max >= b_min)
      fail($sformatf("programming came first at offset %0d and after the repair at %0d", a_max,
                     b_min));
    else if (b_min != a_max + 1)
      fail($sformatf("the boundary lies between offsets %0d and %0d, not hit", a_max, b_min));
    else if (b_min != grant)
      fail($sformatf("the boundary lies at offset %0d, the image read was granted at %0d", b_min,
                     grant));
    else
      note($sformatf("FUSE_PROG with p = g at anchor %0d went after the repair, p = g - 1 first",
                     b_min));

    // the candidates left by the trials that programmed first, then a
    // power-on that applies every record
    count = expected_records(recs);
    u_h.reg_write(REG_IRQ_STATUS, '1);
    irq_cycle = 0;
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    while (irq_cycle == 0 && u_h.cycle - trials[$].done < 400_000) @(posedge u_h.clk);
    u_h.reg_read(REG_STATUS, status);
    if (!status[ST_FUSE_DONE] || status[ST_FUSE_ERR] || status[ST_CMD_ERR])
      fail($sformatf("last programming: STATUS %08h", status));
    check_slots(recs, count, "last programming");
    u_h.power_on(1'b0, "power-on from the records");
    foreach (trials[i]) begin
      expect_image(trials[i].id, "after power-on");
      post_write(trials[i].id, TRIAL_ROW, random_word());
      post_read(trials[i].id, TRIAL_ROW);
    end
    u_h.u_cache.wait_idle();
  endtask

  // A RELOAD, then a RUN of one tag array, each accepted in the test pass of
  // a March C- slice. The engine restores the way before the ports stop,
  // and the way reads back every word written.
  static task test_reload_mid_slice();
    int id;
    int other;
    logic [31:0] data;
    logic [31:0] slices;
    onl_log_t none[$];
    longint unsigned start;
    longint unsigned issued;
    u_h.u_efuse.erase_all();
    u_h.power_on(1'b0, "power-on");
    id = dat_id(3, 9);
    other = dat_id(3, 10);
    write_rows(id, 0, DAT_ROWS);
    write_rows(other, 0, 64);

    for (int k = 0; k < 2; k++) begin
      string label;
      label = (k == 0) ? "RELOAD in a test pass" : "RUN in a test pass";
      onl_read(ONL_SLICES, slices);
      onl_start(id, ALG_MARCH_CM);
      start = u_h.cycle;
      do onl_read(ONL_STATUS, data);
      while (data[3:0] != STATE_TEST && u_h.cycle - start < 200_000);
      if (data[3:0] != STATE_TEST) fail($sformatf("%s: no test pass", label));
      cycles(3_000);
      // clearing EN lets the slice run on until the command ends it
      onl_write(ONL_INTERVAL, HOLD_INTERVAL);
      onl_write(ONL_CTRL, 32'(ALG_MARCH_CM << 1));
      if (k == 1) u_h.reg_write(REG_RANGE, 32'(TAG_ID_BASE << 8 | TAG_ID_BASE));
      u_h.reg_write(REG_CTRL, 32'(1) << ((k == 0) ? CTRL_RELOAD : CTRL_RUN));
      issued = u_h.cycle;
      u_h.reg_read(REG_STATUS, data);
      if (!data[ST_BUSY] || !data[ST_FUNC_READY] || data[ST_CMD_ERR])
        fail($sformatf("%s: STATUS %08h right after the command", label, data));

      // reads of the way go on while the engine restores it
      for (int r = 0; r < 64; r++) post_read(id, r);
      while (u_h.func_ready === 1'b1 && u_h.cycle - issued < 100_000) @(posedge u_h.clk);
      note($sformatf("%s: ports stopped %0d cycles after the command", label, u_h.cycle - issued));
      onl_read(ONL_STATUS, data);
      if (data[STATUS_IN_SLICE]) fail($sformatf("%s: ports stopped in a slice", label));
      while (u_h.func_ready !== 1'b1 && u_h.cycle - issued < 200_000) @(posedge u_h.clk);
      if (u_h.func_ready !== 1'b1) fail($sformatf("%s: func_ready not back", label));
      if (k == 1) func_forget(TAG_ID_BASE, TAG_ID_BASE);
      start = u_h.cycle;
      do u_h.reg_read(REG_STATUS, data);
      while (!data[ST_RUN_DONE] && u_h.cycle - start < 100_000);
      if (!data[ST_RUN_DONE] || data[ST_BUSY])
        fail($sformatf("%s: STATUS %08h at the end", label, data));
      u_h.reg_write(REG_STATUS, data);
      wait_idle_engine(100_000, label);

      expect_logs(none, label);
      onl_read(ONL_SLICES, data);
      if (data[15:0] != slices[15:0] + 1)
        fail($sformatf("%s: ONL_SLICES %08h, before %08h", label, data, slices));
      for (int q = 0; q < NUM_DAT_ARRAYS / 32; q++) begin
        onl_read(ONL_INIT0 + 5'(q), data);
        if (data != ((k == 0) ? '1 : '0))
          fail($sformatf("%s: ONL_INIT%0d %08h", label, q, data));
      end
      read_way(id);
      for (int r = 0; r < 64; r++) post_read(other, r);
      u_h.u_cache.wait_idle();
    end
  endtask

endclass
