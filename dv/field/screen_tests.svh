// Low-voltage retention screens in the field build, against the reference model

class screen_field_tests;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned RAMP = 20;
  localparam int unsigned WEAK = 50;  // low cycles that flip a weak cell
  localparam int unsigned STRONG = 100_000;  // never reached by a test pause

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  // Handshake and array access, cycle by cycle: cycle k is the one after
  // rising edge k, and an access taken at edge k was presented in cycle k - 1
  static bit monitor_on = 1'b0;
  static longint unsigned now_cycle;
  static longint unsigned req_rise[$];
  static longint unsigned req_fall[$];
  static longint unsigned ack_rise[$];
  static longint unsigned ack_fall[$];
  static longint unsigned access_cycles[$];

  static task monitor_start();
    req_rise.delete();
    req_fall.delete();
    ack_rise.delete();
    ack_fall.delete();
    access_cycles.delete();
    now_cycle = 0;
    monitor_on = 1'b1;
    fork
      begin
        logic req;
        logic ack;
        realtime seen;
        req = 1'b0;
        ack = 1'b0;
        seen = cnm_fault_pkg::last_access_time;
        while (monitor_on) begin
          @(posedge u_h.clk);
          now_cycle++;
          #0.5ns;
          if (cnm_fault_pkg::last_access_time != seen) begin
            seen = cnm_fault_pkg::last_access_time;
            access_cycles.push_back(now_cycle - 1);
          end
          if (u_h.ret_req !== req) begin
            req = u_h.ret_req;
            if (req) req_rise.push_back(now_cycle);
            else req_fall.push_back(now_cycle);
          end
          if (u_h.ret_ack !== ack) begin
            ack = u_h.ret_ack;
            if (ack) ack_rise.push_back(now_cycle);
            else ack_fall.push_back(now_cycle);
          end
        end
      end
    join_none
  endtask

  // The monitor must see the flag low before the next start sets it again,
  // or two of them count every cycle
  static task monitor_stop();
    repeat (2) @(posedge u_h.clk);
    monitor_on = 1'b0;
    repeat (2) @(posedge u_h.clk);
  endtask

  // Supply model settings: short ramps, so that a pause of a few hundred
  // cycles reaches the low level
  static task supply_setup(input int unsigned ramp);
    u_h.u_pm.ramp_cycles = ramp;
    u_h.u_pm.ack_rise_delay = 8;
    u_h.u_pm.ack_fall_delay = 4;
  endtask

  // One RUN with the run's settings, and the reference model's prediction
  static task screen(input int ids[$], input int alg, input int budget, input int first,
                     input int last, input logic [31:0] pause, input int level,
                     input march_elem_t table_elems[MAX_ELEMS], input int table_len,
                     input string label);
    logic [31:0] data;
    longint unsigned start;
    longint unsigned low;
    int range_ids[$];

    low = ret_pause_cycles(pause) > RAMP ? ret_pause_cycles(pause) - RAMP : 0;
    set_screen(is_screen(alg, table_elems, table_len), 1'b1, level, ret_pause_cycles(pause), low);
    for (int id = first; id <= last; id++) range_ids.push_back(id);
    cnm_fault_pkg::commit();
    foreach (range_ids[i]) begin
      if (cnm_fault_pkg::faults[range_ids[i]].size() == 0) begin
        tested[range_ids[i]] = 1;
        continue;
      end
      predict_array(range_ids[i], cnm_fault_pkg::cells[range_ids[i]], alg, NUM_BG'(1), 1'b0,
                    table_elems, table_len);
      if (ra_min_cost(range_ids[i], img_start[range_ids[i]]) < 0) u_h.judged[range_ids[i]] = 1'b0;
    end
    allocate_spares(first, last);
    func_forget(0, NUM_ALL_ARRAYS - 1);

    for (int e = 0; e < table_len; e++) u_h.apb_write(REG_ELEM0 + REG_ADDR_W'(e), 32'(table_elems[e]));
    u_h.apb_write(REG_ALGO, 32'(alg | (table_len << ALGO_NUM_ELEMS_LSB)));
    u_h.apb_write(REG_BGSEL, 32'h1);
    u_h.apb_write(REG_BUDGET, 32'(budget));
    u_h.apb_write(REG_RANGE, 32'((last << 8) | first));
    u_h.apb_write(REG_RET_PAUSE, pause);
    u_h.apb_write(REG_RET_LEVEL, 32'(level));
    u_h.apb_write(REG_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_CTRL, 32'h1 << CTRL_RUN);
    start = u_h.cycle;
    do begin
      repeat (200) @(posedge u_h.clk);
      u_h.apb_read(REG_STATUS, data);
    end while (!data[ST_RUN_DONE] && u_h.cycle - start < 3_000_000);
    if (!data[ST_RUN_DONE] || data[ST_CMD_ERR] || data[ST_RET_ERR])
      fail($sformatf("%s: STATUS %08h at the end of the run", label, data));
    if (data[ST_UNREPAIRABLE] != spare_field_tests::any_unrepairable())
      fail($sformatf("%s: STATUS.UNREPAIRABLE %0d", label, data[ST_UNREPAIRABLE]));
    if (data[ST_IN_USE_UNREP] != in_use_unrepairable())
      fail($sformatf("%s: STATUS.IN_USE_UNREP %0d", label, data[ST_IN_USE_UNREP]));
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_RUN_DONE] || data[IRQ_RET_ERR])
      fail($sformatf("%s: IRQ_STATUS %08h at the end of the run", label, data));
    u_h.apb_read(REG_RET_STATUS, data);
    if (data[18:16] != 3'b000)
      fail($sformatf("%s: RET_STATUS %08h, the supply is not nominal after the run", label, data));
    note($sformatf("%s: run took about %0d cycles", label, u_h.cycle - start));
    u_h.check_arrays(ids, label);
    spare_field_tests::check_maps(label);
    carry_retires();
    set_screen(1'b0, 1'b1, 0, 0, 0);
    check_supply(label);
  endtask

  static function void check_supply(input string label);
    if (cnm_fault_pkg::off_nominal_accesses != 0)
      fail($sformatf("%s: %0d array accesses while the supply was not nominal", label,
                     cnm_fault_pkg::off_nominal_accesses));
  endfunction

  static function void no_table(output march_elem_t elems[MAX_ELEMS]);
    foreach (elems[e]) elems[e] = '0;
  endfunction

  // Weak cells over the arrays and their spares, both polarities, levels 1
  // and 2, and one cell too strong for any pause
  static function void place_weak(input int first, input int last, output int ids[$]);
    int cells[$][6] = '{
        '{124, 7, 3, 0, 1, STRONG},
        '{125, 40, 7, 0, 1, WEAK},
        '{126, 514, 30, 1, 1, WEAK},
        '{127, 100, 128, 0, 2, WEAK},
        '{178, 300, 64, 1, 1, WEAK},
        '{140, 10, 50, 0, 2, WEAK},
        '{150, 60, 104, 1, 1, WEAK},
        '{170, 130, 20, 1, 1, WEAK},
        '{171, 12, 33, 0, 2, WEAK},
        '{9, 200, 90, 1, 2, WEAK},
        '{64, 513, 128, 0, 1, WEAK}};
    ids.delete();
    foreach (cells[i]) begin
      if (cells[i][0] < first || cells[i][0] > last) continue;
      void'(cnm_fault_pkg::add_lv_retention(cells[i][0], cells[i][1], cells[i][2], 1'(cells[i][3]),
                                            cells[i][4], cells[i][5]));
      ids.push_back(cells[i][0]);
    end
  endfunction

  // ALGO 4 over a range at budgets 16 and 32, levels 1 and 2
  static task test_algo4();
    int first;
    int last;
    int ids[$];
    int budgets[2] = '{16, 32};
    march_elem_t none[MAX_ELEMS];
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("LAST=%d", last)) last = NUM_ALL_ARRAYS - 1;
    no_table(none);
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.power_on(1'b0, "screen power-on");
    supply_setup(RAMP);
    place_weak(first, last, ids);
    foreach (budgets[b]) begin
      for (int level = 1; level <= 2; level++) begin
        screen(ids, ALG_RETENTION, budgets[b], first, last, 32'd300, level, none, 0,
               $sformatf("ALGO 4, budget %0d, level %0d", budgets[b], level));
      end
    end
  endtask

  // Program the candidates of a screen and power on without BIST
  static task program_and_reload(input int ids[$], input string label);
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    int count;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) images[id] = img_start[id];
    u_h.read_entries(ids, results, images);
    count = program_records(images, expected);
    program_map_records(img_map, expected, count);
    note($sformatf("%s: expecting %0d fuse records", label, count));
    u_h.apb_write(REG_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    for (int n = 0; n < 400; n++) begin
      u_h.apb_read(REG_STATUS, data);
      if (data[ST_FUSE_DONE]) break;
    end
    if (!data[ST_FUSE_DONE] || data[ST_FUSE_ERR] || data[ST_FUSE_FULL])
      fail($sformatf("%s: STATUS %08h after FUSE_PROG", label, data));
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf("%s: fuse slot %0d holds %08h, expected %08h", label, s,
                       u_h.u_efuse.peek(s), expected[s]));
    if (u_h.u_efuse.peek(count) !== '0) fail($sformatf("%s: a record beyond the expected ones", label));
    u_h.power_on(1'b0, $sformatf("%s, power-on from the fuses", label));
    spare_field_tests::check_pass(ids, 1'b0, $sformatf("%s, power-on from the fuses", label));
    u_h.u_cache.random_traffic(seed, 600, 8'b0011_0011, 64);
    if (u_h.read_errors != 0) fail($sformatf("%s: %0d read errors", label, u_h.read_errors));
  endtask

  // A weak cell in both runs is a fuse candidate that a power-on applies; one
  // in the first run only is a transient
  static task test_hard_transient();
    int ids[$];
    march_elem_t none[MAX_ELEMS];
    no_table(none);
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.power_on(1'b0, "hard and transient");
    supply_setup(RAMP);
    void'(cnm_fault_pkg::add_lv_retention(40, 77, 12, 1'b1, 1, WEAK));
    void'(cnm_fault_pkg::add_lv_retention(41, 300, 99, 1'b0, 1, WEAK, 1'b1));
    ids = '{40, 41};
    screen(ids, ALG_RETENTION, 16, 32, 63, 32'd300, 1, none, 0, "hard and transient");
    if (!retested[40] || !retested[41]) fail("model: arrays 40 and 41 are not retested");
    program_and_reload(ids, "hard and transient");
  endtask

  // R44: a weak cell in unused spare row 3 of array 40 is retired with its
  // column, and the next power-on gives a new fault another spare
  static task test_r44();
    int ids[$];
    march_elem_t none[MAX_ELEMS];
    no_table(none);
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.power_on(1'b0, "R44");
    supply_setup(RAMP);
    void'(cnm_fault_pkg::add_lv_retention(40, DAT_ROWS + 3, 9, 1'b0, 1, WEAK));
    ids = '{40};
    screen(ids, ALG_RETENTION, 16, 40, 40, 32'd300, 1, none, 0, "R44 screen");
    if (!retested[40] || retire_col[40][3] != 9) fail("model: spare row 3 of array 40 is not retired with column 9");
    program_and_reload(ids, "R44");
    if (!img_start[40].retired[3] || retired_keep[40][3] != 9)
      fail("model: the retire record of spare row 3 was not loaded");

    // New faults at nominal: spare row 3 tests clean and must stay unused.
    // Five rows in five columns other than 9 need the spare I/O and four
    // spare rows, one more than the array has left.
    cnm_fault_pkg::clear_all_faults();
    for (int row = 70; row < 75; row++)
      void'(cnm_fault_pkg::add_stuck_at(40, row, 20 * (row - 69), 1'b1));
    u_h.power_on(1'b1, "R44 power-on with BIST");
    spare_field_tests::check_pass(ids, 1'b1, "R44 power-on with BIST");
    if (!kept_unrepairable(40)) fail("model: array 40 is repairable with its retired spare row");
    check_supply("R44");
  endtask

  // Weak cells in six rows and six columns of array 66, one more than its
  // spare rows and spare I/O cover: the pair's spare array takes the way as
  // a fuse candidate
  static task test_beyond();
    int ids[$];
    march_elem_t none[MAX_ELEMS];
    no_table(none);
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.power_on(1'b0, "beyond the spares");
    supply_setup(RAMP);
    for (int row = 0; row < 6; row++)
      void'(cnm_fault_pkg::add_lv_retention(66, 100 + row, 10 + 20 * row, 1'(row % 2), 1, WEAK));
    ids = '{66};
    screen(ids, ALG_RETENTION, 16, 64, 67, 32'd300, 1, none, 0, "beyond the spares, range");
    screen(ids, ALG_RETENTION, 16, 0, NUM_ALL_ARRAYS - 1, 32'd300, 1, none, 0,
           "beyond the spares, every array");
    if (!is_replaced(66) || !img_map[2].cand) fail("model: spare 178 does not take array 66");
    program_and_reload(ids, "beyond the spares");
  endtask

  // Table algorithms with a low-voltage pause first and last, RET_PAUSE 0
  // and 1: every pause is one excursion and weak cells that need time hold
  static task test_table();
    int ids[$];
    march_elem_t elems[MAX_ELEMS];
    int len;
    longint unsigned excursions_before;
    no_table(elems);
    elems[0] = lv_pause();
    elems[1] = elem(1, DIR_UP, OP_W0);
    elems[2] = lv_pause();
    elems[3] = elem(2, DIR_UP, OP_R0, OP_W1);
    elems[4] = lv_pause();
    elems[5] = lv_pause();
    elems[6] = elem(1, DIR_DOWN, OP_R1);
    elems[7] = lv_pause();
    len = 8;
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.power_on(1'b0, "table");
    supply_setup(RAMP);
    void'(cnm_fault_pkg::add_lv_retention(160, 5, 5, 1'b0, 0, WEAK));
    ids = '{160};
    for (int pause = 0; pause < 2; pause++) begin
      excursions_before = cnm_fault_pkg::excursions;
      screen(ids, ALG_TABLE, 16, 160, 175, 32'(pause), 3, elems, len,
             $sformatf("table, RET_PAUSE %0d", pause));
      if (cnm_fault_pkg::excursions - excursions_before != 5)
        fail($sformatf("table, RET_PAUSE %0d: %0d supply excursions, expected 5", pause,
                       cnm_fault_pkg::excursions - excursions_before));
    end

    // A longer pause at the end of a session finds nothing, one at its start
    // only meets words that are written afterwards
    screen(ids, ALG_TABLE, 16, 160, 175, 32'd300, 3, elems, len, "table, RET_PAUSE 300");
  endtask

  // Per-pause overhead and the screen length at budget 16 over every array
  static task test_overhead();
    int ids[$];
    march_elem_t none[MAX_ELEMS];
    march_elem_t plain[MAX_ELEMS];
    longint unsigned pause;
    longint plain_span;
    longint screen_span;
    longint delays;
    longint gaps;
    int next;
    no_table(none);
    no_table(plain);
    plain[0] = elem(1, DIR_UP, OP_W0);
    plain[1] = elem(2, DIR_UP, OP_R0, OP_W1);
    plain[2] = elem(1, DIR_UP, OP_R1);
    pause = 120;
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.power_on(1'b0, "overhead");
    supply_setup(RAMP);

    monitor_start();
    screen(ids, ALG_TABLE, 16, 0, NUM_ALL_ARRAYS - 1, 32'(pause), 1, plain, 3, "plain walk");
    monitor_stop();
    plain_span = longint'(access_cycles[$] - access_cycles[0]) + 1;

    monitor_start();
    screen(ids, ALG_RETENTION, 16, 0, NUM_ALL_ARRAYS - 1, 32'(pause), 1, none, 0, "screen");
    monitor_stop();
    screen_span = longint'(access_cycles[$] - access_cycles[0]) + 1;

    if (req_rise.size() != 24 || req_fall.size() != 24 || ack_rise.size() != 24 ||
        ack_fall.size() != 24) begin
      fail($sformatf("%0d requests and %0d acknowledges, expected 24 pauses", req_rise.size(),
                     ack_rise.size()));
      return;
    end

    // Each pause from the last access before it to the first after it
    delays = 0;
    next = 0;
    foreach (req_rise[p]) begin
      longint unsigned a;
      longint unsigned b;
      longint r;
      longint d;
      while (next < access_cycles.size() && access_cycles[next] < req_rise[p]) next++;
      a = access_cycles[next-1];
      b = access_cycles[next];
      r = longint'(ack_rise[p]) + 2 - longint'(req_rise[p]);
      d = longint'(ack_fall[p]) + 2 - longint'(req_fall[p]);
      delays += r + d;
      if (req_rise[p] != a + 5) fail($sformatf("pause %0d: request in A + %0d", p, req_rise[p] - a));
      if (req_fall[p] != ack_rise[p] + 3 + pause)
        fail($sformatf("pause %0d: request falls in K + %0d", p, req_fall[p] - ack_rise[p]));
      if (b != ack_fall[p] + 5) fail($sformatf("pause %0d: next access in F + %0d", p, b - ack_fall[p]));
      if (longint'(b - a) != 1 + longint'(pause) + r + d + 8)
        fail($sformatf("pause %0d: %0d cycles from A to the next access, expected %0d", p, b - a,
                       1 + pause + r + d + 8));
    end
    gaps = 24 * (longint'(pause) + 8) + delays;
    if (plain_span != 0 && screen_span - plain_span != gaps)
      fail($sformatf("screen of %0d cycles, %0d more than the plain walk, expected %0d",
                     screen_span, screen_span - plain_span, gaps));
    else note($sformatf("screen of %0d cycles, %0d more than the plain walk", screen_span,
                        screen_span - plain_span));
  endtask

  static task run(input string name);
    cnm_fault_pkg::supply_reset_counts();
    case (name)
      "field_screen_algo4": test_algo4();
      "field_screen_hard": test_hard_transient();
      "field_screen_r44": test_r44();
      "field_screen_beyond": test_beyond();
      "field_screen_table": test_table();
      "field_screen_overhead": test_overhead();
      default: fail($sformatf("unknown test %s", name));
    endcase
    check_supply(name);
  endtask

endclass
