// Self-check of the reference model against the specification's examples and the fault generator
module tb_ref_check;
  import cnm_pkg::*;
  import cnm_ref_pkg::*;

  int unsigned errors;
  int unsigned maps;
  int unsigned escapes;
  int unsigned retests;

  function automatic void fail(input string msg);
    errors++;
    $error("ref_check: %s", msg);
  endfunction

  // Every planned session: one type, within the budget and the range, one
  // array per lane, and every array of the range exactly once
  function automatic void check_plan(input int budget, input int first, input int last);
    id_set_t all;
    bit lane_used[NUM_LANES];
    int kind;
    all = '0;
    foreach (plan[n]) begin
      if (set_size(plan[n].ids) == 0 || set_size(plan[n].ids) > budget)
        fail($sformatf("budget %0d: session %0d holds %0d arrays", budget, n,
                       set_size(plan[n].ids)));
      foreach (lane_used[l]) lane_used[l] = 0;
      kind = -1;
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
        if (!plan[n].ids[id]) continue;
        if (kind >= 0 && kind_of(id) != kind) fail($sformatf("budget %0d: session %0d mixes types", budget, n));
        kind = kind_of(id);
        if (lane_used[lane_of(id)]) fail($sformatf("budget %0d: session %0d shares lane %0d", budget, n, lane_of(id)));
        lane_used[lane_of(id)] = 1;
        if (id < first || id > last || all[id]) fail($sformatf("budget %0d: array %0d planned wrongly", budget, id));
        all[id] = 1;
      end
    end
    for (int id = first; id <= last; id++) if (!all[id]) fail($sformatf("budget %0d: array %0d not planned", budget, id));
  endfunction

  initial begin
    logic [31:0] slots[NUM_FUSE_RECORDS];
    logic [31:0] rec;
    march_elem_t none[MAX_ELEMS];
    march_elem_t elems[MAX_ELEMS];
    cnm_fault_pkg::word_t mem[];
    result_t result;
    img_entry_t image;
    int retest_ids[$];
    int num_seeds;
    int lengths[6];

    errors = 0;
    maps = 0;
    escapes = 0;
    retests = 0;
    if (!$value$plusargs("SEEDS=%d", num_seeds)) num_seeds = 1;
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;

    // LFSR worked example
    if (!signature_selftest()) fail("LFSR x^4 + x^3 + 1 from 1000 does not give the worked example");

    // ROM lengths 5n, 6n, 10n, 17n, 4n and 1n
    lengths = '{5, 6, 10, 17, 4, 1};
    for (int alg = 0; alg <= ALG_INIT; alg++) begin
      int num;
      num = algorithm(alg, none, 0, elems);
      if (march_ops(0, elems, num) != lengths[alg] * DAT_PHYS_ROWS)
        fail($sformatf("algorithm %0d runs %0d operations", alg, march_ops(0, elems, num)));
    end

    // Row-fast order visits every data address once
    begin
      bit seen[DAT_PHYS_ROWS];
      for (int a = 0; a < DAT_PHYS_ROWS; a++) seen[a] = 0;
      for (int s = 0; s < DAT_PHYS_ROWS; s++) seen[march_addr(0, s, 1'b1)] = 1;
      for (int a = 0; a < DAT_PHYS_ROWS; a++) if (!seen[a]) fail($sformatf("row-fast misses %0d", a));
      if (march_addr(0, 1, 1'b1) != 4 || march_addr(0, 129, 1'b1) != 1)
        fail("row-fast order is not 0, 4, 8, ..., 1, 5, ...");
    end

    // Chain of 128 data, 48 tag and snoop-filter and 4 spare collars
    if (chain_length() != 9027 || chain_length() != int'(CHAIN_LEN))
      fail($sformatf("chain of %0d bits, package says %0d", chain_length(), CHAIN_LEN));

    // Fuse records: every single-bit change of a good record is caught
    for (int kind = 1; kind <= 3; kind++) begin
      rec = fuse_record(kind, 171, 2, 300);
      if (!fuse_slot_good(rec)) fail($sformatf("record %08h does not check", rec));
      for (int b = 8; b <= 30; b++)
        if (fuse_slot_good(rec ^ (32'h1 << b))) fail($sformatf("flip of bit %0d of %08h checks", b, rec));
      if (fuse_slot_good(rec & ~32'h8000_0000)) fail("unsealed record checks");
    end
    if (fuse_slot_good('0)) fail("blank slot checks");

    // Fuse load: later row map for a held row clears the older entry, retire clears
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
    slots[0] = fuse_record(FREC_ROW, 21, 0, 300);
    slots[1] = fuse_record(FREC_ROW, 21, 1, 300);
    slots[2] = fuse_record(FREC_COL, 22, 0, 17);
    slots[3] = fuse_record(FREC_RETIRE, 22, 0, 256);
    slots[4] = fuse_record(FREC_ROW, 23, 3, 9) & ~32'h8000_0000;
    slots[5] = fuse_record(FREC_RETIRE, 24, 2, 0);
    fuse_load(slots);
    if (img[21].spare[0].valid || !img[21].spare[1].valid || img[21].spare[1].row != 300)
      fail($sformatf("row map override gives %016h", img[21]));
    if (img[22].col.valid || !img[22].spio_retired) fail($sformatf("spare I/O retire gives %016h", img[22]));
    if (img[23] != '0 || fuse_bad != 1 || fuse_used != 6)
      fail($sformatf("unsealed record: image %016h bad %0d used %0d", img[23], fuse_bad, fuse_used));
    if (!img[24].retired[2]) fail("spare row retire not applied");

    // Array-map records: a later record for the same spare wins, a bad mark
    // clears the map and a map after it maps the spare again. A map to an
    // array of another pair, a map with an address, a bad mark naming an
    // array and a row map of an id above 179 are bad records.
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
    slots[0] = map_record(1, 33);
    slots[1] = map_record(1, 57);
    slots[2] = map_record(2, 70);
    slots[3] = bad_record(2);
    slots[4] = bad_record(3);
    slots[5] = map_record(3, 120);
    slots[6] = map_record(0, 40);
    slots[7] = fuse_record(FREC_MAP, 5, 0, 3);
    slots[8] = fuse_record(FREC_MAP, 7, 0, 9'h100);
    slots[9] = fuse_record(FREC_ROW, 180, 0, 3);
    slots[10] = fuse_record(FREC_ROW, 179, 2, 311);
    fuse_load(slots);
    if (img_map[1] != img_map_t'(64'(9'b0_0_1_1_1_1001)) || img_map[2] != img_map_t'(64'(9'b1_0_1_000000)) ||
        img_map[3] != img_map_t'(64'(9'b0_0_1_1_1_1000)) || img_map[0] != '0)
      fail($sformatf("map records give %03h %03h %03h %03h", 9'(img_map[0]), 9'(img_map[1]),
                     9'(img_map[2]), 9'(img_map[3])));
    if (fuse_bad != 4 || fuse_used != 11 || !img[179].spare[2].valid || img[179].spare[2].row != 311)
      fail($sformatf("map records: bad %0d used %0d, spare array 179 image %016h", fuse_bad,
                     fuse_used, img[179]));
    if (!is_replaced(57) || is_replaced(33) || serving_id(57) != 177 || serving_id(120) != 179 ||
        is_replaced(121))
      fail("fused maps route the wrong ways");
    begin
      logic [31:0] recs[NUM_FUSE_RECORDS];
      img_map_t maps[NUM_SPARE_ARRAYS];
      int n;
      n = 0;
      maps = '{default: '0};
      maps[0].map = '{1'b1, 1'b1, 4'd3};
      maps[0].cand = 1'b1;
      maps[2].bad = 1'b1;
      maps[2].cand = 1'b1;
      maps[3].map = '{1'b1, 1'b0, 4'd1};
      maps[3].fused = 1'b1;
      program_map_records(maps, recs, n);
      if (n != 2 || recs[0] != map_record(0, 19) || recs[1] != bad_record(2))
        fail($sformatf("map records programmed: %0d, %08h %08h", n, recs[0], recs[1]));
    end

    // Lanes and session order
    begin
      bit lane_used[NUM_LANES];
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
        if (array_at(kind_of(id), position_of(id)) != id)
          fail($sformatf("array %0d: position %0d maps back to %0d", id, position_of(id),
                         array_at(kind_of(id), position_of(id))));
        if (lane_of(id) != int'(cnm_pkg::array_lane(ARRAY_ID_W'(id))))
          fail($sformatf("array %0d: lane %0d, package says %0d", id, lane_of(id),
                         cnm_pkg::array_lane(ARRAY_ID_W'(id))));
        if (kind_of(id) == ARR_DAT && lane_of(id) != position_of(id) % NUM_LANES)
          fail($sformatf("data array %0d: lane %0d at position %0d", id, lane_of(id),
                         position_of(id)));
      end
      foreach (KIND_ORDER[k]) begin
        int kind;
        kind = KIND_ORDER[k];
        for (int p = 0; p < arrays_of_kind(kind); p++)
          if (array_at(kind, p) != int'(cnm_pkg::session_array(arr_type_e'(kind), ARRAY_ID_W'(p))))
            fail($sformatf("type %0d position %0d: array %0d, package says %0d", kind, p,
                           array_at(kind, p), cnm_pkg::session_array(arr_type_e'(kind), ARRAY_ID_W'(p))));
        for (int p = 0; p + 32 <= arrays_of_kind(kind); p++) begin
          foreach (lane_used[l]) lane_used[l] = 0;
          for (int q = p; q < p + 32; q++) begin
            if (lane_used[lane_of(array_at(kind, q))])
              fail($sformatf("type %0d positions %0d to %0d repeat lane %0d", kind, p, p + 31,
                             lane_of(array_at(kind, q))));
            lane_used[lane_of(array_at(kind, q))] = 1;
          end
        end
      end
      if (array_at(ARR_DAT, 33) != 5 || array_at(ARR_DAT, 64) != 8 || lane_of(5) != 1 ||
          lane_of(8) != 0)
        fail("positions 33 and 64 are not bank 0 ways 5 and 8 on lanes 1 and 0");
    end

    // Session plans: budget 16 over all arrays gives 8 data, 1 spare, 2 tag
    // and 1 snoop-filter sessions, the first holding ways 0 to 3 of banks 0
    // to 3
    begin
      id_set_t expected;
      id_set_t needs;
      id_set_t overflowed;
      id_set_t spares;
      int budgets[6];
      plan_run(0, NUM_ALL_ARRAYS - 1, 16, '0, '0);
      expected = '0;
      for (int b = 0; b < 4; b++) for (int w = 0; w < 4; w++) expected[b*NUM_WAYS+w] = 1;
      spares = '0;
      for (int p = 0; p < NUM_SPARE_ARRAYS; p++) spares[SPARE_ID_BASE+p] = 1;
      if (plan.size() != 12 || plan[0].ids != expected || plan[8].ids != spares ||
          set_size(plan[9].ids) != 16 || set_size(plan[11].ids) != 16 ||
          !plan[11].ids[SF_ID_BASE])
        fail($sformatf("budget 16: %0d sessions, first %s, ninth %s", plan.size(),
                       set_string(plan[0].ids), set_string(plan[8].ids)));
      for (int budget = 1; budget <= 32; budget++) begin
        plan_run(3, 179, budget, '0, '0);
        check_plan(budget, 3, 179);
      end
      // The budgets at which spares walked as data positions 128 to 131
      // would share a session with data arrays of their lanes
      budgets = '{12, 20, 24, 28, 30, 16};
      foreach (budgets[i]) begin
        plan_run((budgets[i] == 16) ? 4 : 0, 179, budgets[i], '0, '0);
        check_plan(budgets[i], (budgets[i] == 16) ? 4 : 0, 179);
        foreach (plan[n])
          if ((plan[n].ids & spares) != '0 && (plan[n].ids & ~spares) != '0)
            fail($sformatf("budget %0d: session %s mixes spares with other arrays", budgets[i],
                           set_string(plan[n].ids)));
      end
      // Budgets below 4 split the spares
      plan_run(176, 179, 3, '0, '0);
      if (plan.size() != 2 || set_size(plan[0].ids) != 3 || !plan[1].ids[179])
        fail($sformatf("spares at budget 3: %0d sessions", plan.size()));
      // the specification's example: RANGE 0 to 19 at budget 16 takes four
      // sessions, because ids 0, 4, 8 and 12 are all on lane 0
      plan_run(0, 19, 16, '0, '0);
      if (plan.size() != 4 || plan[0].ids != id_set_t'(32'h000F_000F) ||
          plan[1].ids != id_set_t'(32'h0000_00F0) || plan[3].ids != id_set_t'(32'h0000_F000))
        fail($sformatf("RANGE 0 to 19: %0d sessions, first %s", plan.size(), set_string(plan[0].ids)));
      // and overflows at positions 0, 64 and 65: 0 pairs with 9, then 8 alone
      overflowed = '0;
      overflowed[0] = 1;
      overflowed[8] = 1;
      overflowed[9] = 1;
      plan_run(0, NUM_ALL_ARRAYS - 1, 16, '0, overflowed);
      if (plan.size() != 14 || plan[12].ids != id_set_t'(32'h0201) ||
          plan[13].ids != id_set_t'(32'h0100))
        fail($sformatf("overflow of 0, 8 and 9: reruns %s %s", set_string(plan[12].ids),
                       set_string(plan[13].ids)));
      // a pair that overflows again runs alone, the earlier array first
      plan_run(0, NUM_ALL_ARRAYS - 1, 16, overflowed, overflowed, id_set_t'(32'h0201));
      if (plan.size() != 19 || plan[12].ids != id_set_t'(32'h0201) ||
          plan[13].ids != id_set_t'(1) || plan[14].kind != SESSION_RETEST ||
          plan[15].ids != id_set_t'(32'h0200) || plan[17].ids != id_set_t'(32'h0100))
        fail($sformatf("pair 0 and 9 overflowing again: %0d sessions, %s %s %s", plan.size(),
                       set_string(plan[13].ids), set_string(plan[15].ids), set_string(plan[17].ids)));
      // retests follow their own session at once
      needs = '0;
      needs[0] = 1;
      needs[5] = 1;
      plan_run(0, NUM_ALL_ARRAYS - 1, 16, needs, '0);
      if (plan.size() != 14 || plan[1].kind != SESSION_RETEST || plan[1].ids != id_set_t'(1) ||
          plan[4].kind != SESSION_RETEST || plan[4].ids != (id_set_t'(1) << 5))
        fail($sformatf("retests of positions 0 and 33: %0d sessions, second %s, fifth %s",
                       plan.size(), set_string(plan[1].ids), set_string(plan[4].ids)));
      // an overflow pair on one lane reruns in two sessions
      overflowed = '0;
      overflowed[0] = 1;
      overflowed[8] = 1;
      plan_run(0, NUM_ALL_ARRAYS - 1, 16, needs, overflowed);
      if (plan.size() != 16 || plan[1].kind != SESSION_FIRST ||
          plan[plan.size()-3].ids != id_set_t'(1) || plan[plan.size()-2].kind != SESSION_RETEST ||
          plan[plan.size()-1].ids != (id_set_t'(1) << 8))
        fail($sformatf("overflow pair 0 and 8: %0d sessions, last three %s %s %s", plan.size(),
                       set_string(plan[plan.size()-3].ids), set_string(plan[plan.size()-2].ids),
                       set_string(plan[plan.size()-1].ids)));
      overflowed[1] = 1;
      plan_run(0, NUM_ALL_ARRAYS - 1, 16, '0, overflowed);
      if (plan[plan.size()-2].ids != id_set_t'(3) || plan[plan.size()-1].ids != (id_set_t'(1) << 8))
        fail($sformatf("overflow of 0, 1 and 8: reruns %s %s", set_string(plan[plan.size()-2].ids),
                       set_string(plan[plan.size()-1].ids)));
    end

    // Faults that show in one run only
    begin
      cnm_fault_pkg::clear_all_faults();
      for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
      fuse_load(slots);
      clear_results();
      void'(cnm_fault_pkg::add_windowed_stuck_at(40, 100, 5, 1'b1, 0, 6));
      void'(cnm_fault_pkg::add_windowed_stuck_at(41, 10, 7, 1'b0, 0, 6));
      void'(cnm_fault_pkg::add_windowed_stuck_at(41, 20, 9, 1'b1, 6, 11));
      void'(cnm_fault_pkg::add_stuck_at(42, 30, 11, 1'b1));
      void'(cnm_fault_pkg::add_windowed_stuck_at(42, 40, 13, 1'b0, 0, 6));
      void'(cnm_fault_pkg::add_stuck_at(44, 30, 11, 1'b1));
      for (int row = 31; row <= 35; row++)
        void'(cnm_fault_pkg::add_windowed_stuck_at(44, row, 11, 1'b1, 0, 6));
      retest_ids = '{40, 41, 42, 44};
      foreach (retest_ids[i]) begin
        int id;
        id = retest_ids[i];
        mem = new[array_rows(id)];
        predict_array(id, mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
        if (!retested[id]) fail($sformatf("array %0d with a first-run fault is not retested", id));
      end
      if (any_fail(40)) fail("array 40: a first-run-only fault stays in the kept map");
      if (fail_map[41][20][9] !== 1'b1 || hard_map[41][20] != '0 || fail_map[41][10] != '0)
        fail("array 41: kept map does not hold the retest-only fault alone");
      if (hard_map[42][30][11] !== 1'b1 || fail_map[42][40] != '0)
        fail("array 42: the hard fault is not hard, or the first-run fault is kept");
      if (first_map[40][100][5] !== 1'b1 || first_map[44][35][11] !== 1'b1 ||
          fail_map[44][35] != '0)
        fail("first-run maps of arrays 40 and 44 do not hold their first-run faults");

      // A first-run allocation missing from the kept repair flags the array
      // transient. Array 40 keeps a clean run, and array 44 drops the
      // column 11 of its first run for a spare row 30 that is hard.
      result = '0;
      result.tested = 1'b1;
      result.transient = 1'b1;
      if (check_array(40, result, img_start[40]) != "")
        fail($sformatf("array 40 clean and transient refused: %s",
                       check_array(40, result, img_start[40])));
      result.transient = 1'b0;
      if (check_array(40, result, img_start[40]) == "")
        fail("array 40 accepted without transient after a first-run fault");
      image = img_start[44];
      image.spare[0].valid = 1'b1;
      image.spare[0].row = ROW_W'(30);
      image.spare[0].cand = 1'b1;
      result = '0;
      result.tested = 1'b1;
      result.failed = 1'b1;
      result.repaired = 1'b1;
      result.rows_used = 3'd1;
      result.hard = 1'b1;
      result.transient = 1'b1;
      result.fail_count = 8'(fail_count[44]);
      if (check_array(44, result, image) != "")
        fail($sformatf("array 44 with row 30 hard and transient refused: %s",
                       check_array(44, result, image)));
      result.transient = 1'b0;
      if (check_array(44, result, image) == "")
        fail("array 44 accepted without transient after its first-run column was dropped");

      // Row 30 fails in both runs, so its spare is hard although the first
      // run covered it with the column
      result.transient = 1'b1;
      result.hard = 1'b0;
      image.spare[0].cand = 1'b0;
      if (check_array(44, result, image) == "")
        fail("array 44 accepted with the spare of a hard cell left out of the fuses");
      cnm_fault_pkg::clear_all_faults();
    end

    // Allocation. Id 33 fails a cell in its first run and six rows in two
    // columns each in its retest only, a kept-only need. Id 57 of the same
    // pair has a dead macro, a hard need, and takes spare 177 as a fuse
    // candidate. With 57 clean, 33 takes it, not a candidate. Ids 64 and 80
    // of pair 2 have equal hard needs and the lower id wins. Spare 179 is
    // not tested, so pair 3 maps nothing.
    begin
      int ids[$];
      cnm_fault_pkg::clear_all_faults();
      for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
      for (int round = 0; round < 2; round++) begin
        fuse_load(slots);
        clear_results();
        cnm_fault_pkg::clear_all_faults();
        void'(cnm_fault_pkg::add_stuck_at(33, 5, 3, 1'b1));
        for (int row = 100; row < 106; row++) begin
          void'(cnm_fault_pkg::add_windowed_stuck_at(33, row, 20, 1'b1, 6, 11));
          void'(cnm_fault_pkg::add_windowed_stuck_at(33, row, 90, 1'b0, 6, 11));
        end
        if (round == 0) void'(cnm_fault_pkg::add_dead_macro(57, 0));
        void'(cnm_fault_pkg::add_block(64, 10, 6, 40, 2, 1'b1));
        void'(cnm_fault_pkg::add_dead_macro(80, 1, 1'b0, 1'b1));
        void'(cnm_fault_pkg::add_block(120, 200, 8, 0, 3, 1'b0));
        ids = '{33, 57, 64, 80, 120, 176, 177, 178};
        foreach (ids[i]) begin
          mem = new[array_rows(ids[i])];
          predict_array(ids[i], mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
        end
        allocate_spares(0, 179);
        if (!kept_unrepairable(33) || hard_need(33) || !retested[33])
          fail("array 33 is not a kept-only need");
        if (round == 0) begin
          if (!kept_unrepairable(57) || !hard_need(57)) fail("dead macro of 57 is not a hard need");
          if (!is_replaced(57) || is_replaced(33) || !img_map[1].cand || kept_only_map[57])
            fail($sformatf("hard need of 57 against 33: map %03h", 9'(img_map[1])));
        end else if (!is_replaced(33) || img_map[1].cand || !kept_only_map[33]) begin
          fail($sformatf("kept-only need of 33 alone: map %03h", 9'(img_map[1])));
        end
        if (!is_replaced(64) || is_replaced(80) || !img_map[2].cand)
          fail($sformatf("equal needs of 64 and 80: map %03h", 9'(img_map[2])));
        if (img_map[3] != '0 || !in_use_unrepairable())
          fail("pair 3 mapped with its spare untested, or nothing in use unrepairable");
      end
      cnm_fault_pkg::clear_all_faults();
    end

    // Generator maps are repairable under March C- and the analysis rules
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
    for (int seed = 1; seed <= num_seeds; seed++) begin
      void'(cnm_fault_pkg::populate(seed, 100));
      fuse_load(slots);
      clear_results();
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
        if (cnm_fault_pkg::faults[id].size() == 0) continue;
        mem = new[array_rows(id)];
        predict_array(id, mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
        maps++;
        if (retested[id]) retests++;
        if (!faults_detected(id)) escapes++;
        if (ra_min_cost(id, img_start[id]) < 0) begin
          fail($sformatf("seed %0d array %0d: generator map found unrepairable", seed, id));
          cnm_fault_pkg::print_faults(id);
        end
      end
    end
    $display("ref_check: %0d maps, %0d retested, %0d with a fault March C- misses", maps, retests,
             escapes);

    if (errors == 0) $display("PASS ref_check");
    else $display("FAIL ref_check: %0d errors", errors);
    $finish;
  end

endmodule
