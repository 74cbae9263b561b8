// Online test engine at the top level

class online_tests;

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
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (limit == 0) ? 0 : rng % limit;
  endfunction

  static function logic [DAT_BITS-1:0] random_word();
    logic [DAT_BITS-1:0] word;
    for (int i = 0; i < DAT_BITS; i += 32) word[i+:32] = below(0) ^ rng;
    return word;
  endfunction

  // Register access
  static task onl_write(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] data);
    u_h.reg_write(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task onl_read(input logic [UNIT_REG_W-1:0] offset, output logic [31:0] data);
    u_h.reg_read(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task onl_configure(input int ids[$], input int alg, input int interval = 16,
                               input int starve = 4, input int retry = 3,
                               input int timeout = 100_000);
    logic [NUM_DAT_ARRAYS-1:0] mask;
    mask = '0;
    foreach (ids[i]) mask[ids[i]] = 1'b1;
    for (int k = 0; k < NUM_DAT_ARRAYS / 32; k++) onl_write(ONL_MASK0 + 5'(k), mask[32*k+:32]);
    onl_write(ONL_INTERVAL, 32'(interval));
    onl_write(ONL_STARVE, 32'(starve));
    onl_write(ONL_RETRY, 32'(retry));
    onl_write(ONL_TIMEOUT, 32'(timeout));
    current_alg = alg;
  endtask

  static task onl_enable(input bit on);
    onl_write(ONL_CTRL, (32'(on) << CTRL_ENABLE_BIT) | (32'(current_alg) << CTRL_ALG_LSB));
  endtask

  static task onl_state(output int state);
    logic [31:0] data;
    onl_read(ONL_STATUS, data);
    state = int'(data[STATUS_STATE_LSB+:STATUS_STATE_W]);
  endtask

  static task onl_slices(output int count);
    logic [31:0] data;
    onl_read(ONL_SLICES, data);
    count = int'(data[15:0]);
  endtask

  static task onl_aborts(output int count);
    logic [31:0] data;
    onl_read(ONL_SLICES, data);
    count = int'(data[31:16]);
  endtask

  static function void count_entry(input int kind);
    case (kind)
      LOG_KIND_REPAIRED: counted[0]++;
      LOG_KIND_TRANSIENT: counted[1]++;
      LOG_KIND_NOT_INIT: counted[3]++;
      default: counted[2]++;
    endcase
  endfunction

  static task check_counts(input string label);
    logic [31:0] data;
    onl_read(ONL_COUNTS, data);
    for (int k = 0; k < 4; k++)
      if (int'(data[8*k+:8]) != counted[k])
        fail($sformatf("%s: ONL_COUNTS %08h, expected %02h%02h%02h%02h", label, data, counted[3],
                       counted[2], counted[1], counted[0]));
  endtask

  // Starts the engine and clears EN once its first slice runs, which lets
  // that slice finish and starts no other
  static task onl_one_slice(input string label);
    logic [31:0] data;
    longint unsigned start;
    onl_enable(1'b1);
    start = u_h.cycle;
    do onl_read(ONL_STATUS, data);
    while (!data[STATUS_IN_SLICE] && u_h.cycle - start < 100_000);
    if (!data[STATUS_IN_SLICE]) fail($sformatf("%s: no slice started", label));
    onl_enable(1'b0);
  endtask

  // Waits for `count` more slice ends, and fails after `limit` cycles
  static task wait_slices(input int count, input longint unsigned limit, input string label,
                             output longint unsigned took);
    int base;
    int now;
    longint unsigned start;
    start = u_h.cycle;
    onl_slices(base);
    do begin
      cycles(POLL_GAP);
      onl_slices(now);
    end while (now < base + count && u_h.cycle - start < limit);
    took = u_h.cycle - start;
    if (now < base + count)
      fail($sformatf("%s: %0d of %0d slices ended within %0d cycles", label, now - base, count,
                     limit));
    else note($sformatf("%s: %0d slices in %0d cycles", label, count, took));
  endtask

  static task wait_state(input int state, input longint unsigned limit, input string label);
    int now;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      onl_state(now);
      if (now != state) cycles(4);
    end while (now != state && u_h.cycle - start < limit);
    if (now != state) fail($sformatf("%s: engine not in state %0d within %0d cycles", label,
                                     state, limit));
  endtask

  static task wait_leave(input int state, input longint unsigned limit, input string label);
    int now;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      onl_state(now);
      if (now == state) cycles(4);
    end while (now == state && u_h.cycle - start < limit);
    if (now == state) fail($sformatf("%s: engine still in state %0d after %0d cycles", label,
                                     state, limit));
  endtask

  static task onl_stop(input string label);
    onl_write(ONL_INTERVAL, HOLD_INTERVAL);
    onl_enable(1'b0);
    wait_state(STATE_IDLE, 400_000, {label, ": stop"});
  endtask

  // Log entries waiting in the registers, read out in order
  static task read_logs(output onl_log_t logs[$]);
    logic [31:0] count;
    logic [31:0] data;
    logs.delete();
    onl_read(ONL_LOG_STATUS, count);
    for (int i = 0; i < int'(count[LOG_COUNT_W-1:0]); i++) begin
      onl_read(ONL_LOG, data);
      logs.push_back('{int'(data[LOG_KIND_LSB+:3]), int'(data[LOG_ID_LSB+:7]),
                       int'(data[LOG_ADDR_LSB+:9])});
    end
  endtask

  static task wait_logs(input int count, input longint unsigned limit, input string label);
    logic [31:0] data;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      cycles(POLL_GAP);
      onl_read(ONL_LOG_STATUS, data);
    end while (int'(data[LOG_COUNT_W-1:0]) < count && u_h.cycle - start < limit);
    if (int'(data[LOG_COUNT_W-1:0]) < count)
      fail($sformatf("%s: %0d log entries after %0d cycles, expected %0d", label,
                     data[LOG_COUNT_W-1:0], limit, count));
  endtask

  static task expect_logs(input onl_log_t want[$], input string label);
    onl_log_t got[$];
    read_logs(got);
    if (got.size() != want.size()) begin
      fail($sformatf("%s: %0d log entries, expected %0d", label, got.size(), want.size()));
      foreach (got[i]) note($sformatf("  got %s", log_string(got[i])));
      foreach (want[i]) note($sformatf("  expected %s", log_string(want[i])));
      return;
    end
    foreach (want[i]) count_entry(want[i].kind);
    foreach (want[i])
      if (got[i].kind != want[i].kind || got[i].id != want[i].id || got[i].addr != want[i].addr)
        fail($sformatf("%s: log entry %0d is %s, expected %s", label, i, log_string(got[i]),
                       log_string(want[i])));
  endtask

  // Interrupt status against what the model expects, then cleared
  static task expect_irq(input bit repair, input bit error, input string label);
    logic [31:0] status;
    u_h.reg_read(REG_IRQ_STATUS, status);
    if (status[IRQ_ONL_REPAIR] !== repair || status[IRQ_ONL_ERROR] !== error)
      fail($sformatf("%s: IRQ_STATUS %08h, expected ONL_REPAIR %0b ONL_ERROR %0b", label, status,
                     repair, error));
    if ((repair || error) && u_h.irq !== 1'b1) fail($sformatf("%s: o_irq low", label));
    u_h.reg_write(REG_IRQ_STATUS, status);
    cycles(2);
    if (u_h.irq !== 1'b0) fail($sformatf("%s: o_irq high after the status was cleared", label));
  endtask

  static task expect_image(input int id, input string label);
    img_entry_t got;
    u_h.read_image(id, got);
    if (got !== img[id])
      fail($sformatf("%s: image of array %0d is %016h, expected %016h", label, id, got, img[id]));
  endtask

  // Traffic
  static task fill_way(input int bank, input int way);
    for (int r = 0; r < DAT_ROWS; r++) post_write(bank, way, r, random_word());
    u_h.u_cache.wait_idle();
  endtask

  static task read_way(input int bank, input int way);
    for (int r = 0; r < DAT_ROWS; r++) post_read(bank, way, r);
    u_h.u_cache.wait_idle();
  endtask

  static task traffic(input int bank, input logic [NUM_WAYS-1:0] reads,
                         input logic [NUM_WAYS-1:0] writes, input int rate = 50);
    traffic_reads[bank] = reads;
    traffic_writes[bank] = writes;
    traffic_rate[bank] = rate;
    traffic_on[bank] = 1'b1;
  endtask

  static task traffic_stop();
    for (int b = 0; b < NUM_BANKS; b++) traffic_on[b] = 1'b0;
    cycles(2);
    u_h.u_cache.wait_idle();
  endtask

  static task snoops(input int bank, input int way, input int rows[$]);
    int ways[$];
    foreach (rows[i]) ways.push_back(way);
    snoop_bank = bank;
    snoop_ways = ways;
    snoop_rows = rows;
    snoop_on = 1'b1;
  endtask

  // Snoops of two ways of one bank, taken in turn
  static task snoops_two(input int bank, input int way, input int rows[$], input int other,
                         input int other_rows[$]);
    int ways[$];
    int all_rows[$];
    for (int i = 0; i < rows.size() || i < other_rows.size(); i++) begin
      if (i < rows.size()) begin
        ways.push_back(way);
        all_rows.push_back(rows[i]);
      end
      if (i < other_rows.size()) begin
        ways.push_back(other);
        all_rows.push_back(other_rows[i]);
      end
    end
    snoop_bank = bank;
    snoop_ways = ways;
    snoop_rows = all_rows;
    snoop_on = 1'b1;
  endtask

  // Background traffic may still run, so wait for the last snoop only
  static task snoop_stop();
    snoop_on = 1'b0;
    cycles(32);
  endtask

  // Faults
  // A stuck-at or transition fault placed on a bit whose stored value it
  // does not change, so the word stays intact until the engine inverts it.
  static task add_stuck_at(input int id, input int row, input int col);
    logic [DAT_BITS-1:0] data;
    void'(func_read(id, row, data));
    void'(cnm_fault_pkg::add_stuck_at(id, phys_row(img[id], row), col, data[col]));
  endtask

  static task add_transition(input int id, input int row, input int col);
    logic [DAT_BITS-1:0] data;
    void'(func_read(id, row, data));
    // a stored 1 that cannot fall, or a stored 0 that cannot rise
    void'(cnm_fault_pkg::add_transition(id, phys_row(img[id], row), col, !data[col]));
  endtask

  // Runs the online test on one faulty array until its log entry, and checks
  // the entry, the interrupt, the image and the data of the array
  static task fault_case(input int id, input string label, input int extra_ids[$] = '{});
    slice_outcome_t want;
    img_entry_t prior;
    img_entry_t after;
    onl_log_t expected[$];
    int ids[$];
    int rows[$];
    img_entry_t predicted;
    bit repaired;
    int bank;
    int way;

    bank = id / NUM_WAYS;
    way = id % NUM_WAYS;
    // the faulty array's cells move into the fault package at a falling edge
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    prior = img[id];
    want = predict_slice(id, prior, current_alg);
    if (!want.failed) begin
      fail($sformatf("%s: the model sees no failure, the case is not a test", label));
      return;
    end
    note($sformatf("%s: model locates row %0d, %s", label, want.located,
                   want.hard ? "hard" : "transient"));
    damaged_rows(id, prior, rows);
    u_h.mark_stale(id, rows);

    ids = extra_ids;
    ids.push_back(id);
    onl_configure(ids, current_alg);
    onl_one_slice(label);
    wait_logs(1, 600_000, label);
    onl_stop(label);

    repaired = 1'b0;
    if (!want.hard) begin
      expected.push_back('{LOG_KIND_TRANSIENT, id, want.located});
      predicted = prior;
    end else if (soft_repair(id, prior, want.located, predicted)) begin
      expected.push_back('{LOG_KIND_REPAIRED, id, want.located});
      repaired = 1'b1;
    end else begin
      expected.push_back('{LOG_KIND_UNREPAIRABLE, id, want.located});
    end
    expect_logs(expected, label);
    check_counts(label);
    expect_irq(repaired, !repaired, label);

    u_h.read_image(id, after);
    if (after !== predicted)
      fail($sformatf("%s: image %016h after the slice, expected %016h (before %016h)", label, after,
                     predicted, prior));
    img[id] = predicted;

    // A coupling or decoder fault can damage a word before the engine sees
    // it, and no rule says what that word reads, so it is rewritten first.
    foreach (rows[i]) post_write(bank, way, rows[i], random_word());
    read_way(bank, way);
    if (repaired) begin
      post_write(bank, way, want.located, random_word());
      post_read(bank, way, want.located);
      u_h.u_cache.wait_idle();
    end
  endtask

  // After a repair the array passes a further slice with nothing logged
  static task clean_pass(input int ids[$], input string label);
    longint unsigned took;
    onl_log_t none[$];
    onl_configure(ids, current_alg);
    onl_one_slice(label);
    wait_slices(ids.size(), 400_000 * ids.size(), label, took);
    onl_stop(label);
    expect_logs(none, label);
  endtask

  // Tests

  static task test_clean();
    int ids[$];
    longint unsigned took;
    int aborts;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    fill_way(2, 7);
    fill_way(5, 0);
    ids = '{dat_id(2, 7), dat_id(5, 0)};
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    traffic(2, '1, ~(NUM_WAYS'(1) << 7));
    traffic(5, '1, ~NUM_WAYS'(1));
    onl_configure(ids, ALG_MARCH_CM);
    onl_enable(1'b1);
    wait_slices(2, 600_000, "March C- over two ways", took);
    traffic_stop();
    onl_aborts(aborts);
    if (aborts != 0) fail($sformatf("%0d aborts without a write to a way under test", aborts));
    onl_stop("clean");
    expect_logs(none, "clean");
    expect_irq(1'b0, 1'b0, "clean");
    foreach (ids[i]) expect_image(ids[i], "clean");
    if (u_h.u_lock.history.size() != 0)
      fail($sformatf("%0d lock requests without a write hit", u_h.u_lock.history.size()));
    read_way(2, 7);
    read_way(5, 0);

    // MATS+ and March X, one slice each. The clean March B slice that ends
    // online_march_b stands for the third algorithm.
    for (int a = 0; a < 2; a++) begin
      int alg;
      alg = (a == 0) ? ALG_MATS_PLUS : ALG_MARCH_X;
      onl_configure('{dat_id(5, 0)}, alg);
      onl_one_slice("algorithms");
      wait_slices(1, 400_000, $sformatf("algorithm %0d", alg), took);
      onl_stop("algorithms");
      read_way(5, 0);
    end
    expect_logs(none, "algorithms");
  endtask

  // One MATS+ slice on every data array, or on one array per bank, with
  // reads of every way meanwhile. The ways of the short list (5 * bank mod
  // 16) take every value of way mod 4 and of way div 4.
  static task test_clean_all(input bit every);
    int ids[$];
    longint unsigned took;
    onl_log_t none[$];
    u_h.watchdog_limit = every ? 8_000_000 : 1_000_000;
    u_h.power_on(1'b0, "power-on");
    for (int id = 0; id < NUM_DAT_ARRAYS; id++)
      if (every || id % NUM_WAYS == (5 * (id / NUM_WAYS)) % NUM_WAYS) ids.push_back(id);
    for (int b = 0; b < NUM_BANKS; b++) for (int r = 0; r < 32; r++)
      post_write(b, b, r, random_word());
    u_h.u_cache.wait_idle();
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    traffic_rows = 32;
    for (int b = 0; b < NUM_BANKS; b++) traffic(b, '1, NUM_WAYS'(0), 20);
    onl_configure(ids, ALG_MATS_PLUS, 1);
    onl_enable(1'b1);
    wait_slices(ids.size(), 25_000 * ids.size(), $sformatf("MATS+ over %0d data arrays", ids.size()),
                took);
    traffic_stop();
    traffic_rows = DAT_ROWS;
    onl_stop("clean pass");
    expect_logs(none, "clean pass");
    expect_irq(1'b0, 1'b0, "clean pass");
    for (int b = 0; b < NUM_BANKS; b++) for (int r = 0; r < 32; r++) post_read(b, b, r);
    u_h.u_cache.wait_idle();
  endtask

  // The repair cases run MATS+, the shortest algorithm that finds their
  // faults. The coupling and decoder cases keep March C-.
  static task test_stuck_at();
    int id;
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    id = dat_id(1, 9);
    fill_way(1, 9);
    add_stuck_at(id, 77, 5);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    fault_case(id, "stuck-at row 77 bit 5");
    clean_pass('{id}, "after the repair");
  endtask

  static task test_transition();
    int first;
    int second;
    logic [DAT_BITS-1:0] data;
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    first = dat_id(4, 2);
    second = dat_id(6, 11);
    fill_way(4, 2);
    fill_way(6, 11);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);

    // a cell that cannot fall: a stored 1 must survive into the spare row
    void'(func_read(first, 300, data));
    for (int c = 0; c < DAT_BITS; c++)
      if (data[c]) begin
        void'(cnm_fault_pkg::add_transition(first, 300, c, 1'b0));
        break;
      end
    fault_case(first, "cell that cannot fall, row 300");

    // a cell that cannot rise
    void'(func_read(second, 12, data));
    for (int c = DAT_BITS - 1; c >= 0; c--)
      if (!data[c]) begin
        void'(cnm_fault_pkg::add_transition(second, 12, c, 1'b1));
        break;
      end
    fault_case(second, "cell that cannot rise, row 12");
  endtask

  static task test_coupling();
    int first;
    int second;
    u_h.power_on(1'b0, "power-on");
    first = dat_id(0, 3);
    second = dat_id(7, 14);
    fill_way(0, 3);
    fill_way(7, 14);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    void'(cnm_fault_pkg::add_cf_inv(first, 40, 9, 1'b1, 200, 9));
    fault_case(first, "inversion coupling 40 -> 200");
    void'(cnm_fault_pkg::add_cf_id(second, 401, 100, 1'b0, 150, 3, 1'b1));
    fault_case(second, "idempotent coupling 401 -> 150");
  endtask

  static task test_decoder();
    int id;
    u_h.power_on(1'b0, "power-on");
    id = dat_id(3, 6);
    fill_way(3, 6);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    void'(cnm_fault_pkg::add_af_map(id, 222, 333));
    fault_case(id, "row 222 decoded as row 333");
  endtask

  static task test_transient();
    int id;
    logic [DAT_BITS-1:0] data;
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    id = dat_id(2, 1);
    fill_way(2, 1);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    // stuck only for the first writes of its row, so the retests see nothing
    void'(func_read(id, 64, data));
    void'(cnm_fault_pkg::add_windowed_stuck_at(id, 64, 17, data[17], 0, 2));
    fault_case(id, "stuck-at for two writes, row 64");
  endtask

  static task test_spare_fault();
    int id;
    logic [DAT_BITS-1:0] data;
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    id = dat_id(5, 8);
    fill_way(5, 8);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    // spares 0 and 1 are bad, so the repair must test its way to spare 2
    void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + 0, 30, 1'b0));
    void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + 1, 31, 1'b1));
    add_stuck_at(id, 410, 60);
    fault_case(id, "stuck-at row 410 with spares 0 and 1 bad");
  endtask

  // Row 300 is fused to spare 0, which then fails in the field
  static task test_respare();
    int id;
    int bank;
    int way;
    logic [DAT_BITS-1:0] data;
    logic [31:0] status;
    logic [31:0] slots[NUM_FUSE_RECORDS];
    img_entry_t fused;
    longint unsigned start;
    bank = 2;
    way = 5;
    id = dat_id(bank, way);
    u_h.u_efuse.erase_all();
    u_h.u_efuse.preset(0, fuse_record(FREC_ROW, id, 0, 300));
    u_h.power_on(1'b0, "first power-on");
    current_alg = ALG_MATS_PLUS;
    if (!img[id].spare[0].valid || img[id].spare[0].row != 300)
      fail("model: the fused row map did not load");
    expect_image(id, "first power-on");
    fill_way(bank, way);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    void'(func_read(id, 300, data));
    void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + 0, 88, data[88]));
    fault_case(id, "stuck-at in spare 0 holding row 300");

    // fuse programming, then a second power-on without BIST
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    start = u_h.cycle;
    do begin
      cycles(64);
      u_h.reg_read(REG_STATUS, status);
    end while (!status[ST_FUSE_DONE] && u_h.cycle - start < 200_000);
    if (!status[ST_FUSE_DONE]) fail("fuse programming did not end");
    if (status[ST_FUSE_ERR] || status[ST_FUSE_FULL])
      fail($sformatf("fuse programming status %08h", status));
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = u_h.u_efuse.peek(s);
    fuse_load(slots);
    fused = img[id];
    if (fused.spare[0].valid) fail("the fuses still map row 300 to the failed spare 0");
    if (!fused.retired[0]) fail("the fuses do not retire spare 0");
    if (phys_row(fused, 300) == 300) fail("the fuses put row 300 on no spare");
    u_h.power_on(1'b0, "second power-on");
    expect_image(id, "second power-on");
    post_write(bank, way, 300, random_word());
    post_read(bank, way, 300);
    u_h.u_cache.wait_idle();
    fill_way(bank, way);
    read_way(bank, way);
  endtask

  static task test_no_spare();
    int id;
    u_h.u_efuse.erase_all();
    id = dat_id(6, 4);
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      u_h.u_efuse.preset(7'(s), fuse_record(FREC_ROW, id, s, 10 + s));
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    fill_way(6, 4);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    add_stuck_at(id, 123, 77);
    fault_case(id, "stuck-at row 123 with every spare in use");
    expect_image(id, "no spare");
  endtask

  // Soft repair of way 5 of bank 3 while the other ways of the bank are busy.
  // Way 7 carries a fused row and column repair, which the entry load must
  // leave alone.
  static task test_repair_traffic();
    int id;
    u_h.u_efuse.erase_all();
    u_h.u_efuse.preset(0, fuse_record(FREC_ROW, dat_id(3, 7), 0, 37));
    u_h.u_efuse.preset(1, fuse_record(FREC_COL, dat_id(3, 7), 0, 17));
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    id = dat_id(3, 5);
    fill_way(3, 5);
    for (int w = 0; w < NUM_WAYS; w++) if (w != 5) for (int r = 0; r < 64; r++)
      post_write(3, w, r, random_word());
    u_h.u_cache.wait_idle();
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    add_stuck_at(id, 250, 100);
    traffic_rows = 64;
    traffic(3, ~(NUM_WAYS'(1) << 5), ~(NUM_WAYS'(1) << 5), 90);
    fault_case(id, "stuck-at row 250 under traffic on the other ways");
    traffic_stop();
    traffic_rows = DAT_ROWS;
    expect_image(dat_id(3, 7), "way 7 repair");
    for (int w = 0; w < NUM_WAYS; w++) if (w != 5) read_way(3, w);
  endtask

  // A write hit in exactly the cycle after half of the way is inverted,
  // posted by the monitor when it sees the 256th inverting write at the
  // macros, then writes on both sides of the restore pointer
  static task test_write_half();
    int id;
    longint unsigned took;
    longint unsigned start;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(1, 3);
    fill_way(1, 3);
    onl_configure('{id}, ALG_MARCH_CM, 16, 4, 15);
    u_h.u_mon.watch(1, 3);
    u_h.reaction_word = random_word();
    u_h.u_mon.hit_when_inverted(DAT_ROWS / 2, 100);
    onl_one_slice("write hit");

    start = u_h.cycle;
    while (u_h.u_mon.hits_seen == 0 && u_h.cycle - start < 100_000) cycles(1);
    if (u_h.u_mon.hits_exact != 1)
      fail($sformatf("the write hit was taken with %0d words inverted, expected rows 0 to %0d",
                     u_h.u_mon.last_hit_inverted, DAT_ROWS / 2 - 1));
    else note($sformatf("write hit taken with rows 0 to %0d inverted", DAT_ROWS / 2 - 1));
    post_write(1, 3, 400, random_word());
    wait_state(STATE_RESTORE, 20_000, "restore");
    post_write(1, 3, 2, random_word());
    post_write(1, 3, 509, random_word());
    u_h.u_cache.wait_idle();
    wait_slices(1, 400_000, "retried slice", took);
    onl_stop("write hit");
    expect_logs(none, "write hit");
    if (u_h.u_mon.stray_ops != 0)
      fail($sformatf("%0d macro operations did not match the port", u_h.u_mon.stray_ops));
    u_h.u_mon.unwatch();
    read_way(1, 3);
  endtask

  // March B, with write hits swept over the first words of the first
  // element and snoops of those words in every free cycle
  static task test_march_b(input bit locked);
    int id;
    int rows[$];
    longint unsigned took;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(4, 9);
    fill_way(4, 9);
    rows = '{0, 1, 2, 3};
    onl_configure('{id}, ALG_MARCH_B, 16, 1, locked ? 1 : 15);
    onl_one_slice("March B");
    snoops(4, 9, rows);
    if (locked) begin
      wait_state(STATE_TEST, 200_000, "first attempt");
      post_write(4, 9, 3, random_word());
      wait_slices(1, 600_000, "locked March B slice", took);
      if (u_h.u_lock.grants == 0) fail("the slice was not locked");
    end else begin
      for (int offset = 0; offset < 42; offset += 3) begin
        wait_state(STATE_TEST, 200_000, $sformatf("attempt at offset %0d", offset));
        cycles(offset);
        post_write(4, 9, 1 + offset % 3, random_word());
        u_h.u_cache.wait_idle();
        wait_leave(STATE_TEST, 20_000, "abort");
      end
      wait_slices(1, 600_000, "March B slice after the sweep", took);
    end
    snoop_stop();
    onl_stop("March B");
    expect_logs(none, "March B");
    read_way(4, 9);
  endtask

  // A snoop of a word posted whenever the monitor sees the engine read it,
  // so that it lands before the engine's write of that word
  static task test_snoop_rmw();
    int id;
    int rows[$];
    longint unsigned took;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(0, 12);
    fill_way(0, 12);
    rows = '{0, 1, 255, 256, 510, 511};
    onl_configure('{id}, ALG_MARCH_CM, 16, 1, 3);
    u_h.u_mon.watch(0, 12);
    u_h.u_mon.snoop_rows(rows);
    onl_one_slice("snoops");
    wait_slices(1, 600_000, "slice under snoops", took);
    u_h.u_mon.snoop_rows('{});
    u_h.u_cache.wait_idle();
    onl_stop("snoops");
    expect_logs(none, "snoops");
    foreach (rows[i])
      if (!u_h.u_mon.rmw_rows.exists(rows[i]))
        fail($sformatf("no snoop of row %0d came between an engine read and its write", rows[i]));
      else note($sformatf("row %0d: %0d snoops inside a read-invert-write", rows[i],
                          u_h.u_mon.rmw_rows[rows[i]]));
    if (u_h.u_mon.stray_ops != 0)
      fail($sformatf("%0d macro operations did not match the port", u_h.u_mon.stray_ops));
    u_h.u_mon.unwatch();
    read_way(0, 12);
  endtask

  // Continuous writes to the way under test: every slice ends within its
  // retry bound through the lock
  static task test_lock_writes();
    int id;
    longint unsigned took;
    int aborts;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(7, 2);
    fill_way(7, 2);
    onl_configure('{id}, ALG_MARCH_CM, 16, 4, 2);
    traffic(7, NUM_WAYS'(1) << 2, NUM_WAYS'(1) << 2, 100);
    onl_enable(1'b1);
    wait_slices(2, 800_000, "two slices under continuous writes", took);
    traffic_stop();
    onl_aborts(aborts);
    if (aborts < 4) fail($sformatf("%0d aborts in two slices at ONL_RETRY 2", aborts));
    onl_stop("lock");
    expect_logs(none, "lock");
    if (u_h.u_lock.grants < 2) fail($sformatf("%0d grants for two slices", u_h.u_lock.grants));
    foreach (u_h.u_lock.history[i]) begin
      if (u_h.u_lock.history[i].gnt_cycle == 0) fail("a lock request was never granted");
      note($sformatf("lock: req %0d, gnt after %0d cycles, %0d writes landed before the grant",
                     u_h.u_lock.history[i].req_cycle,
                     u_h.u_lock.history[i].gnt_cycle - u_h.u_lock.history[i].req_cycle,
                     u_h.u_lock.history[i].writes_before_grant));
    end
    read_way(7, 2);
  endtask

  // Reset of the clk domain in mid-slice, then a request in the first cycle
  // after the reset
  static task test_reset_clk();
    int id;
    longint unsigned delay[NUM_PORTS];
    longint unsigned took;
    logic [31:0] data;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(1, 2);
    fill_way(1, 2);
    onl_configure('{id}, ALG_MARCH_CM, 16, 2, 1);
    traffic(1, '1, NUM_WAYS'(1) << 2, 60);
    onl_enable(1'b1);
    wait_state(STATE_TEST, 200_000, "slice");
    cycles(300);
    fork
      u_h.u_cache.reset_probe(1, delay);
      u_h.power_on(1'b0, "reset in mid-slice");
    join
    traffic_stop();
    for (int p = 0; p < NUM_PORTS; p++)
      if (delay[p] < u_h.poweron_cycles)
        fail($sformatf("port %0d took a request %0d cycles after reset, before func_ready (%0d)",
                       p, delay[p], u_h.poweron_cycles));
    onl_read(ONL_CTRL, data);
    if (data != 32'h4) fail($sformatf("ONL_CTRL %08h after reset", data));
    onl_read(ONL_SLICES, data);
    if (data != 0) fail($sformatf("ONL_SLICES %08h after reset", data));
    if (u_h.lock_req != '0) fail("lock request after reset");
    read_way(1, 2);

    // the engine works again
    fill_way(1, 2);
    onl_configure('{id}, ALG_MARCH_CM);
    onl_one_slice("after reset");
    wait_slices(1, 400_000, "slice after reset", took);
    onl_stop("after reset");
    expect_logs(none, "after reset");
    read_way(1, 2);
  endtask

  static task test_reset_tap();
    int id;
    longint unsigned took;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(6, 6);
    fill_way(6, 6);
    onl_configure('{id}, ALG_MARCH_CM);
    traffic(6, '1, ~(NUM_WAYS'(1) << 6), 50);
    onl_one_slice("TAP reset");
    wait_state(STATE_TEST, 200_000, "slice");
    u_h.u_tap.tck_stop();
    u_h.u_tap.trst_assert();
    cycles(20);
    u_h.u_tap.trst_release();
    u_h.u_tap.tck_start();
    wait_slices(1, 400_000, "slice across a TAP reset", took);
    traffic_stop();
    onl_stop("TAP reset");
    expect_logs(none, "TAP reset");
    read_way(6, 6);
  endtask

  // The grant rises in exactly the cycle the request falls on a timeout
  static task test_cx_grant_timeout();
    int id;
    int timeout;
    longint unsigned took;
    onl_log_t want[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(2, 12);
    timeout = 12;
    fill_way(2, 12);
    onl_configure('{id}, ALG_MARCH_CM, 16, 4, 1, timeout);
    u_h.u_lock.grant_delay[2] = timeout;
    u_h.u_lock.grant_exact[2] = 1'b1;
    traffic(2, '0, NUM_WAYS'(1) << 12, 100);
    onl_enable(1'b1);
    wait_logs(1, 400_000, "timeout");
    traffic_stop();
    u_h.u_lock.grant_exact[2] = 1'b0;
    u_h.u_lock.grant_delay[2] = 2;
    want.push_back('{LOG_KIND_LOCK_TIMEOUT, id, 0});
    expect_logs(want, "grant crossing a timeout");
    if (u_h.u_lock.history.size() == 0) fail("no lock request");
    else begin
      if (!u_h.u_lock.history[0].crossed)
        fail($sformatf("the grant did not cross the release (req %0d gnt %0d release %0d)",
                       u_h.u_lock.history[0].req_cycle, u_h.u_lock.history[0].gnt_cycle,
                       u_h.u_lock.history[0].release_cycle));
      if (u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].req_cycle != timeout)
        fail($sformatf("req held %0d cycles, timeout %0d",
                       u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].req_cycle,
                       timeout));
    end
    wait_slices(1, 400_000, "next slice", took);
    onl_stop("after the timeout");
    read_way(2, 12);
  endtask

  // The request falls with the grant never given, and the next slice runs
  static task test_cx_release_before_grant();
    int first;
    int second;
    longint unsigned took;
    onl_log_t want[$];
    u_h.power_on(1'b0, "power-on");
    first = dat_id(4, 1);
    second = dat_id(6, 2);
    fill_way(4, 1);
    fill_way(6, 2);
    onl_configure('{first, second}, ALG_MARCH_CM, 16, 4, 1, 40);
    u_h.u_lock.never_grant[4] = 1'b1;
    traffic(4, '0, NUM_WAYS'(1) << 1, 100);
    onl_enable(1'b1);
    wait_logs(1, 400_000, "timeout");
    traffic_stop();
    want.push_back('{LOG_KIND_LOCK_TIMEOUT, first, 0});
    expect_logs(want, "release before grant");
    foreach (u_h.u_lock.history[i])
      if (u_h.u_lock.history[i].gnt_cycle != 0) fail("a grant was given");
    wait_slices(1, 400_000, "next slice of the mask", took);
    onl_stop("release before grant");
    u_h.u_lock.never_grant[4] = 1'b0;
    read_way(4, 1);
    read_way(6, 2);
  endtask

  // One write hit halfway, then the device keeps writing the words the
  // restore walks over
  static task test_cx_restore_writes();
    int id;
    longint unsigned took;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(5, 13);
    fill_way(5, 13);
    onl_configure('{id}, ALG_MARCH_CM, 16, 2, 2);
    onl_one_slice("restore");
    wait_state(STATE_TEST, 200_000, "slice");
    cycles(2_000);
    post_write(5, 13, 7, random_word());
    wait_state(STATE_RESTORE, 20_000, "restore");
    for (int r = 0; r < DAT_ROWS; r++) begin
      post_write(5, 13, r, random_word());
      cycles(2);
    end
    u_h.u_cache.wait_idle();
    wait_slices(1, 600_000, "slice after the restore", took);
    onl_stop("restore");
    expect_logs(none, "restore");
    read_way(5, 13);
  endtask

  // A write held off by the engine's cycle when the lock is requested is
  // taken before the grant, and the locked slice runs without a write hit
  static task test_cx_stalled_write();
    int id;
    longint unsigned took;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(0, 6);
    fill_way(0, 6);
    onl_configure('{id}, ALG_MARCH_CM, 16, 1, 1);
    traffic(0, '0, NUM_WAYS'(1) << 6, 100);
    onl_one_slice("stalled write");
    wait_slices(1, 600_000, "locked slice under continuous writes", took);
    traffic_stop();
    onl_stop("stalled write");
    expect_logs(none, "stalled write");
    if (u_h.u_lock.history.size() != 1)
      fail($sformatf("%0d lock handshakes for one slice", u_h.u_lock.history.size()));
    read_way(0, 6);
  endtask

  // Writes in flight when req rises are taken normally and not counted.
  // The device keeps a write to the way under test on the port in every
  // cycle, so one is in flight when req rises, and stops once it sees req.
  static task test_cx_inflight_write();
    int id;
    int aborts;
    longint unsigned took;
    longint unsigned start;
    onl_log_t none[$];
    u_h.power_on(1'b0, "power-on");
    id = dat_id(3, 0);
    fill_way(3, 0);
    onl_configure('{id}, ALG_MARCH_CM, 16, 4, 1);
    u_h.u_lock.grant_delay[3] = 6;
    onl_one_slice("in flight");
    start = u_h.cycle;
    while (u_h.u_mon.req_rises[3] == 0 && u_h.cycle - start < 200_000) begin
      if (u_h.u_cache.queued(PORT_DAT, 3) < 2) post_write(3, 0, below(DAT_ROWS), random_word());
      cycles(1);
    end
    if (u_h.u_mon.inflight_at_req[3] == 0)
      fail("no write to the way was on the port when the lock request rose");
    wait_slices(1, 600_000, "slice", took);
    u_h.u_cache.wait_idle();
    onl_aborts(aborts);
    if (aborts != 1) fail($sformatf("%0d aborts at ONL_RETRY 1, the write in flight counted", aborts));
    onl_stop("in flight");
    expect_logs(none, "in flight");
    if (u_h.u_lock.grants != 1) fail($sformatf("%0d lock grants for one slice", u_h.u_lock.grants));
    foreach (u_h.u_lock.history[i]) begin
      note($sformatf("%0d writes landed between req and gnt",
                     u_h.u_lock.history[i].writes_before_grant));
      if (u_h.u_lock.history[i].writes_before_grant > 1)
        fail("more writes landed after req than were in flight");
    end
    read_way(3, 0);
  endtask

  // Largest number of cycles that the online test adds to a snoop. Reads of
  // other ways keep the port busy in every cycle, so the engine has to steal
  // its cycles. The baseline is the worst snoop latency under the same
  // traffic with the engine off. Snoops of the way under test and of another
  // way are taken in turn through every phase of one slice at each
  // ONL_STARVE: prediction pass, test pass, restore after a write hit, lock
  // wait and the locked slice.
  static task test_snoop_latency();
    int id;
    int grants;
    int unsigned base;
    int unsigned worst;
    int unsigned count;
    int unsigned seen;
    longint unsigned took;
    longint unsigned start;
    logic [NUM_WAYS-1:0] others;
    u_h.power_on(1'b0, "power-on");
    id = dat_id(5, 3);
    fill_way(5, 3);
    others = ~(NUM_WAYS'(1) << 3 | NUM_WAYS'(1) << 8);

    traffic(5, others, '0, 100);
    snoops(5, 3, '{0, 100, 511});
    cycles(4_000);
    snoop_stop();
    u_h.u_cache.snoop_stats(base, count);
    u_h.u_cache.snoop_stats_clear();
    note($sformatf("snoop latency with the engine off: %0d cycles over %0d snoops", base, count));

    for (int k = 0; k < 2; k++) begin
      string label;
      label = $sformatf("ONL_STARVE %0d", k == 0 ? 1 : 4);
      onl_configure('{id}, ALG_MARCH_B, 16, k == 0 ? 1 : 4, 1);
      grants = u_h.u_lock.grants;
      u_h.u_cache.snoop_stats(worst, seen);
      snoops_two(5, 3, '{0, 1, 2, 255, 256, 510, 511}, 8, '{0, 1, 2});
      onl_one_slice(label);
      wait_state(STATE_TEST, 400_000, {label, ": prediction pass"});
      u_h.u_cache.snoop_stats(worst, count);
      note($sformatf("%s: %0d snoops in the prediction pass", label, count - seen));
      seen = count;

      cycles(500);
      post_write(5, 3, 9, random_word());
      start = u_h.cycle;
      while (u_h.u_lock.grants == grants && u_h.cycle - start < 400_000) cycles(1);
      if (u_h.u_lock.grants == grants) fail($sformatf("%s: no lock grant after the write hit", label));
      u_h.u_cache.snoop_stats(worst, count);
      note($sformatf("%s: %0d snoops in the test pass, the restore and the lock wait", label,
                     count - seen));
      seen = count;

      wait_slices(1, 1_000_000, {label, ": locked slice under snoops"}, took);
      snoop_stop();
      u_h.u_cache.snoop_stats(worst, count);
      note($sformatf("%s: %0d snoops in the locked slice", label, count - seen));
      onl_stop(label);
    end
    traffic_stop();
    u_h.u_cache.snoop_stats(worst, count);
    if (worst < base) worst = base;
    $display("snoop-latency: %0d cycles added by online test (worst %0d, %0d with the engine off, %0d snoops)",
             worst - base, worst, base, count);
    if (worst - base > SNOOP_LIMIT)
      fail($sformatf("online test adds %0d cycles to a snoop, the limit is %0d", worst - base,
                     SNOOP_LIMIT));
    read_way(5, 3);
  endtask

  // Pin window
  // Reads of one word are kept queued on the port, so the bank presents one
  // in every cycle the engine leaves it. The engine's first write of the
  // word and its next read of it (the read-back) are taken from the
  // monitor, which reports an operation at the falling edge after it.
  static bit window_stream = 1'b0;
  static longint unsigned window_write = 0;
  static longint unsigned window_readback = 0;
  static int unsigned window_reads = 0;
  static int unsigned reads_at_write = 0;
  static int unsigned reads_at_readback = 0;

  static task stream_reads(input int bank, input int way, input int row,
                           input longint unsigned limit);
    longint unsigned ops;
    longint unsigned start;
    bit found_write;
    bit found_readback;
    ops = u_h.u_mon.engine_ops;
    start = u_h.cycle;
    found_write = 1'b0;
    found_readback = 1'b0;
    window_reads = 0;
    while (window_stream && u_h.cycle - start < limit) begin
      @(posedge u_h.clk);
      if (u_h.u_mon.engine_ops != ops) begin
        ops = u_h.u_mon.engine_ops;
        if (int'(u_h.u_mon.last_row) == row && u_h.u_mon.last_write && !found_write) begin
          found_write = 1'b1;
          window_write = u_h.cycle - 1;
          reads_at_write = window_reads;
        end else if (int'(u_h.u_mon.last_row) == row && !u_h.u_mon.last_write && found_write &&
                     !found_readback) begin
          found_readback = 1'b1;
          window_readback = u_h.cycle - 1;
          reads_at_readback = window_reads;
        end
      end
      if (u_h.dat_req[bank].valid && u_h.dat_ready[bank] && !u_h.dat_req[bank].write &&
          int'(u_h.dat_req[bank].way) == way && int'(u_h.dat_req[bank].addr) == row)
        window_reads++;
      if (found_readback && u_h.cycle > window_readback + 64) break;
      while (u_h.u_cache.queued(PORT_DAT, bank) < 3) post_read(bank, way, row);
    end
    window_stream = 1'b0;
  endtask

  // A hard stuck-at in a word of a plain slice, with a functional read of
  // that word in every cycle from the engine's write over the failing cell
  // to the read-back that pins the word, each judged against the last write
  static task test_pin_window();
    int bank;
    int way;
    int id;
    int row;
    u_h.power_on(1'b0, "power-on");
    current_alg = ALG_MATS_PLUS;
    bank = 6;
    way = 4;
    row = 5;
    id = dat_id(bank, way);
    fill_way(bank, way);
    add_stuck_at(id, row, 77);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    u_h.u_mon.watch(bank, way);
    window_write = 0;
    window_readback = 0;
    window_stream = 1'b1;
    fork
      stream_reads(bank, way, row, 200_000);
    join_none
    fault_case(id, "stuck-at in the word under reads");
    window_stream = 1'b0;
    u_h.u_mon.unwatch();

    if (window_write == 0 || window_readback == 0) begin
      fail($sformatf("the engine's write and read-back of row %0d were not seen under the reads",
                     row));
      return;
    end
    note($sformatf("engine write of row %0d in cycle %0d, read-back in %0d, %0d reads between", row,
                   window_write, window_readback, reads_at_readback - reads_at_write));
    if (window_readback - window_write < 2)
      fail("no cycle between the engine's write and its read-back");
    else if (reads_at_readback - reads_at_write != window_readback - window_write - 1)
      fail($sformatf("%0d reads in the %0d cycles between the write and the read-back",
                     reads_at_readback - reads_at_write, window_readback - window_write - 1));
  endtask

endclass
