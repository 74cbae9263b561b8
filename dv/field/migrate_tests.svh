// Migration of a live way to its pair's spare array

class migrate_tests;

  static int unsigned mig_rng = 32'h3C6E_F372;

  localparam logic [UNIT_REG_W-1:0] ONL_MIGRATE = 5'h0E;
  localparam int MIGRATE_RUNNING = 0;
  localparam int MIGRATE_STEP_LSB = 1;
  localparam int LOG_KIND_W = 4;
  localparam int STATUS_STATE_MASK = 4'hF;
  localparam int RANGE_SPARES = SPARE_ID_BASE | (NUM_ALL_ARRAYS - 1) << 8;
  localparam int RANGE_ONE_TAG = TAG_ID_BASE | TAG_ID_BASE << 8;
  localparam int RANGE_RESET = 32'h0000_B300;
  localparam int MIGRATION_LIMIT = 400_000;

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
    mig_rng ^= mig_rng << 13;
    mig_rng ^= mig_rng >> 17;
    mig_rng ^= mig_rng << 5;
    return (limit == 0) ? mig_rng : mig_rng % limit;
  endfunction

  static function logic [DAT_BITS-1:0] random_word();
    logic [DAT_BITS-1:0] word;
    for (int i = 0; i < DAT_BITS; i += 32) word[i+:32] = below(0);
    return word;
  endfunction

  // Cycle of the harness counter in which a macro access at time `at` fell
  static function longint unsigned cycle_at(input realtime at);
    return longint'((at - u_h.CLK_PERIOD / 2) / u_h.CLK_PERIOD) + 1;
  endfunction

  // Registers
  static task onl_write(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] data);
    u_h.reg_write(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task onl_read(input logic [UNIT_REG_W-1:0] offset, output logic [31:0] data);
    u_h.reg_read(REG_ONL_BASE + REG_ADDR_W'(offset), data);
  endtask

  // Mask, timing settings and the engine enable. A command migration needs
  // the engine enabled, and an empty mask starts no slice.
  static task onl_setup(input int ids[$], input int alg, input bit enable = 1'b1,
                        input int timeout = 100_000, input int retry = 3);
    logic [NUM_DAT_ARRAYS-1:0] mask;
    mask = '0;
    foreach (ids[i]) mask[ids[i]] = 1'b1;
    for (int k = 0; k < NUM_DAT_ARRAYS / 32; k++) onl_write(ONL_MASK0 + 5'(k), mask[32*k+:32]);
    onl_write(ONL_INTERVAL, 32'd16);
    onl_write(ONL_STARVE, 32'd4);
    onl_write(ONL_RETRY, 32'(retry));
    onl_write(ONL_TIMEOUT, 32'(timeout));
    onl_write(ONL_CTRL, 32'(enable) << CTRL_ENABLE_BIT | 32'(alg) << CTRL_ALG_LSB);
    current_alg = alg;
  endtask

  static task onl_state(output int state, output bit in_slice);
    logic [31:0] data;
    onl_read(ONL_STATUS, data);
    state = int'(data[3:0]);
    in_slice = data[STATUS_IN_SLICE];
  endtask

  static task wait_state(input int state, input longint unsigned limit, input string label);
    int now;
    bit in_slice;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      onl_state(now, in_slice);
      if (now != state) cycles(2);
    end while (now != state && u_h.cycle - start < limit);
    if (now != state)
      fail($sformatf("%s: engine not in state %0d within %0d cycles (state %0d)", label, state,
                     limit, now));
    else note($sformatf("%s: state %0d seen in cycle %0d", label, state, u_h.cycle));
  endtask

  static task migrate(input int bank, input int way, input bit expect_err = 1'b0);
    u_h.apb_write(REG_ONL_BASE + REG_ADDR_W'(ONL_MIGRATE), 32'(way) | 32'(bank) << 4, expect_err);
  endtask

  static task migrate_status(output bit running, output int step, output int way, output int bank);
    logic [31:0] data;
    onl_read(ONL_MIGRATE, data);
    running = data[MIGRATE_RUNNING];
    step = int'(data[2:1]);
    way = int'(data[7:4]);
    bank = int'(data[10:8]);
  endtask

  // Waits until no migration is pending or running and the engine is idle
  static task wait_migration_end(input string label, input longint unsigned limit = MIGRATION_LIMIT);
    bit running;
    bit in_slice;
    int step;
    int way;
    int bank;
    int state;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      cycles(16);
      migrate_status(running, step, way, bank);
      onl_state(state, in_slice);
    end while ((running || in_slice) && u_h.cycle - start < limit);
    if (running || in_slice)
      fail($sformatf("%s: migration still running after %0d cycles (step %0d, state %0d)", label,
                     limit, step, state));
  endtask

  static task expect_status(input bit running, input int way, input int bank, input string label);
    bit now_running;
    int step;
    int now_way;
    int now_bank;
    migrate_status(now_running, step, now_way, now_bank);
    if (now_running !== running || now_way != way || now_bank != bank)
      fail($sformatf("%s: ONL_MIGRATE reads running %0b way %0d bank %0d, expected %0b, %0d, %0d",
                     label, now_running, now_way, now_bank, running, way, bank));
  endtask

  // Log, interrupt, maps
  static task read_logs(output onl_log_t logs[$]);
    logic [31:0] count;
    logic [31:0] data;
    logs.delete();
    onl_read(ONL_LOG_STATUS, count);
    for (int i = 0; i < int'(count[LOG_COUNT_W-1:0]); i++) begin
      onl_read(ONL_LOG, data);
      logs.push_back('{int'(data[LOG_KIND_LSB+:LOG_KIND_W]), int'(data[LOG_ID_LSB+:7]),
                       int'(data[LOG_ADDR_LSB+:9])});
    end
  endtask

  // Entries by ONL_COUNTS field: REPAIRED and MIGRATED, TRANSIENT, the
  // errors, NOT_INIT
  static int tally[4] = '{default: 0};

  static function void count_entry(input int kind);
    case (kind)
      LOG_KIND_REPAIRED, LOG_KIND_MIGRATED: tally[0]++;
      LOG_KIND_TRANSIENT: tally[1]++;
      LOG_KIND_NOT_INIT: tally[3]++;
      default: tally[2]++;
    endcase
  endfunction

  static task expect_counts(input string label);
    logic [31:0] data;
    onl_read(ONL_COUNTS, data);
    for (int k = 0; k < 4; k++)
      if (int'(data[8*k+:8]) != tally[k])
        fail($sformatf("%s: ONL_COUNTS %08h, expected %02h%02h%02h%02h", label, data, tally[3],
                       tally[2], tally[1], tally[0]));
  endtask

  static task expect_logs(input onl_log_t want[$], input string label);
    onl_log_t got[$];
    foreach (want[i]) count_entry(want[i].kind);
    read_logs(got);
    if (got.size() != want.size()) begin
      fail($sformatf("%s: %0d log entries, expected %0d", label, got.size(), want.size()));
      foreach (got[i]) note($sformatf("  got %s", log_string(got[i])));
      foreach (want[i]) note($sformatf("  expected %s", log_string(want[i])));
      return;
    end
    foreach (want[i])
      if (got[i].kind != want[i].kind || got[i].id != want[i].id || got[i].addr != want[i].addr)
        fail($sformatf("%s: log entry %0d is %s, expected %s", label, i, log_string(got[i]),
                       log_string(want[i])));
  endtask

  static task expect_log(input int kind, input int id, input int addr, input string label);
    onl_log_t want[$];
    want.push_back('{kind, id, addr});
    expect_logs(want, label);
  endtask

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

  static task read_map_word(input int pair, output img_map_t word);
    img_entry_t raw;
    u_h.read_image(IMG_MAP_BASE + pair, raw);
    word = img_map_t'(raw);
  endtask

  // Image map words through SEL 180 to 183 and SPARE_MAP against the model
  static task expect_maps(input string label);
    img_map_t word;
    logic [31:0] reg_value;
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      read_map_word(p, word);
      if (word !== img_map[p])
        fail($sformatf("%s: map word of spare %0d is %016h, expected %016h", label, p, word,
                       img_map[p]));
    end
    u_h.reg_read(REG_SPARE_MAP, reg_value);
    if (reg_value !== spare_map_register())
      fail($sformatf("%s: SPARE_MAP %08h, expected %08h", label, reg_value, spare_map_register()));
  endtask

  static task expect_entry(input int id, input img_entry_t want, input string label);
    img_entry_t got;
    u_h.read_image(id, got);
    if (got !== want)
      fail($sformatf("%s: image entry %0d is %016h, expected %016h", label, id, got, want));
  endtask

  // Traffic, judged by the harness scoreboard
  // The scoreboard takes the last completion at a later falling edge, so the
  // functional model is read two cycles after the cache model is idle
  static task fill_way(input int bank, input int way);
    for (int r = 0; r < DAT_ROWS; r++) post_write(bank, way, r, random_word());
    u_h.u_cache.wait_idle();
    cycles(2);
  endtask

  static task read_way(input int bank, input int way, input string label);
    int judged;
    judged = u_h.reads_checked;
    for (int r = 0; r < DAT_ROWS; r++) post_read(bank, way, r);
    u_h.u_cache.wait_idle();
    cycles(2);
    if (u_h.reads_checked - judged != DAT_ROWS)
      fail($sformatf("%s: %0d of %0d reads of bank %0d way %0d judged", label,
                     u_h.reads_checked - judged, DAT_ROWS, bank, way));
  endtask

  static task start_traffic(input int bank, input logic [NUM_WAYS-1:0] reads,
                         input logic [NUM_WAYS-1:0] writes, input int rate = 50);
    traffic_reads[bank] = reads;
    traffic_writes[bank] = writes;
    traffic_rate[bank] = rate;
    traffic_on[bank] = 1'b1;
  endtask

  static task stop_traffic();
    for (int b = 0; b < NUM_BANKS; b++) traffic_on[b] = 1'b0;
    snoop_on = 1'b0;
    cycles(32);
    u_h.u_cache.wait_idle();
  endtask

  static task snoop_way(input int bank, input int way, input int rows[$]);
    int ways[$];
    foreach (rows[i]) ways.push_back(way);
    snoop_bank = bank;
    snoop_ways = ways;
    snoop_rows = rows;
    snoop_on = 1'b1;
  endtask

  // Writes and reads of a replaced way: every read returns the last write,
  // and the original array's macros see none of them
  static task replaced_traffic(input int bank, input int way, input string label);
    u_h.u_mon.count_start(dat_id(bank, way));
    for (int i = 0; i < 64; i++) post_write(bank, way, below(DAT_ROWS), random_word());
    read_way(bank, way, label);
    if (u_h.u_mon.counted_ops != 0)
      fail($sformatf("%s: %0d accesses at the macros of replaced array %0d", label,
                     u_h.u_mon.counted_ops, dat_id(bank, way)));
    u_h.u_mon.count_stop();
  endtask

  // Power-on without BIST, and a RUN over the four spares so that they are
  // tested since power-on. The RUN clears ONL_INIT, which is set again
  // because no data array was in its range.
  static task power_on(input string label, input bit test_spares = 1'b1);
    u_h.power_on(1'b0, label);
    tally = '{default: 0};
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_ONL_REPAIR | 32'(1) << IRQ_ONL_ERROR);
    if (!test_spares) return;
    run_range(RANGE_SPARES, {label, ": RUN of the spares"});
    u_h.predict_run('{SPARE_ID_BASE, SPARE_ID_BASE + 1, SPARE_ID_BASE + 2, SPARE_ID_BASE + 3},
                    ALG_MARCH_CM);
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) tested[spare_id(p)] = 1'b1;
  endtask

  static task run_range(input int range, input string label, input bit reload = 1'b0);
    logic [31:0] status;
    longint unsigned start;
    u_h.reg_write(REG_STATUS, 32'(1) << ST_RUN_DONE);
    u_h.reg_write(REG_RANGE, 32'(range));
    u_h.reg_write(REG_CTRL, 32'(1) << (reload ? CTRL_RELOAD : CTRL_RUN));
    wait_command(label);
    u_h.reg_write(REG_RANGE, RANGE_RESET);
  endtask

  static task wait_command(input string label);
    logic [31:0] status;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      cycles(64);
      u_h.reg_read(REG_STATUS, status);
    end while (!(status[ST_RUN_DONE] && !status[ST_BUSY] && status[ST_FUNC_READY]) &&
               u_h.cycle - start < 300_000);
    if (!status[ST_RUN_DONE] || status[ST_BUSY] || !status[ST_FUNC_READY])
      fail($sformatf("%s: command not done (STATUS %08h)", label, status));
    if (status[ST_CMD_ERR]) fail($sformatf("%s: CMD_ERR (STATUS %08h)", label, status));
    u_h.reg_write(REG_STATUS, status);
    for (int k = 0; k < NUM_DAT_ARRAYS / 32; k++) onl_write(ONL_INIT0 + 5'(k), '1);
  endtask

  static task fuse_prog_wait(input string label, output longint unsigned done);
    logic [31:0] status;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      cycles(8);
      u_h.reg_read(REG_STATUS, status);
    end while (!status[ST_FUSE_DONE] && u_h.cycle - start < 2_000_000);
    done = u_h.cycle;
    if (!status[ST_FUSE_DONE]) fail($sformatf("%s: fuse programming did not end", label));
    if (status[ST_FUSE_ERR] || status[ST_FUSE_FULL] || status[ST_CMD_ERR])
      fail($sformatf("%s: fuse programming status %08h", label, status));
    u_h.reg_write(REG_STATUS, status);
  endtask

  // Fuse slots from `first` on against the expected records
  static task expect_records(input int first, input logic [31:0] want[$], input string label);
    logic [31:0] got;
    foreach (want[i]) begin
      got = u_h.u_efuse.peek(7'(first + i));
      if (got !== want[i])
        fail($sformatf("%s: fuse slot %0d holds %08h, expected %08h", label, first + i, got,
                       want[i]));
    end
    got = u_h.u_efuse.peek(7'(first + want.size()));
    if (got !== '0) fail($sformatf("%s: fuse slot %0d holds %08h, expected blank", label,
                                   first + want.size(), got));
  endtask

  static function int used_slots();
    for (int s = NUM_FUSE_RECORDS - 1; s >= 0; s--) if (u_h.u_efuse.peek(7'(s)) != '0) return s + 1;
    return 0;
  endfunction

  // The spare test and copy of a migration that the model expects to pass
  static function void expect_clean_copy(input int bank, input int way, input bit pin_valid,
                                         input int pin_row, input string label);
    mig_outcome_t out;
    logic [DAT_BITS-1:0] data;
    if (pin_valid) void'(func_read(dat_id(bank, way), pin_row, data));
    out = predict_migration(dat_id(bank, way), pair_of_bank(bank), pin_valid, pin_row, data);
    if (out.failed_step != 0)
      fail($sformatf("%s: the model expects the migration to fail at step %0d", label,
                     out.failed_step));
  endfunction

  // A command migration with no fault, its log, interrupt and maps
  static task migrate_clean(input int bank, input int way, input string label);
    expect_clean_copy(bank, way, 1'b0, 0, label);
    migrate(bank, way);
    wait_migration_end(label);
    migration_done(bank, way, 0);
    expect_log(LOG_KIND_MIGRATED, dat_id(bank, way), 0, label);
    expect_irq(1'b1, 1'b0, label);
    expect_maps(label);
    expect_entry(spare_id(pair_of_bank(bank)), img[spare_id(pair_of_bank(bank))], label);
    expect_entry(dat_id(bank, way), img[dat_id(bank, way)], label);
  endtask

  // Stuck-at on a bit that holds the stuck value, so the word is intact
  static task stuck_at_stored(input int id, input int row, input int col);
    logic [DAT_BITS-1:0] data;
    void'(func_read(id, row, data));
    void'(cnm_fault_pkg::add_stuck_at(id, phys_row(img[id], row), col, data[col]));
  endtask

  // Four fused row maps, so that a soft repair of the array finds no spare
  static task use_all_spares(input int id, input int first_slot);
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      u_h.u_efuse.preset(7'(first_slot + s), fuse_record(FREC_ROW, id, s, 10 + s));
  endtask

  // Tests

  // A slice finds a hard stuck-at in a way whose spare rows are all in use,
  // and the engine moves the way to its spare under traffic, with snoops of
  // the way through the copy
  static task test_slice();
    int bank;
    int way;
    int id;
    int row;
    int snoops_before;
    int unsigned worst;
    int unsigned count;
    slice_outcome_t want;
    img_entry_t after;
    string label;
    bank = 3;
    way = 5;
    id = dat_id(bank, way);
    row = 123;
    label = "migration after a hard fault";
    u_h.u_efuse.erase_all();
    use_all_spares(id, 0);
    power_on("power-on");
    fill_way(bank, way);
    stuck_at_stored(id, row, 77);
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    want = predict_slice(id, img[id], ALG_MATS_PLUS);
    if (!want.hard || want.located != row)
      fail($sformatf("%s: model locates %0d, hard %0b", label, want.located, want.hard));
    if (soft_repair(id, img[id], row, after)) fail($sformatf("%s: model finds a spare row", label));
    expect_clean_copy(bank, way, 1'b0, 0, label);

    // the faulty word is read only from the spare test on, see online_mig_pin_window
    start_traffic(bank, ~(NUM_WAYS'(1) << way), ~(NUM_WAYS'(1) << way), 40);
    snoop_way(bank, way, '{0, 256, 511});
    onl_setup('{id}, ALG_MATS_PLUS);
    wait_state(STATE_SPARE_TEST, 600_000, label);
    onl_write(ONL_CTRL, 32'(ALG_MATS_PLUS) << CTRL_ALG_LSB);
    start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 40);
    snoop_way(bank, way, '{0, row, 256, 511});
    for (int i = 0; i < 16; i++) begin
      int target;
      target = below(DAT_ROWS);
      if (target == row) note($sformatf("%s: write of the pinned word posted in cycle %0d", label,
                                        u_h.cycle));
      post_write(bank, way, target, random_word());
    end
    wait_state(STATE_COPY, 200_000, label);
    u_h.u_cache.snoop_stats(worst, count);
    snoops_before = count;
    wait_migration_end(label);
    u_h.u_cache.snoop_stats(worst, count);
    if (count == snoops_before) fail($sformatf("%s: no snoop completed during the copy", label));
    else note($sformatf("%s: %0d snoops from the copy on", label, count - snoops_before));
    stop_traffic();

    migration_done(bank, way, 0);
    expect_log(LOG_KIND_MIGRATED, id, 0, label);
    expect_irq(1'b1, 1'b0, label);
    expect_maps(label);
    expect_entry(id, img[id], label);
    read_way(bank, way, label);
    replaced_traffic(bank, way, label);
    expect_counts("slice: end");
  endtask

  // ONL_MIGRATE under traffic: readback, a second command refused while the
  // first runs, writes in the spare test and held in the copy
  static task test_command();
    int bank;
    int way;
    string label;
    bank = 4;
    way = 9;
    label = "migration by command";
    u_h.u_efuse.erase_all();
    power_on("power-on");
    fill_way(bank, way);
    expect_status(1'b0, 0, 0, "after power-on");
    expect_clean_copy(bank, way, 1'b0, 0, label);
    onl_setup('{}, ALG_MARCH_CM);
    start_traffic(bank, '1, '1, 40);
    snoop_way(bank, way, '{1, 100, 300});
    migrate(bank, way);
    expect_status(1'b1, way, bank, "running");
    migrate(bank ^ 1, 2, 1'b1);
    expect_status(1'b1, way, bank, "after the refused command");
    wait_state(STATE_SPARE_TEST, 100_000, label);
    for (int i = 0; i < 16; i++) post_write(bank, way, below(DAT_ROWS), random_word());
    wait_state(STATE_COPY, 200_000, label);
    for (int i = 0; i < 8; i++) post_write(bank, way, below(DAT_ROWS), random_word());
    wait_migration_end(label);
    stop_traffic();
    migration_done(bank, way, 0);
    expect_log(LOG_KIND_MIGRATED, dat_id(bank, way), 0, label);
    expect_irq(1'b1, 1'b0, label);
    expect_maps(label);
    expect_status(1'b0, way, bank, "after the migration");
    read_way(bank, way, label);
    replaced_traffic(bank, way, label);

    // the other bank of the pair keeps its own arrays
    fill_way(bank ^ 1, way);
    read_way(bank ^ 1, way, "other bank of the pair");
    expect_counts("command: end");
  endtask

  // Refusals at step 0: a spare not tested since power-on, a spare already
  // mapped by the fuses, a spare marked bad by the fuses
  static task test_refused();
    u_h.u_efuse.erase_all();
    u_h.u_efuse.preset(0, map_record(1, dat_id(2, 4)));
    u_h.u_efuse.preset(1, bad_record(2));
    power_on("power-on", 1'b0);
    expect_maps("after power-on");
    onl_setup('{}, ALG_MARCH_CM);

    migrate(0, 0);
    wait_migration_end("untested spare");
    expect_log(LOG_KIND_MIGRATE_REFUSED, dat_id(0, 0), REFUSED_NOT_FREE, "untested spare");
    expect_status(1'b0, 0, 0, "untested spare");
    migrate(3, 1);
    wait_migration_end("mapped spare");
    expect_log(LOG_KIND_MIGRATE_REFUSED, dat_id(3, 1), REFUSED_MAP_VALID, "mapped spare");
    expect_status(1'b0, 1, 3, "mapped spare");
    migrate(4, 2);
    wait_migration_end("bad spare");
    expect_log(LOG_KIND_MIGRATE_REFUSED, dat_id(4, 2), REFUSED_BAD, "bad spare");
    expect_irq(1'b0, 1'b1, "refusals");
    expect_maps("after the refusals");

    // the fused map serves way 4 of bank 2 from spare 1
    replaced_traffic(2, 4, "fused map");
    expect_counts("refused: end");
  endtask

  // A word pinned by a failed read-back rides through the migration. Bank 1
  // way 6 has a cell that cannot rise, so the slice's write of the true word
  // leaves it damaged. Bank 5 way 2 has a coupling fault inside the word
  // whose aggressor bit the slice writes. Reads of the word go on through
  // every step of the migration, and it is written in the spare test. With
  // `window` the word is also snooped through the slice, first case only.
  static task test_pinned(input bit window);
    int banks[2];
    int ways[2];
    int rows[2];
    logic [DAT_BITS-1:0] data;
    slice_outcome_t want;
    img_entry_t after;
    u_h.u_efuse.erase_all();
    banks = '{1, 5};
    ways = '{6, 2};
    rows = '{200, 37};
    for (int k = 0; k < 2; k++) use_all_spares(dat_id(banks[k], ways[k]), 4 * k);
    power_on("power-on");
    foreach (banks[k]) begin
      int bank;
      int way;
      int id;
      int row;
      int col;
      int aggressor;
      string label;
      if (window && k != 0) break;
      bank = banks[k];
      way = ways[k];
      id = dat_id(bank, way);
      row = rows[k];
      label = (k == 0) ? "pinned word, cell that cannot rise" : "pinned word, coupling in the word";
      fill_way(bank, way);
      void'(func_read(id, row, data));
      col = -1;
      aggressor = -1;
      for (int c = 0; c < DAT_BITS; c++) begin
        if (k == 0 && data[c] && col < 0) col = c;
        if (k == 1 && data[c] && aggressor < 0) aggressor = c;
      end
      if (k == 0) begin
        void'(cnm_fault_pkg::add_transition(id, phys_row(img[id], row), col, 1'b1));
      end else begin
        // the aggressor rises as the true word is written back, and the
        // victim then takes the inverse of its true bit
        col = (aggressor + 1) % DAT_BITS;
        void'(cnm_fault_pkg::add_cf_id(id, phys_row(img[id], row), aggressor, 1'b1,
                                       phys_row(img[id], row), col, !data[col]));
      end
      @(negedge u_h.clk);
      @(negedge u_h.clk);
      want = predict_pinned_slice(id, img[id], ALG_MARCH_CM, data);
      if (!want.hard || want.located != row)
        fail($sformatf("%s: model locates %0d, hard %0b", label, want.located, want.hard));
      if (soft_repair(id, img[id], row, after)) fail($sformatf("%s: model finds a spare row", label));
      expect_clean_copy(bank, way, 1'b1, row, label);

      start_traffic(bank, window ? NUM_WAYS'(1) << way : '0, ~(NUM_WAYS'(1) << way), 30);
      if (window) snoop_way(bank, way, '{row, row, row, (row + 1) % DAT_ROWS});
      onl_setup('{id}, ALG_MARCH_CM);
      wait_state(STATE_SPARE_TEST, 800_000, label);
      onl_write(ONL_CTRL, 32'(ALG_MARCH_CM) << CTRL_ALG_LSB);
      start_traffic(bank, NUM_WAYS'(1) << way, ~(NUM_WAYS'(1) << way), 30);
      snoop_way(bank, way, '{row, row, row, (row + 1) % DAT_ROWS});
      note($sformatf("%s: writes of the pinned word posted in cycle %0d", label, u_h.cycle));
      post_write(bank, way, row, random_word());
      post_read(bank, way, row);
      post_write(bank, way, row, random_word());
      wait_state(STATE_COPY, 200_000, label);
      post_write(bank, way, row, random_word());
      post_read(bank, way, row);
      wait_migration_end(label);
      stop_traffic();
      migration_done(bank, way, 0);
      expect_log(LOG_KIND_MIGRATED, id, 0, label);
      expect_irq(1'b1, 1'b0, label);
      expect_maps(label);
      read_way(bank, way, label);
      replaced_traffic(bank, way, label);
    end
    expect_counts("pinned: end");
  endtask

  // The lock is never granted in the copy: LOCK_TIMEOUT, the map word
  // written back unchanged, the way still served by its own array. The next
  // command, with grants, migrates the way.
  static task test_lock_timeout();
    int bank;
    int way;
    int id;
    string label;
    bank = 6;
    way = 11;
    id = dat_id(bank, way);
    label = "lock timeout in the copy";
    u_h.u_efuse.erase_all();
    power_on("power-on");
    fill_way(bank, way);
    onl_setup('{}, ALG_MARCH_CM, 1'b1, 3_000);
    u_h.u_lock.never_grant[bank] = 1'b1;
    start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
    migrate(bank, way);
    wait_migration_end(label);
    stop_traffic();
    u_h.u_lock.never_grant[bank] = 1'b0;
    expect_log(LOG_KIND_LOCK_TIMEOUT, id, 0, label);
    expect_irq(1'b0, 1'b1, label);
    expect_maps(label);
    if (u_h.u_lock.history.size() != 1 || u_h.u_lock.history[0].gnt_cycle != 0)
      fail($sformatf("%s: %0d lock handshakes, expected one ungranted", label,
                     u_h.u_lock.history.size()));
    else if (u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].req_cycle != 3_000)
      fail($sformatf("%s: request held %0d cycles, the timeout is 3000", label,
                     u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].req_cycle));
    read_way(bank, way, label);

    migrate_clean(bank, way, "migration after the timeout");
    read_way(bank, way, "after the migration");
    replaced_traffic(bank, way, "after the migration");
    expect_counts("lock_timeout: end");
  endtask

  // A stuck-at in the spare fails the spare test: SPARE_BAD 1, the spare
  // marked bad, the next command refused, and the bad mark programmed
  static task test_spare_bad();
    int bank;
    int way;
    int pair;
    logic [31:0] want[$];
    longint unsigned done;
    mig_outcome_t out;
    string label;
    bank = 0;
    way = 13;
    pair = pair_of_bank(bank);
    label = "faulty spare";
    u_h.u_efuse.erase_all();
    power_on("power-on");
    fill_way(bank, way);
    void'(cnm_fault_pkg::add_stuck_at(spare_id(pair), 77, 5, 1'b1));
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    out = predict_migration(dat_id(bank, way), pair, 1'b0, 0, '0);
    if (out.failed_step != SPARE_BAD_TEST)
      fail($sformatf("%s: model expects step %0d to fail", label, out.failed_step));
    onl_setup('{}, ALG_MARCH_CM);
    start_traffic(bank, '1, '1, 30);
    migrate(bank, way);
    wait_migration_end(label);
    stop_traffic();
    migration_done(bank, way, SPARE_BAD_TEST);
    expect_log(LOG_KIND_SPARE_BAD, dat_id(bank, way), SPARE_BAD_TEST, label);
    expect_irq(1'b0, 1'b1, label);
    expect_maps(label);
    if (u_h.u_lock.history.size() != 0) fail($sformatf("%s: lock requested", label));
    read_way(bank, way, label);

    migrate(bank, way ^ 1);
    wait_migration_end("bad spare");
    expect_log(LOG_KIND_MIGRATE_REFUSED, dat_id(bank, way ^ 1), REFUSED_BAD, "bad spare");
    expect_irq(1'b0, 1'b1, "bad spare");

    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    fuse_prog_wait(label, done);
    void'(expected_map_records(want));
    expect_records(0, want, "bad mark");
    maps_programmed();
    expect_maps("after fuse programming");
    expect_counts("spare_bad: end");
  endtask

  // A coupling fault inside a spare word that the solid spare test cannot
  // see: the copy's word raises the aggressor bit and sets the victim to 1
  // over a 0, so the read-back differs (SPARE_BAD 2)
  static task test_readback();
    int bank;
    int way;
    int pair;
    int row;
    int aggressor;
    int victim;
    logic [DAT_BITS-1:0] data;
    mig_outcome_t out;
    string label;
    bank = 7;
    way = 0;
    pair = pair_of_bank(bank);
    row = 333;
    label = "failing read-back";
    u_h.u_efuse.erase_all();
    power_on("power-on");
    fill_way(bank, way);
    void'(func_read(dat_id(bank, way), row, data));
    aggressor = -1;
    victim = -1;
    for (int c = 0; c < DAT_BITS; c++) begin
      if (data[c] && aggressor < 0) aggressor = c;
      if (!data[c] && victim < 0) victim = c;
    end
    void'(cnm_fault_pkg::add_cf_id(spare_id(pair), row, aggressor, 1'b1, row, victim, 1'b1));
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    out = predict_migration(dat_id(bank, way), pair, 1'b0, 0, '0);
    if (out.failed_step != SPARE_BAD_READBACK)
      fail($sformatf("%s: model expects step %0d to fail", label, out.failed_step));
    onl_setup('{}, ALG_MARCH_CM);
    start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
    migrate(bank, way);
    wait_migration_end(label);
    stop_traffic();
    migration_done(bank, way, SPARE_BAD_READBACK);
    expect_log(LOG_KIND_SPARE_BAD, dat_id(bank, way), SPARE_BAD_READBACK, label);
    expect_irq(1'b0, 1'b1, label);
    expect_maps(label);
    if (u_h.u_lock.history.size() != 1 || u_h.u_lock.open_locks() != 0)
      fail($sformatf("%s: %0d lock handshakes, %0d open", label, u_h.u_lock.history.size(),
                     u_h.u_lock.open_locks()));
    read_way(bank, way, label);
    expect_counts("readback: end");
  endtask

  // Timed register writes
  // The cycle in which the register file takes a write is the last wait
  // state of its transfer. A test measures the lead from the call to that
  // cycle once and aims later writes with it.
  static longint unsigned apb_accept = 0;
  static int apb_lead = -1;

  static task watch_accept(input logic [REG_ADDR_W-1:0] addr);
    apb_accept = 0;
    do @(posedge u_h.clk);
    while (!(u_h.apb_req.psel && u_h.apb_req.penable && u_h.apb_req.pwrite &&
             u_h.apb_req.paddr == {addr, 2'b00} && u_h.apb_rsp.pready === 1'b1));
    apb_accept = u_h.cycle - 1;
  endtask

  static task timed_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                          output longint unsigned accept);
    longint unsigned start;
    @(posedge u_h.clk);
    start = u_h.cycle;
    fork
      watch_accept(addr);
    join_none
    u_h.u_apb.write_check(addr, data, 1'b0);
    cycles(1);
    accept = apb_accept;
    if (apb_lead < 0) apb_lead = int'(accept - start);
  endtask

  static task measure_lead();
    longint unsigned accept;
    logic [31:0] value;
    u_h.reg_read(REG_IRQ_ENABLE, value);
    apb_lead = -1;
    timed_write(REG_IRQ_ENABLE, value, accept);
    note($sformatf("an APB write is taken %0d cycles after it starts", apb_lead));
  endtask

  // Waits for the next grant on `bank` and returns its cycle
  static task wait_grant(input int bank, input string label, output longint unsigned grant);
    int grants;
    longint unsigned start;
    grants = u_h.u_lock.grants;
    start = u_h.cycle;
    while (u_h.u_lock.grants == grants && u_h.cycle - start < 400_000) @(posedge u_h.clk);
    if (u_h.u_lock.grants == grants) fail($sformatf("%s: no lock grant", label));
    grant = u_h.u_lock.open_rec[bank].gnt_cycle;
  endtask

  // A write taken `before` cycles ahead of `target`
  static task write_at(input longint unsigned target, input int early,
                       input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                       output longint unsigned accept);
    while (u_h.cycle + 1 + longint'(apb_lead) < target - longint'(early)) @(posedge u_h.clk);
    timed_write(addr, data, accept);
  endtask

  // A migration with nothing else going on, for the time from the grant to
  // the release, which later migrations repeat exactly
  static task reference_migration(input int bank, input int way, output longint unsigned hold);
    u_h.u_lock.clear_history();
    fill_way(bank, way);
    migrate_clean(bank, way, "reference migration");
    if (u_h.u_lock.history.size() != 1) begin
      fail($sformatf("reference migration: %0d lock handshakes", u_h.u_lock.history.size()));
      hold = 0;
      return;
    end
    hold = u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].gnt_cycle;
    note($sformatf("reference migration: the lock is released %0d cycles after the grant", hold));
    u_h.u_lock.clear_history();
  endtask

  // Offline commands stop a migration in steps 1 and 2: a RUN of one tag
  // array in each, a RELOAD in the copy. The map is unchanged and every word
  // of the way kept. A RUN taken one cycle before the lock release falls in
  // the switch, which then completes.
  static task test_stop();
    int bank;
    int way;
    int id;
    int steps[3];
    bit reload[3];
    longint unsigned hold;
    longint unsigned grant;
    longint unsigned accept;
    string label;
    bank = 2;
    way = 3;
    id = dat_id(bank, way);
    u_h.u_efuse.erase_all();
    power_on("power-on");
    fill_way(bank, way);
    onl_setup('{}, ALG_MARCH_CM);
    steps = '{STATE_SPARE_TEST, STATE_COPY, STATE_COPY};
    reload = '{1'b0, 1'b0, 1'b1};
    foreach (steps[k]) begin
      label = $sformatf("%s in step %0d", reload[k] ? "RELOAD" : "RUN", steps[k] - 11);
      start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
      migrate(bank, way);
      wait_state(steps[k], 200_000, label);
      stop_traffic();
      run_range(RANGE_ONE_TAG, label, reload[k]);
      wait_migration_end(label);
      expect_log(LOG_KIND_MIGRATE_STOPPED, id, steps[k] - 11, label);
      expect_irq(1'b0, 1'b1, label);
      expect_maps(label);
      if (u_h.u_lock.open_locks() != 0) fail($sformatf("%s: the lock is still held", label));
      read_way(bank, way, label);
    end

    label = "RUN in the switch";
    measure_lead();
    reference_migration(4, 8, hold);
    expect_status(1'b0, 8, 4, "reference migration");
    u_h.reg_write(REG_RANGE, RANGE_ONE_TAG);
    u_h.reg_write(REG_STATUS, 32'(1) << ST_RUN_DONE);
    migrate(bank, way);
    wait_grant(bank, label, grant);
    write_at(grant + hold, 1, REG_CTRL, 32'(1) << CTRL_RUN, accept);
    wait_command(label);
    wait_migration_end(label);
    u_h.reg_write(REG_RANGE, RANGE_RESET);
    if (u_h.u_lock.history.size() != 1) begin
      fail($sformatf("%s: %0d lock handshakes", label, u_h.u_lock.history.size()));
    end else begin
      note($sformatf("%s: RUN taken in cycle %0d, grant %0d, release %0d", label, accept,
                     u_h.u_lock.history[0].gnt_cycle, u_h.u_lock.history[0].release_cycle));
      if (accept >= u_h.u_lock.history[0].release_cycle || accept < u_h.u_lock.history[0].gnt_cycle)
        fail($sformatf("%s: the aim missed the switch", label));
    end
    migration_done(bank, way, 0);
    expect_log(LOG_KIND_MIGRATED, id, 0, label);
    expect_irq(1'b1, 1'b0, label);
    expect_maps(label);
    read_way(bank, way, label);
    replaced_traffic(bank, way, label);
    expect_counts("stop: end");
  endtask

  // i_rst_n in the spare test, the copy and the switch. The migration ends,
  // the map comes back from the image rebuilt from the fuses, and the power-on
  // flow writes every word 0.
  static task test_reset();
    int bank;
    int way;
    longint unsigned hold;
    longint unsigned grant;
    onl_log_t none[$];
    string label;
    bank = 1;
    way = 9;
    u_h.u_efuse.erase_all();
    power_on("power-on");
    measure_lead();
    reference_migration(6, 1, hold);
    for (int k = 0; k < 3; k++) begin
      label = $sformatf("reset in step %0d", k + 1);
      fill_way(bank, way);
      onl_setup('{}, ALG_MARCH_CM);
      start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
      migrate(bank, way);
      if (k < 2) begin
        wait_state(k == 0 ? STATE_SPARE_TEST : STATE_COPY, 200_000, label);
        cycles(50);
      end else begin
        stop_traffic();
        wait_grant(bank, label, grant);
        while (u_h.cycle + 1 < grant + hold) @(posedge u_h.clk);
      end
      power_on(label, k < 2);
      stop_traffic();
      expect_logs(none, label);
      expect_maps(label);
      expect_status(1'b0, 0, 0, label);
      read_way(bank, way, label);
    end
    expect_counts("reset: end");
  endtask

  // FUSE_PROG against migrations, with a long eFuse busy (R39). Pair 0 gives
  // the time from grant to release. FUSE_PROG is taken before the command
  // on pair 1, in the copy on pair 2 and one cycle before the release on
  // pair 3. Programming never overlaps the lock, and a RELOAD right after
  // FUSE_DONE keeps the maps. A power-on without BIST finds all four.
  static longint unsigned efuse_last = 0;
  static longint unsigned efuse_first_after = 0;
  static longint unsigned efuse_mark = 0;

  static task watch_efuse();
    forever begin
      @(posedge u_h.clk);
      if (u_h.efuse_req.req === 1'b1) begin
        efuse_last = u_h.cycle;
        if (efuse_mark != 0 && efuse_first_after == 0 && u_h.cycle >= efuse_mark)
          efuse_first_after = u_h.cycle;
      end
    end
  endtask

  static task check_lock(input string label, input longint unsigned hold);
    if (u_h.u_lock.history.size() != 1) begin
      fail($sformatf("%s: %0d lock handshakes", label, u_h.u_lock.history.size()));
      return;
    end
    if (u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].gnt_cycle > hold + 8)
      fail($sformatf("%s: lock held %0d cycles from the grant, %0d without programming", label,
                     u_h.u_lock.history[0].release_cycle - u_h.u_lock.history[0].gnt_cycle, hold));
    if (u_h.u_mon.counted_ops == 0 ||
        u_h.u_lock.history[0].req_cycle < cycle_at(u_h.u_mon.first_op_at) + 10 * DAT_ROWS - 1)
      fail($sformatf("%s: lock requested in cycle %0d, in the spare test", label,
                     u_h.u_lock.history[0].req_cycle));
  endtask

  static task test_fuse();
    int banks[4];
    int ways[4];
    longint unsigned hold;
    longint unsigned grant;
    longint unsigned accept;
    longint unsigned done;
    logic [31:0] want[$];
    int first;
    string label;
    banks = '{0, 2, 5, 7};
    ways = '{3, 6, 1, 12};
    u_h.u_efuse.erase_all();
    power_on("power-on");
    u_h.u_efuse.prog_cycles = 300;
    onl_setup('{}, ALG_MARCH_CM);
    measure_lead();
    fork
      watch_efuse();
    join_none
    reference_migration(banks[0], ways[0], hold);
    read_way(banks[0], ways[0], "reference migration");

    // before the command: programming first, no lock and no spare test meanwhile
    label = "FUSE_PROG before the migration";
    fill_way(banks[1], ways[1]);
    first = used_slots();
    void'(expected_map_records(want));
    u_h.u_mon.count_start(spare_id(1));
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    expect_clean_copy(banks[1], ways[1], 1'b0, 0, label);
    migrate(banks[1], ways[1]);
    fuse_prog_wait(label, done);
    maps_programmed();
    wait_migration_end(label);
    migration_done(banks[1], ways[1], 0);
    expect_log(LOG_KIND_MIGRATED, dat_id(banks[1], ways[1]), 0, label);
    expect_irq(1'b1, 1'b0, label);
    expect_records(first, want, label);
    check_lock(label, hold);
    if (u_h.u_lock.history.size() != 0 && u_h.u_lock.history[0].req_cycle <= efuse_last)
      fail($sformatf("%s: lock requested in cycle %0d, the eFuse busy until %0d", label,
                     u_h.u_lock.history[0].req_cycle, efuse_last));
    if (cycle_at(u_h.u_mon.first_op_at) <= efuse_last)
      fail($sformatf("%s: spare test started in cycle %0d, the eFuse busy until %0d", label,
                     cycle_at(u_h.u_mon.first_op_at), efuse_last));
    expect_maps(label);
    read_way(banks[1], ways[1], label);
    u_h.u_lock.clear_history();

    // in the copy: the migration first, its map in the records
    label = "FUSE_PROG in the copy";
    fill_way(banks[2], ways[2]);
    first = used_slots();
    u_h.u_mon.count_start(spare_id(2));
    migrate(banks[2], ways[2]);
    wait_state(STATE_COPY, 200_000, label);
    efuse_first_after = 0;
    efuse_mark = u_h.cycle;
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    wait_migration_end(label);
    migration_done(banks[2], ways[2], 0);
    void'(expected_map_records(want));
    fuse_prog_wait(label, done);
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RELOAD);
    maps_programmed();
    expect_log(LOG_KIND_MIGRATED, dat_id(banks[2], ways[2]), 0, label);
    expect_records(first, want, label);
    check_lock(label, hold);
    if (u_h.u_lock.history.size() != 0 &&
        (efuse_first_after == 0 || efuse_first_after <= u_h.u_lock.history[0].release_cycle))
      fail($sformatf("%s: programming started in cycle %0d, the lock released in %0d", label,
                     efuse_first_after, u_h.u_lock.history[0].release_cycle));
    wait_command("RELOAD after FUSE_DONE");
    expect_irq(1'b1, 1'b0, label);
    expect_maps("RELOAD after FUSE_DONE");
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++)
      expect_entry(spare_id(p), img[spare_id(p)], "RELOAD after FUSE_DONE");
    for (int k = 0; k < 3; k++) begin
      read_way(banks[k], ways[k], "RELOAD after FUSE_DONE");
      replaced_traffic(banks[k], ways[k], "RELOAD after FUSE_DONE");
    end
    u_h.u_lock.clear_history();

    // one cycle before the release, in the switch
    label = "FUSE_PROG in the switch";
    fill_way(banks[3], ways[3]);
    first = used_slots();
    u_h.u_mon.count_start(spare_id(3));
    migrate(banks[3], ways[3]);
    wait_grant(banks[3], label, grant);
    efuse_first_after = 0;
    efuse_mark = grant;
    write_at(grant + hold, 1, REG_CTRL, 32'(1) << CTRL_FUSE_PROG, accept);
    wait_migration_end(label);
    migration_done(banks[3], ways[3], 0);
    void'(expected_map_records(want));
    fuse_prog_wait(label, done);
    maps_programmed();
    expect_log(LOG_KIND_MIGRATED, dat_id(banks[3], ways[3]), 0, label);
    expect_irq(1'b1, 1'b0, label);
    expect_records(first, want, label);
    check_lock(label, hold);
    if (u_h.u_lock.history.size() != 0) begin
      note($sformatf("%s: FUSE_PROG taken in cycle %0d, lock released in %0d", label, accept,
                     u_h.u_lock.history[0].release_cycle));
      if (accept >= u_h.u_lock.history[0].release_cycle) fail($sformatf("%s: aim missed", label));
      if (efuse_first_after <= u_h.u_lock.history[0].release_cycle)
        fail($sformatf("%s: programming started in cycle %0d, the lock released in %0d", label,
                       efuse_first_after, u_h.u_lock.history[0].release_cycle));
    end
    expect_maps(label);
    u_h.u_mon.count_stop();

    u_h.u_efuse.prog_cycles = 12;
    power_on("power-on from the records", 1'b0);
    expect_maps("power-on from the records");
    for (int k = 0; k < 4; k++) replaced_traffic(banks[k], ways[k], "power-on from the records");
    expect_counts("fuse: end");
  endtask

  // A slice of a replaced way tests the spare: clean first, then a hard
  // stuck-at in the spare is soft-repaired on the spare's own collar
  static task one_slice(input int id, input int alg, input string label);
    bit in_slice;
    int state;
    longint unsigned start;
    onl_setup('{id}, alg);
    start = u_h.cycle;
    do onl_state(state, in_slice);
    while (!in_slice && u_h.cycle - start < 100_000);
    if (!in_slice) fail($sformatf("%s: no slice started", label));
    onl_write(ONL_INTERVAL, HOLD_INTERVAL);
    onl_write(ONL_CTRL, 32'(alg) << CTRL_ALG_LSB);
    start = u_h.cycle;
    do begin
      cycles(32);
      onl_state(state, in_slice);
    end while ((in_slice || state != 0) && u_h.cycle - start < 600_000);
    if (in_slice || state != 0) fail($sformatf("%s: slice did not end", label));
  endtask

  static task test_after();
    int bank;
    int way;
    int id;
    int pair;
    int row;
    logic [DAT_BITS-1:0] data;
    slice_outcome_t want;
    img_entry_t after;
    onl_log_t none[$];
    string label;
    bank = 6;
    way = 10;
    id = dat_id(bank, way);
    pair = pair_of_bank(bank);
    row = 300;
    u_h.u_efuse.erase_all();
    power_on("power-on");
    fill_way(bank, way);
    onl_setup('{}, ALG_MATS_PLUS);
    migrate_clean(bank, way, "migration");

    label = "slice of the replaced way";
    fill_way(bank, way);
    u_h.u_mon.count_start(id);
    one_slice(id, ALG_MATS_PLUS, label);
    if (u_h.u_mon.counted_ops != 0)
      fail($sformatf("%s: %0d accesses at the original array", label, u_h.u_mon.counted_ops));
    u_h.u_mon.count_stop();
    expect_logs(none, label);
    read_way(bank, way, label);

    label = "soft repair on the spare's collar";
    void'(func_read(id, row, data));
    void'(cnm_fault_pkg::add_stuck_at(spare_id(pair), phys_row(img[spare_id(pair)], row), 90,
                                      data[90]));
    @(negedge u_h.clk);
    @(negedge u_h.clk);
    want = predict_slice(spare_id(pair), img[spare_id(pair)], ALG_MATS_PLUS);
    if (!want.hard || want.located != row)
      fail($sformatf("%s: model locates %0d, hard %0b", label, want.located, want.hard));
    if (!soft_repair(spare_id(pair), img[spare_id(pair)], row, after))
      fail($sformatf("%s: model finds no spare row", label));
    start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
    one_slice(id, ALG_MATS_PLUS, label);
    stop_traffic();
    expect_log(LOG_KIND_REPAIRED, id, row, label);
    expect_irq(1'b1, 1'b0, label);
    img[spare_id(pair)] = after;
    expect_entry(spare_id(pair), after, label);
    expect_entry(id, img[id], label);
    expect_maps(label);
    read_way(bank, way, label);
    post_write(bank, way, row, random_word());
    post_read(bank, way, row);
    u_h.u_cache.wait_idle();

    label = "slice after the repair";
    one_slice(id, ALG_MATS_PLUS, label);
    expect_logs(none, label);
    read_way(bank, way, label);
    expect_counts("after: end");
  endtask

endclass
