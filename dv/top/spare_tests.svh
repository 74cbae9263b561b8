// Shared spare arrays in the factory build: allocation, maps, fuses and routing
class spare_tests;

  localparam int unsigned RUN_POLLS = 4000;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // Faults that make a data array unrepairable. March C- writes every row
  // five times a run, so a window of [6, 11) row writes is the retest only
  // and [0, 6) the first run only.
  static task retest_only_unrepairable(input int id);
    // a hard cell gives the first run an allocation, so the array is retested
    void'(cnm_fault_pkg::add_stuck_at(id, 5, 3, 1'b1));
    for (int row = 100; row < 106; row++) begin
      void'(cnm_fault_pkg::add_windowed_stuck_at(id, row, 20, 1'b1, 6, 11));
      void'(cnm_fault_pkg::add_windowed_stuck_at(id, row, 90, 1'b0, 6, 11));
    end
  endtask

  static task first_only_unrepairable(input int id);
    for (int row = 200; row < 206; row++) begin
      void'(cnm_fault_pkg::add_windowed_stuck_at(id, row, 30, 1'b1, 0, 6));
      void'(cnm_fault_pkg::add_windowed_stuck_at(id, row, 31, 1'b0, 0, 6));
    end
  endtask

  // Status after a RUN, from the model
  static task check_status_after_run(input string label);
    logic [31:0] data;
    logic [31:0] expected;
    expected = '0;
    expected[ST_FUNC_READY] = 1'b1;
    expected[ST_POWERON_DONE] = 1'b1;
    expected[ST_RUN_DONE] = 1'b1;
    expected[ST_UNREPAIRABLE] = top_tests::any_unrepairable();
    expected[ST_IN_USE_UNREP] = in_use_unrepairable();
    expected[ST_TRANSIENT] = any_kept_only_map() && !top_tests::may_be_transient();
    top_tests::reg_read(REG_STATUS, data);
    top_tests::mask_transient(data);
    if (data !== expected) fail($sformatf("%s: STATUS %08h, expected %08h", label, data, expected));
    top_tests::check_maps(label);
    top_tests::reg_write(REG_STATUS, 32'hFFFF_FFFF);
  endtask

  // RUN of arrays first to last, its sessions seen at the macros and its
  // results against the model
  static task run_range(input int first, input int last, input int budget, input int alg,
                        input string label, input bit [NUM_BG-1:0] bgsel = NUM_BG'(1));
    march_elem_t none[MAX_ELEMS];
    logic [31:0] data;
    int polls;
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    top_tests::reg_write(REG_BUDGET, 32'(budget));
    top_tests::reg_write(REG_ALGO, 32'(alg));
    top_tests::reg_write(REG_BGSEL, 32'(bgsel));
    top_tests::reg_write(REG_RANGE, 32'(last << RANGE_LAST_LSB | first << RANGE_FIRST_LSB));
    top_tests::reg_write(REG_STATUS, 32'hFFFF_FFFF);
    top_tests::run_first = first;
    top_tests::run_last = last;
    top_tests::set_session_params(first, last, budget, alg, bgsel, 1'b0, none, 0);
    top_tests::model_run();

    cnm_fault_pkg::activity_start();
    u_h.offline_active = 1;
    top_tests::reg_write(REG_CTRL, 32'h1 << CTRL_RUN);
    polls = 0;
    do begin
      top_tests::reg_read(REG_STATUS, data);
      polls++;
    end while (!data[ST_RUN_DONE] && polls < RUN_POLLS);
    if (!data[ST_RUN_DONE]) fail($sformatf("%s: RUN_DONE not set", label));
    repeat (4) @(posedge u_h.clk);
    cnm_fault_pkg::activity_stop($realtime);
    u_h.offline_active = 0;
    top_tests::check_session_log(label);
    check_lanes(label);
    check_status_after_run(label);
  endtask

  // No session seen at the macros holds two arrays of one lane or two types
  static function void check_lanes(input string label);
    bit used[NUM_LANES];
    int kind;
    foreach (cnm_fault_pkg::activity[i]) begin
      foreach (used[l]) used[l] = 0;
      kind = -1;
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
        if (!cnm_fault_pkg::activity[i].ids[id]) continue;
        if (used[lane_of(id)])
          fail($sformatf("%s: session %s holds two arrays of lane %0d", label,
                         set_string(cnm_fault_pkg::activity[i].ids), lane_of(id)));
        used[lane_of(id)] = 1;
        if (kind >= 0 && kind != kind_of(id))
          fail($sformatf("%s: session %s mixes types", label,
                         set_string(cnm_fault_pkg::activity[i].ids)));
        kind = kind_of(id);
      end
    end
  endfunction

  // Routing at the macro pins. A write and a read of (bank, way, row) must
  // reach the array that serves the way, on the physical row its repair
  // gives, and never the macros of a replaced array. The physical row comes
  // from the serving array's image entry as the design holds it.
  static task check_routing(input int bank, input int way, input int row, input string label);
    int id;
    int served;
    int phys_row;
    int writes_seen;
    int reads_seen;
    int list[$];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    logic [DAT_BITS-1:0] data;
    id = dat_id(bank, way);
    served = serving_id(id);
    list = '{served};
    top_tests::read_array_list(list, results, images);
    phys_row = row;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (images[served].spare[s].valid && !images[served].retired[s] &&
          int'(images[served].spare[s].row) == row)
        phys_row = DAT_ROWS + s;
    data = top_tests::random_word();
    obs_q.delete();
    pins_on = 1'b1;
    @(negedge u_h.clk);
    mon_mode = MON_FUNC;
    top_tests::post_access(PORT_DAT, bank, 1'b1, way, row, data);
    top_tests::post_access(PORT_DAT, bank, 1'b0, way, row, '0);
    top_tests::drain_ports();
    repeat (3) @(posedge u_h.clk);
    @(negedge u_h.clk);
    mon_mode = MON_OFF;
    pins_on = 1'b0;
    writes_seen = 0;
    reads_seen = 0;
    foreach (obs_q[i]) begin
      if (obs_q[i].id == id && served != id)
        fail($sformatf("%s: replaced array %0d accessed at row %0d", label, id, obs_q[i].row));
      else if (obs_q[i].id == served && obs_q[i].row == phys_row && obs_q[i].write) writes_seen++;
      else if (obs_q[i].id == served && obs_q[i].row == phys_row) reads_seen++;
      else if (obs_q[i].write)
        fail($sformatf("%s: access to bank %0d way %0d row %0d wrote array %0d row %0d", label,
                       bank, way, row, obs_q[i].id, obs_q[i].row));
    end
    if (writes_seen != 1 || reads_seen == 0)
      fail($sformatf("%s: bank %0d way %0d row %0d: %0d writes and %0d reads at array %0d row %0d",
                     label, bank, way, row, writes_seen, reads_seen, served, phys_row));
    else
      $display("%s: bank %0d way %0d row %0d served by array %0d row %0d", label, bank, way, row,
               served, phys_row);
    obs_q.delete();
  endtask

  // Routing of a replaced way and of the same way in the pair's other bank
  static task check_pair_routing(input int id, input string label);
    int bank;
    bank = id / NUM_WAYS;
    check_routing(bank, id % NUM_WAYS, 77, label);
    check_routing(bank ^ 1, id % NUM_WAYS, 77, label);
  endtask

  // Every spare, every listed array, the maps and traffic on the listed ways
  static task check_pass(input int ids[$], input string label);
    top_tests::check_array_list(ids, label);
    top_tests::check_arrays(SPARE_ID_BASE, NUM_ALL_ARRAYS - 1, label);
    top_tests::traffic_on(ids);
    top_tests::report_traffic(label);
  endtask

  static task fuse_program(input int ids[$], input string label);
    int count;
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    top_tests::read_array_list(ids, results, images);
    count = program_records(images, expected);
    program_map_records(img_map, expected, count);
    $display("%s: expecting %0d fuse records", label, count);
    top_tests::reg_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    top_tests::wait_status(ST_FUSE_DONE, 1'b1, 400, label);
    top_tests::reg_read(REG_STATUS, data);
    if (data[ST_FUSE_BUSY] || data[ST_FUSE_ERR] || data[ST_FUSE_FULL] || data[ST_CMD_ERR])
      fail($sformatf("%s: STATUS %08h after FUSE_PROG", label, data));
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_FUSE_DONE);
    top_tests::reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != fuse_used + count)
      fail($sformatf("%s: FUSE %08h, expected %0d slots used", label, data, fuse_used + count));
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(7'(fuse_used + s)), expected[s]))
        fail($sformatf("%s: fuse slot %0d holds %08h, expected %08h", label, fuse_used + s,
                       u_h.u_efuse.peek(7'(fuse_used + s)), expected[s]));
    maps_programmed();
    top_tests::check_maps({label, " after programming"});
  endtask

  // Power-on with BIST: id 10 with a dead macro takes spare 176 as a fuse
  // candidate, id 40 unrepairable in its retest only takes 177 without one
  // and is transient, id 70 unrepairable in its first run only needs no
  // spare, and of ids 100 and 120, both hard, the lower takes 179 while 120
  // stays unrepairable in use
  static task test_needs();
    int ids[$];
    logic [31:0] data;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    void'(cnm_fault_pkg::add_dead_macro(10, 0));
    retest_only_unrepairable(40);
    first_only_unrepairable(70);
    void'(cnm_fault_pkg::add_block(100, 300, 6, 64, 2, 1'b1));
    void'(cnm_fault_pkg::add_dead_macro(120, 1, 1'b0, 1'b1));
    ids = '{10, 40, 70, 100, 120};
    top_tests::power_on(1'b1, "needs");
    top_tests::check_status_after_power_on(1'b1, "needs");
    if (!is_replaced(10) || !img_map[0].cand || !is_replaced(40) || img_map[1].cand ||
        img_map[2].map.valid || !is_replaced(100) || is_replaced(120))
      fail("model: maps are not the ones the test is built for");
    check_pass(ids, "needs");
    top_tests::read_array_list(ids, results, images);
    if (!results[40].transient || !results[40].replaced || results[40].spare != 2'd1)
      fail($sformatf("kept-only need: result %08h", results[40]));
    // an unrepairable first run is compared with nothing, and the clean
    // retest keeps no allocation
    if (results[70].unrepairable || results[70].replaced || results[70].repaired)
      fail($sformatf("first-run-only need: result %08h", results[70]));
    top_tests::reg_read(REG_STATUS, data);
    if (!data[ST_IN_USE_UNREP]) fail($sformatf("STATUS %08h without IN_USE_UNREP", data));
    check_pair_routing(10, "needs");
    check_pair_routing(40, "needs");
    check_routing(6, 4, 301, "needs");
  endtask

  // Id 33 unrepairable in its retest only and id 57 of the same pair with a
  // dead macro: 57 takes spare 177 as a fuse candidate. After FUSE_PROG a
  // power-on without BIST finds the map, and way 9 of bank 3 reaches spare
  // 177 while way 9 of bank 2 stays on its own array.
  static task test_r38();
    int ids[$];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    retest_only_unrepairable(33);
    void'(cnm_fault_pkg::add_dead_macro(57, 0));
    ids = '{33, 57};
    top_tests::power_on(1'b1, "R38");
    top_tests::check_status_after_power_on(1'b1, "R38");
    if (!is_replaced(57) || is_replaced(33) || !img_map[1].cand)
      fail("model: spare 177 does not go to array 57 as a candidate");
    check_pass(ids, "R38");
    check_pair_routing(57, "R38");
    fuse_program(ids, "R38");

    cnm_fault_pkg::clear_faults(33);
    top_tests::power_on(1'b0, "R38 fuses without BIST");
    top_tests::check_status_after_power_on(1'b0, "R38 fuses without BIST");
    if (!is_replaced(57) || !img_map[1].fused || img_map[1].cand)
      fail("model: the fused map of spare 177 was not loaded");
    check_pass(ids, "R38 fuses without BIST");
    check_pair_routing(57, "R38 fuses without BIST");
  endtask

  // Spare 178 with cells that its own spare rows repair takes id 64 with a
  // dead macro. Spare 179 with a cluster cannot be repaired, so id 120 with
  // a dead macro stays unrepairable in use. Traffic to 64 uses the spare's
  // repaired rows.
  static task test_spare_repair();
    int ids[$];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    void'(cnm_fault_pkg::add_stuck_at(178, 77, 5, 1'b1));
    void'(cnm_fault_pkg::add_stuck_at(178, 77, 99, 1'b0));
    void'(cnm_fault_pkg::add_stuck_at(178, 300, 17, 1'b0));
    void'(cnm_fault_pkg::add_block(179, 10, 8, 0, 4, 1'b0));
    void'(cnm_fault_pkg::add_dead_macro(64, 2, 1'b1));
    void'(cnm_fault_pkg::add_dead_macro(64, 0));
    void'(cnm_fault_pkg::add_dead_macro(120, 1));
    ids = '{64, 120, 178, 179};
    top_tests::power_on(1'b1, "spare repair");
    top_tests::check_status_after_power_on(1'b1, "spare repair");
    if (!is_replaced(64) || is_replaced(120) || !in_use_unrepairable())
      fail("model: maps are not the ones the test is built for");
    check_pass(ids, "spare repair");
    check_pair_routing(64, "spare repair");
  endtask

  // Preset records: a later map for spare 176 wins, a bad mark clears the
  // map of 177, a map after the bad mark of 178 maps it again, a kind-0
  // record naming another pair's array is bad, and a row map of spare 179
  // is applied. A power-on with BIST keeps the fused maps whatever the
  // replaced arrays do, and array 40 finds spare 177 bad.
  static task test_fuse_records();
    int ids[$];
    logic [31:0] data;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    top_tests::preset_record(0, FREC_MAP, 5, 0, 0);
    top_tests::preset_record(1, FREC_MAP, 20, 0, 0);
    u_h.u_efuse.preset(2, map_record(1, 40));
    u_h.u_efuse.preset(3, bad_record(1));
    u_h.u_efuse.preset(4, bad_record(2));
    u_h.u_efuse.preset(5, map_record(2, 80));
    u_h.u_efuse.preset(6, map_record(3, 30));
    top_tests::preset_record(7, FREC_ROW, 179, 2, 311);
    void'(cnm_fault_pkg::add_stuck_at(179, 311, 8, 1'b1));
    ids = '{5, 20, 40, 80, 179};

    top_tests::power_on(1'b0, "preset maps without BIST");
    top_tests::check_status_after_power_on(1'b0, "preset maps without BIST");
    if (!is_replaced(20) || is_replaced(5) || !img_map[1].bad || !is_replaced(80) ||
        img_map[3].map.valid || fuse_bad != 1)
      fail("model: preset records do not give the maps the test is built for");
    top_tests::check_array_list(ids, "preset maps without BIST");
    top_tests::traffic_on(ids);
    check_pair_routing(20, "preset maps");
    check_routing(0, 5, 9, "preset maps");
    check_routing(2, 8, 9, "preset maps");
    check_pair_routing(80, "preset maps");

    void'(cnm_fault_pkg::add_dead_macro(20, 1));
    void'(cnm_fault_pkg::add_dead_macro(40, 0));
    top_tests::power_on(1'b1, "preset maps with BIST");
    top_tests::check_status_after_power_on(1'b1, "preset maps with BIST");
    check_pass(ids, "preset maps with BIST");
    top_tests::reg_read(REG_STATUS, data);
    if (!data[ST_IN_USE_UNREP]) fail($sformatf("STATUS %08h: array 40 unrepairable in use", data));
    check_pair_routing(20, "preset maps with BIST");
  endtask

  // A RUN over the spares only, from a power-on without BIST with spare 178
  // fused to id 64. Spare 177 has a repairable cell and 178 a cluster, so
  // its map stays and the way it serves is unrepairable in use.
  static task test_range_spares();
    int ids[$];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    u_h.u_efuse.preset(0, map_record(2, 64));
    top_tests::power_on(1'b0, "spares only");
    top_tests::check_status_after_power_on(1'b0, "spares only");
    void'(cnm_fault_pkg::add_stuck_at(177, 12, 40, 1'b0));
    void'(cnm_fault_pkg::add_block(178, 60, 5, 10, 2, 1'b1));
    ids = '{64, 177, 178};
    run_range(SPARE_ID_BASE, NUM_ALL_ARRAYS - 1, 16, ALG_MATS_PLUS, "RANGE 176 to 179");
    if (!is_replaced(64) || !in_use_unrepairable())
      fail("model: the fused map of 178 did not stay over its unrepairable result");
    top_tests::check_arrays(0, 0, "RANGE 176 to 179");
    top_tests::check_array_list(ids, "RANGE 176 to 179");
    top_tests::check_arrays(SPARE_ID_BASE, NUM_ALL_ARRAYS - 1, "RANGE 176 to 179");
    check_pair_routing(64, "RANGE 176 to 179");

    // The spares are 129 bits wide like data arrays, so they run all nine
    // intra-word backgrounds (codes 4 to 12), which the session lengths show
    run_range(SPARE_ID_BASE, NUM_ALL_ARRAYS - 1, 16, ALG_MATS_PLUS, "spares on every background",
              NUM_BG'(13'h1FFF));
    top_tests::check_arrays(SPARE_ID_BASE, NUM_ALL_ARRAYS - 1, "spares on every background");
  endtask

  // R36: RUNs of MATS+ at budgets 12, 20, 24, 28 and 30 over ids 0 to 179
  // and at 16 over 4 to 179 find a stuck-at-0 in id 108 (bank 6 way 12,
  // lane 24) and a stuck-at-1 in spare 179 (lane 24) each time. +SHORT runs
  // the first and the last of these RUNs only.
  static task test_r36();
    int budgets[6];
    int ids[$];
    bit short_run;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    short_run = $test$plusargs("SHORT");
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    top_tests::power_on(1'b0, "R36");
    void'(cnm_fault_pkg::add_stuck_at(108, 40, 7, 1'b0));
    void'(cnm_fault_pkg::add_stuck_at(179, 41, 7, 1'b1));
    ids = '{108, 179};
    if (lane_of(108) != lane_of(179)) fail("model: ids 108 and 179 are not on one lane");
    budgets = '{12, 20, 24, 28, 30, 16};
    foreach (budgets[i]) begin
      string label;
      int first;
      if (short_run && i != 0 && i != $size(budgets) - 1) continue;
      first = (budgets[i] == 16) ? 4 : 0;
      label = $sformatf("R36 budget %0d over %0d to 179", budgets[i], first);
      run_range(first, NUM_ALL_ARRAYS - 1, budgets[i], ALG_MATS_PLUS, label);
      top_tests::check_array_list(ids, label);
      top_tests::read_array_list(ids, results, images);
      foreach (ids[k])
        if (!results[ids[k]].failed || results[ids[k]].rows_used != 1)
          fail($sformatf("%s: array %0d result %08h, its stuck-at not found", label, ids[k],
                         results[ids[k]]));
    end
    top_tests::traffic_on(ids);
    top_tests::report_traffic("R36");
  endtask

  // A data array of each pair made unrepairable in both runs: a dead macro,
  // or, with `beyond` set, rows that each fail at two columns, more than
  // four spare rows and one spare I/O can cover
  static function void unrepairable_per_pair(input bit beyond, output int ids[$]);
    int id;
    int rows;
    int row;
    int column;
    ids.delete();
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      id = 2 * p * NUM_WAYS + $urandom_range(0, 2 * NUM_WAYS - 1);
      ids.push_back(id);
      if (!beyond) begin
        void'(cnm_fault_pkg::add_dead_macro(id, 0));
        continue;
      end
      rows = $urandom_range(NUM_SPARE_ROWS + 1, NUM_SPARE_ROWS + 4);
      for (int r = 0; r < rows; r++) begin
        row = r * (DAT_ROWS / (NUM_SPARE_ROWS + 4)) + $urandom_range(0, 50);
        column = $urandom_range(0, DAT_BITS / 2 - 1);
        void'(cnm_fault_pkg::add_stuck_at(id, row, column, 1'($urandom_range(0, 1))));
        void'(cnm_fault_pkg::add_stuck_at(id, row, column + DAT_BITS / 2, 1'($urandom_range(0, 1))));
      end
    end
  endfunction

  // Cycles of the power-on flow with the stated population and one data
  // array per pair moved to its spare
  static task test_poweron_cycles();
    int ids[$];
    int listed[$];
    top_tests::populate(1'b0);
    unrepairable_per_pair(1'b0, ids);
    top_tests::faulty_ids(listed);
    u_h.u_efuse.erase_all();
    top_tests::power_on(1'b1, "power-on");
    $display("POWERON cycles=%0d population=stated, one dead data array per pair (%0p)",
             top_tests::poweron_cycles, ids);
    if (top_tests::poweron_cycles > top_tests::POWERON_LIMIT)
      fail($sformatf("power-on took %0d cycles, limit %0d", top_tests::poweron_cycles,
                     top_tests::POWERON_LIMIT));
    top_tests::check_status_after_power_on(1'b1, "power-on");
    foreach (ids[i])
      if (!is_replaced(ids[i])) fail($sformatf("model: array %0d is not replaced", ids[i]));
    check_pass(listed, "power-on");
    foreach (ids[i]) check_pair_routing(ids[i], "power-on");
  endtask

  // Seeded maps beyond an array's spares, one per pair each power-on, a
  // quarter of the spares given a repairable map of their own. The figure
  // counts the ways that the design moves to a spare which the reference
  // model also moves, beside the model's own count.
  static task test_beyond_maps();
    int rounds;
    int ids[$];
    int expected;
    int replaced;
    int total;
    string label;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    expected = 0;
    replaced = 0;
    total = 0;
    for (int round = 0; round < rounds; round++) begin
      label = $sformatf("beyond-capacity round %0d", round);
      cnm_fault_pkg::clear_all_faults();
      cnm_fault_pkg::rng_seed(top_tests::seed * 1000 + round);
      u_h.u_efuse.erase_all();
      unrepairable_per_pair(1'b1, ids);
      for (int p = 0; p < NUM_SPARE_ARRAYS; p++)
        if ($urandom_range(0, 3) == 0) cnm_fault_pkg::add_repairable_map(SPARE_ID_BASE + p);
      top_tests::power_on(1'b1, label);
      top_tests::check_status_after_power_on(1'b1, label);
      check_pass(ids, label);
      top_tests::read_array_list(ids, results, images);
      foreach (ids[i]) begin
        total++;
        if (is_replaced(ids[i])) expected++;
        if (results[ids[i]].replaced && results[ids[i]].spare == PAIR_W'(i) && is_replaced(ids[i])) begin
          replaced++;
          check_pair_routing(ids[i], label);
        end else if (results[ids[i]].replaced != is_replaced(ids[i])) begin
          fail($sformatf("%s: array %0d result %08h, model replaced %0d", label, ids[i],
                         results[ids[i]], is_replaced(ids[i])));
        end
      end
    end
    $display("BEYOND maps=%0d replaced=%0d expected=%0d", total, replaced, expected);
    if (total == 0 || replaced != expected)
      fail($sformatf("%0d of %0d beyond-capacity maps replaced, model %0d", replaced, total,
                     expected));
  endtask

  static task run(input string name);
    if (!$value$plusargs("SEED=%d", top_tests::seed)) top_tests::seed = 1;
    u_h.u_bfm.log_completed = 1'b0;
    port_checks = 1'b1;
    void'($urandom(top_tests::seed));
    @(negedge u_h.clk);
    u_h.u_tap.trst_assert();
    repeat (5) @(negedge u_h.tck);
    u_h.u_tap.trst_release();
    u_h.tap_idle(1);
    repeat (4) @(negedge u_h.clk);
    if (cnm_fault_pkg::arrays_registered() != NUM_ALL_ARRAYS) begin
      fail($sformatf("only %0d of %0d arrays have fault-injecting macro models",
                     cnm_fault_pkg::arrays_registered(), NUM_ALL_ARRAYS));
      foreach (cnm_fault_pkg::places[path])
        if (!cnm_fault_pkg::places[path].mapped) $display("  macro outside every array: %s", path);
      u_h.finish_test();
    end
    case (name)
      "spare_needs": test_needs();
      "spare_r38": test_r38();
      "spare_own_repair": test_spare_repair();
      "spare_fuse_records": test_fuse_records();
      "spare_range_only": test_range_spares();
      "spare_r36_budgets", "spare_r36_short": test_r36();
      "spare_poweron_cycles": test_poweron_cycles();
      "spare_beyond_maps": test_beyond_maps();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (read_errors > 0) fail($sformatf("%0d read errors", read_errors));
  endtask

endclass
