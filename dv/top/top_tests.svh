// Power-on, repair and fuse tests of the factory build against the reference model
class top_tests;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned POWERON_LIMIT = 150_000;
  localparam int unsigned POWERON_TIMEOUT = 600_000;

  static int unsigned seed;
  static bit short_run;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // Port traffic
  // Every functional access is a request of the cache controller model,
  // which holds it on its port until it is taken.
  static function void post_access(input port_e port, input int bank, input bit write,
                                   input int target, input int row,
                                   input logic [DAT_BITS-1:0] data);
    void'(u_h.u_bfm.post(u_h.u_bfm.new_txn(port, bank, write, target, row, write ? data : '0)));
  endfunction

  static function void post_raw_strobe(input port_e port, input int bank,
                                       input logic [TAGS_PER_BANK-1:0] strobe, input int set,
                                       input logic [DAT_BITS-1:0] data);
    txn_t txn;
    txn = u_h.u_bfm.new_txn(port, bank, strobe != '0, 0, set, data);
    txn.raw_strobe = 1'b1;
    txn.strobe = strobe;
    void'(u_h.u_bfm.post(txn));
  endfunction

  static task drain_ports();
    u_h.u_bfm.wait_idle();
    repeat (4) @(posedge u_h.clk);
  endtask

  // Fault injection
  static task stuck_at(input int id, input int row, input int bit_index, input int value);
    void'(cnm_fault_pkg::add_stuck_at(id, row, bit_index, value));
  endtask

  static task stuck_column(input int id, input int column, input int value);
    void'(cnm_fault_pkg::add_stuck_column(id, column, value));
  endtask

  static task transition(input int id, input int row, input int bit_index, input int value);
    void'(cnm_fault_pkg::add_transition(id, row, bit_index, value));
  endtask

  static task cf_inv(input int id, input int row, input int bit_index, input int value,
                     input int aggr_row, input int aggr_bit);
    void'(cnm_fault_pkg::add_cf_inv(id, row, bit_index, value, aggr_row, aggr_bit));
  endtask

  // Stuck-at that acts while its row has taken from `live_from` to
  // `live_until` - 1 writes, so that it shows in one run only
  static task windowed(input int id, input int row, input int bit_index, input int value,
                       input int live_from, input int live_until);
    void'(cnm_fault_pkg::add_windowed_stuck_at(id, row, bit_index, value, live_from, live_until));
  endtask

  static task populate(input bit column_heavy);
    if (column_heavy) void'(cnm_fault_pkg::populate_column_heavy(seed, 4, 2, 3));
    else void'(cnm_fault_pkg::populate(seed, 4));
  endtask

  static task preset_record(input int slot, input int kind, input int id, input int spare,
                            input int addr);
    u_h.u_efuse.preset(slot, fuse_record(kind, id, spare, addr));
  endtask

  // TAP access
  static task reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    u_h.tap_read(addr, data);
    if ($isunknown(data)) fail($sformatf("register 0x%03h read %08h", addr, data));
  endtask

  // read that the design must refuse
  static task reg_read_refused(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    u_h.tap_read(addr, data, 1'b1);
  endtask

  static task reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    u_h.tap_write(addr, data);
  endtask

  // write that the design must refuse
  static task reg_write_refused(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    u_h.tap_write(addr, data, 1'b1);
  endtask

  static task tap_idle(input int unsigned cycles);
    u_h.tap_idle(cycles);
  endtask

  // Accesses without side effects, one scan each: a scan collects the result
  // of the access before it and starts its own
  static task reg_stream(input bit writes[$], input logic [REG_ADDR_W-1:0] addrs[$],
                         input logic [31:0] wdata[$], output logic [31:0] rdata[$]);
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] captured;
    int issued;
    int next;
    issued = -1;
    next = 0;
    rdata.delete();
    foreach (addrs[i]) rdata.push_back('0);
    while (next <= addrs.size()) begin
      if (next < addrs.size()) u_h.tap_scan(writes[next], addrs[next], wdata[next], status, captured);
      else u_h.tap_scan(1'b0, REG_ID, '0, status, captured);
      if (status[TAP_ST_BUSY] === 1'b1) continue;
      if (issued >= 0) begin
        if (status !== 3'b001)
          fail($sformatf("register 0x%03h access status %03b", addrs[issued], status));
        rdata[issued] = captured;
        if ($isunknown(captured))
          fail($sformatf("register 0x%03h read %08h", addrs[issued], captured));
      end
      issued = next;
      next++;
    end
  endtask

  // Every array's result and image entry
  static task read_arrays(input int first, input int last, output result_t results[NUM_ALL_ARRAYS],
                          output img_entry_t images[NUM_ALL_ARRAYS]);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    for (int id = first; id <= last; id++) begin
      writes.push_back(1'b1);
      addrs.push_back(REG_SEL);
      wdata.push_back(32'(id));
      writes.push_back(1'b0);
      addrs.push_back(REG_RESULT);
      wdata.push_back('0);
      writes.push_back(1'b0);
      addrs.push_back(REG_IMAGE_LO);
      wdata.push_back('0);
      writes.push_back(1'b0);
      addrs.push_back(REG_IMAGE_HI);
      wdata.push_back('0);
    end
    reg_stream(writes, addrs, wdata, rdata);
    for (int id = first; id <= last; id++) begin
      results[id] = result_t'(rdata[4*(id-first)+1]);
      images[id] = img_entry_t'({rdata[4*(id-first)+3], rdata[4*(id-first)+2]});
    end
  endtask

  // Entries of a list of arrays; the others keep the model's fused image
  static task read_array_list(input int ids[$], output result_t results[NUM_ALL_ARRAYS],
                              output img_entry_t images[NUM_ALL_ARRAYS]);
    result_t one_result[NUM_ALL_ARRAYS];
    img_entry_t one_image[NUM_ALL_ARRAYS];
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      results[id] = '0;
      images[id] = img_start[id];
    end
    foreach (ids[i]) begin
      read_arrays(ids[i], ids[i], one_result, one_image);
      results[ids[i]] = one_result[ids[i]];
      images[ids[i]] = one_image[ids[i]];
    end
  endtask

  static task check_arrays(input int first, input int last, input string label);
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    read_arrays(first, last, results, images);
    judge_arrays(first, last, label, results, images);
  endtask

  static function void judge_arrays(input int first, input int last, input string label,
                                    input result_t results[NUM_ALL_ARRAYS],
                                    input img_entry_t images[NUM_ALL_ARRAYS]);
    string msg;
    int bad;
    bad = 0;
    for (int id = first; id <= last; id++) begin
      msg = check_array(id, results[id], images[id]);
      if (msg != "") begin
        bad++;
        fail($sformatf("%s array %0d: %s (result %08h image %016h fused %016h)", label, id, msg,
                       results[id], images[id], img_start[id]));
        cnm_fault_pkg::print_faults(id);
      end
    end
    $display("%s: %0d arrays checked, %0d wrong", label, last - first + 1, bad);
  endfunction

  static task check_array_list(input int ids[$], input string label);
    foreach (ids[i]) check_arrays(ids[i], ids[i], label);
  endtask

  // Map words of the spare arrays, SEL 180 to 183, and SPARE_MAP
  static task read_maps(output img_map_t maps[NUM_SPARE_ARRAYS], output logic [31:0] spare_map);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      writes.push_back(1'b1);
      addrs.push_back(REG_SEL);
      wdata.push_back(32'(IMG_MAP_BASE + p));
      writes.push_back(1'b0);
      addrs.push_back(REG_IMAGE_LO);
      wdata.push_back('0);
      writes.push_back(1'b0);
      addrs.push_back(REG_IMAGE_HI);
      wdata.push_back('0);
    end
    writes.push_back(1'b0);
    addrs.push_back(REG_SPARE_MAP);
    wdata.push_back('0);
    reg_stream(writes, addrs, wdata, rdata);
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) maps[p] = img_map_t'({rdata[3*p+2], rdata[3*p+1]});
    spare_map = rdata[3*NUM_SPARE_ARRAYS];
  endtask

  static task check_maps(input string label);
    img_map_t maps[NUM_SPARE_ARRAYS];
    logic [31:0] spare_map;
    string msg;
    read_maps(maps, spare_map);
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      msg = check_map_word(p, maps[p]);
      if (msg != "") fail($sformatf("%s: %s", label, msg));
    end
    if (spare_map !== spare_map_register())
      fail($sformatf("%s: SPARE_MAP %08h, expected %08h", label, spare_map, spare_map_register()));
  endtask

  // Power-on flow
  // The model is given the fuse content and the physical cells as they stand
  // while the clk domain is in reset, then the reset is released and the
  // cycles to func_ready are counted.
  static int unsigned poweron_cycles;

  static task predict_power_on(input bit bist);
    model_power_on(bist);
    cnm_fault_pkg::activity_start();
  endtask

  // Sessions of the last flow or run, as the model plans them
  static int sess_first;
  static int sess_last;
  static int sess_budget;
  static int sess_alg;
  static bit [NUM_BG-1:0] sess_bgsel;
  static bit sess_row_fast;
  static march_elem_t sess_table[MAX_ELEMS];
  static int sess_table_len;
  static id_set_t model_needs;
  static id_set_t seen_overflow;
  static id_set_t seen_pair_overflow;

  static function void set_session_params(input int first, input int last, input int budget,
                                          input int alg, input bit [NUM_BG-1:0] bgsel,
                                          input bit row_fast,
                                          input march_elem_t table_elems[MAX_ELEMS],
                                          input int table_len);
    sess_first = first;
    sess_last = last;
    sess_budget = budget;
    sess_alg = alg;
    sess_bgsel = bgsel;
    sess_row_fast = row_fast;
    sess_table = table_elems;
    sess_table_len = table_len;
  endfunction

  // The sessions seen at the macros against the plan. Arrays that ran once
  // more than the plan without overflow allows are taken as overflow reruns.
  static function void check_session_log(input string label);
    string msg;
    seen_overflow = overflowed_arrays(cnm_fault_pkg::activity, sess_alg, sess_bgsel, sess_table,
                                      sess_table_len, model_needs);
    seen_pair_overflow = overflowed_arrays(cnm_fault_pkg::activity, sess_alg, sess_bgsel,
                                           sess_table, sess_table_len, model_needs, 2);
    plan_run(sess_first, sess_last, sess_budget, model_needs, seen_overflow, seen_pair_overflow);
    msg = check_sessions(cnm_fault_pkg::activity, sess_alg, sess_bgsel, sess_table, sess_table_len);
    $display("%s: %0d sessions seen, %0d planned, retests of %s, overflow reruns of %s%s", label,
             cnm_fault_pkg::activity.size(), plan.size(), set_string(model_needs),
             set_string(seen_overflow), (seen_pair_overflow == '0) ? "" :
             {", alone after their pair of ", set_string(seen_pair_overflow)});
    if (msg != "") begin
      fail($sformatf("%s: %s", label, msg));
      foreach (cnm_fault_pkg::activity[i]) begin
        if (i >= 40) break;
        $display("  seen %0d: %s for %0d cycles", i, set_string(cnm_fault_pkg::activity[i].ids),
                 cnm_fault_pkg::activity[i].cycles);
      end
    end
  endfunction

  // On-demand run of the arrays first to last
  static int run_first;
  static int run_last;

  static task model_run();
    cnm_fault_pkg::word_t mem[];
    cnm_fault_pkg::commit();
    func_forget(run_first, run_last);
    model_needs = '0;
    for (int id = run_first; id <= run_last; id++) begin
      if (cnm_fault_pkg::cells[id].size() != 0) mem = cnm_fault_pkg::cells[id];
      else mem = new[array_rows(id)];
      predict_array(id, mem, sess_alg, sess_bgsel, sess_row_fast, sess_table, sess_table_len);
      model_needs[id] = retested[id];
      if (!faults_detected(id))
        $display("note: array %0d keeps a fault that the run misses, reads of its rows not judged", id);
      traffic_checked[id] = ra_min_cost(id, img_start[id]) >= 0;
    end
    model_allocate(run_first, run_last, 1'b1);
  endtask

  // Spares mapped by the pass over first to last. A way that a RUN moves to
  // a spare reads what the spare holds, which the model does not know. A
  // power-on flow leaves every word 0, the spares' included.
  static function void model_allocate(input int first, input int last, input bit forget);
    img_map_t old_maps[NUM_SPARE_ARRAYS];
    old_maps = img_map;
    allocate_spares(first, last);
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      if (img_map[p] == old_maps[p] || !img_map[p].map.valid) continue;
      if (forget) func_forget_way(dat_id(2 * p + int'(img_map[p].map.bank), int'(img_map[p].map.way)));
      $display("model: spare %0d replaces array %0d%s", p,
               dat_id(2 * p + int'(img_map[p].map.bank), int'(img_map[p].map.way)),
               img_map[p].cand ? ", a fuse candidate" : "");
    end
  endfunction

  static task model_power_on(input bit bist);
    logic [31:0] slots[NUM_FUSE_RECORDS];
    march_elem_t none[MAX_ELEMS];
    cnm_fault_pkg::word_t mem[];
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = u_h.u_efuse.peek(s);
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    fuse_load(slots);
    clear_results();
    func_power_on();
    cnm_fault_pkg::commit();
    set_session_params(0, NUM_ALL_ARRAYS - 1, 16, bist ? ALG_MARCH_CM : ALG_INIT, NUM_BG'(1), 1'b0, none,
                       0);
    model_needs = '0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      traffic_checked[id] = 1;
      for (int r = 0; r < DAT_ROWS; r++) escaped_row[id][r] = 0;
      if (!bist) continue;
      tested[id] = 1;
      if (cnm_fault_pkg::faults[id].size() == 0) continue;
      mem = cnm_fault_pkg::cells[id];
      predict_array(id, mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
      model_needs[id] = retested[id];
      if (!faults_detected(id))
        $display("note: array %0d keeps a fault that March C- misses, reads of its rows not judged", id);
      if (ra_min_cost(id, img_start[id]) < 0) begin
        traffic_checked[id] = 0;
        $display("note: array %0d cannot be repaired%s", id,
                 (kind_of(id) == ARR_DAT) ? ", its reads are judged only if a spare takes it" : "");
      end
    end
    if (bist) model_allocate(0, NUM_ALL_ARRAYS - 1, 1'b0);
  endtask

  static task power_on(input bit bist, input string label);
    @(negedge u_h.clk);
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = bist;
    repeat (RESET_CYCLES) @(negedge u_h.clk);
    predict_power_on(bist);
    u_h.rst_n = 1'b1;
    wait_ready(label);
  endtask

  static task wait_ready(input string label);
    longint unsigned start;
    start = u_h.cycle;
    while (u_h.func_ready !== 1'b1 && u_h.cycle - start < POWERON_TIMEOUT) @(posedge u_h.clk);
    cnm_fault_pkg::activity_stop($realtime);
    if (u_h.func_ready !== 1'b1) begin
      fail($sformatf("%s: func_ready not raised within %0d cycles", label, POWERON_TIMEOUT));
      u_h.finish_test();
    end
    @(negedge u_h.clk);
    poweron_cycles = int'(ready_cycle - reset_release_cycle + 1);
    $display("%s: func_ready after %0d cycles", label, poweron_cycles);
    check_session_log(label);
  endtask

  static task mask_transient(inout logic [31:0] data);
    if (may_be_transient()) data[ST_TRANSIENT] = 1'b0;
  endtask

  static function bit may_be_transient();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (tested[id] && retested[id])
        for (int r = 0; r < array_rows(id); r++)
          if (fail_map[id][r] != hard_map[id][r] || first_map[id][r] != hard_map[id][r]) return 1;
    return 0;
  endfunction

  static function bit any_unrepairable();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (tested[id] && ra_min_cost(id, img_start[id]) < 0) return 1;
    return 0;
  endfunction

  // Status registers after a power-on flow
  static task check_status_after_power_on(input bit bist, input string label);
    logic [31:0] data;
    logic [31:0] expected;
    bit unrepairable;
    reg_read(REG_ID, data);
    if (data !== REG_ID_VALUE) fail($sformatf("%s: ID %08h", label, data));
    reg_read(REG_POWERON, data);
    if (data > poweron_cycles + 2 || data + 2 < poweron_cycles)
      fail($sformatf("%s: POWERON %0d, testbench counted %0d", label, data, poweron_cycles));
    unrepairable = any_unrepairable();
    expected = '0;
    expected[ST_FUNC_READY] = 1'b1;
    expected[ST_POWERON_DONE] = 1'b1;
    expected[ST_UNREPAIRABLE] = unrepairable;
    expected[ST_IN_USE_UNREP] = bist && in_use_unrepairable();
    expected[ST_TRANSIENT] = bist && any_kept_only_map() && !may_be_transient();
    reg_read(REG_STATUS, data);
    // a cell seen in one run only may leave or drop a transient allocation
    mask_transient(data);
    if (data !== expected) fail($sformatf("%s: STATUS %08h, expected %08h", label, data, expected));
    check_maps(label);
    reg_read(REG_FUSE, data);
    if (data[7:0] != 8'(fuse_used) || data[15:8] != 8'(fuse_bad) || data[31:16] != '0)
      fail($sformatf("%s: FUSE %08h, expected used %0d bad %0d", label, data, fuse_used, fuse_bad));
  endtask

  // Traffic
  static function logic [DAT_BITS-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Writes then reads every row that a fault touches, in every faulty array
  static task directed_traffic();
    cnm_fault_pkg::fault_q_t flist;
    int rows[$];
    int id;
    for (id = 0; id < NUM_ALL_ARRAYS; id++) begin
      flist = cnm_fault_pkg::get_faults(id);
      if (flist.size() == 0) continue;
      rows.delete();
      foreach (flist[i]) begin
        if (flist[i].row < logical_rows(id)) rows.push_back(flist[i].row);
        if (flist[i].aggr_row < logical_rows(id)) rows.push_back(flist[i].aggr_row);
      end
      rows.push_back(0);
      rows.push_back(logical_rows(id) - 1);
      foreach (rows[i]) begin
        for (int pass = 0; pass < 3; pass++) begin
          logic [DAT_BITS-1:0] data;
          data = (pass == 0) ? '1 : (pass == 1) ? '0 : random_word();
          access_array(id, 1'b1, rows[i], data);
          access_array(id, 1'b0, rows[i], '0);
        end
      end
    end
  endtask

  static task access_array(input int id, input bit write, input int row,
                           input logic [DAT_BITS-1:0] data);
    int pair;
    img_map_t word;
    // a spare array is reached only through the way it replaces
    if (kind_of(id) == ARR_SPARE) begin
      pair = pair_of(id);
      word = img_map[pair];
      if (!word.map.valid) return;
      id = dat_id(2 * pair + int'(word.map.bank), int'(word.map.way));
    end
    case (array_type(ARRAY_ID_W'(id)))
      ARR_DAT: post_access(PORT_DAT, id / NUM_WAYS, write, id % NUM_WAYS, row, data);
      ARR_TAG:
      post_access(PORT_TAG, (id - TAG_ID_BASE) / TAGS_PER_BANK, write,
                  (id - TAG_ID_BASE) % TAGS_PER_BANK, row, DAT_BITS'(TAG_BITS'(data)));
      default:
      post_access(PORT_SF, (id - SF_ID_BASE) / SFS_PER_BANK, write,
                  (id - SF_ID_BASE) % SFS_PER_BANK, row, DAT_BITS'(SF_BITS'(data)));
    endcase
  endtask

  // Random reads and writes on every port, with idle cycles and same-word
  // read-after-write, biased to a few rows so reads hit written words
  static task random_traffic(input int ops_per_port);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < ops_per_port; n++) begin
        int row;
        int sel;
        row = ($urandom_range(0, 3) == 0) ? $urandom_range(0, DAT_ROWS - 1) : $urandom_range(0, 15);
        if ($urandom_range(0, 7) == 0) void'(u_h.u_bfm.post_gap(PORT_DAT, b));
        post_access(PORT_DAT, b, 1'($urandom_range(0, 1)), $urandom_range(0, NUM_WAYS - 1), row,
                    random_word());

        sel = $urandom_range(0, 9);
        if ($urandom_range(0, 7) == 0) void'(u_h.u_bfm.post_gap(PORT_TAG, b));
        post_access(PORT_TAG, b, sel < 4, sel % TAGS_PER_BANK, row % TAG_ROWS,
                    DAT_BITS'(TAG_BITS'(random_word())));

        sel = $urandom_range(0, 4);
        if ($urandom_range(0, 7) == 0) void'(u_h.u_bfm.post_gap(PORT_SF, b));
        post_access(PORT_SF, b, sel < 2, sel % SFS_PER_BANK, row % SF_ROWS,
                    DAT_BITS'(SF_BITS'(random_word())));
      end
    end
  endtask

  // Reads every word of every array through all ports at once
  static task read_everything();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < NUM_WAYS; w++)
        for (int r = 0; r < DAT_ROWS; r++) post_access(PORT_DAT, b, 1'b0, w, r, '0);
      for (int r = 0; r < TAG_ROWS; r++) post_access(PORT_TAG, b, 1'b0, 0, r, '0);
      for (int r = 0; r < SF_ROWS; r++) post_access(PORT_SF, b, 1'b0, 0, r, '0);
    end
    drain_ports();
  endtask

  // Fault populations
  static function void show_population(input string name);
    int count;
    count = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      if (cnm_fault_pkg::faults[id].size() == 0) continue;
      count++;
      cnm_fault_pkg::print_faults(id);
    end
    $display("population %s: %0d faulty arrays", name, count);
  endfunction

  static function void faulty_ids(output int ids[$]);
    ids.delete();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) if (cnm_fault_pkg::faults[id].size() != 0) ids.push_back(id);
  endfunction

  // Tests

  // Register command and status helpers
  static task wait_status(input int bit_index, input bit value, input int max_reads,
                          input string label);
    logic [31:0] data;
    for (int n = 0; n < max_reads; n++) begin
      reg_read(REG_STATUS, data);
      if (data[bit_index] == value) return;
    end
    fail($sformatf("%s: STATUS bit %0d did not become %0d", label, bit_index, value));
  endtask

  // Traffic on the arrays of a list: every row a fault touches, written and read back
  static task traffic_on(input int ids[$]);
    queue_fault_rows(ids);
    drain_ports();
  endtask

  static task queue_fault_rows(input int ids[$]);
    cnm_fault_pkg::fault_q_t flist;
    foreach (ids[i]) begin
      flist = cnm_fault_pkg::get_faults(ids[i]);
      foreach (flist[f]) begin
        for (int pass = 0; pass < 3; pass++) begin
          logic [DAT_BITS-1:0] data;
          data = (pass == 0) ? '1 : (pass == 1) ? '0 : random_word();
          if (flist[f].row < logical_rows(ids[i])) begin
            access_array(ids[i], 1'b1, flist[f].row, data);
            access_array(ids[i], 1'b0, flist[f].row, '0);
          end
        end
      end
      for (int r = 0; r < logical_rows(ids[i]); r += 37) access_array(ids[i], 1'b0, r, '0);
    end
  endtask

  static function void report_traffic(input string label);
    $display("%s: %0d reads checked, %0d not judged, %0d writes, %0d read errors", label,
             reads_checked, reads_unknown, writes_taken, read_errors);
  endfunction

  // Power-on with faults, register and result checks, traffic, resets of
  // each domain alone, and a power-on without BIST
  static task test_main();
    int ids[$];
    int ops;
    logic [31:0] data;
    logic [31:0] old_sel;
    logic [63:0] scan_out;
    bit ready_dropped;

    ops = short_run ? 300 : 3000;
    populate(1'b0);
    show_population("stated");
    faulty_ids(ids);
    u_h.u_efuse.erase_all();

    // a read and a write wait on bank 0 for the first ready cycle
    post_access(PORT_DAT, 0, 1'b0, 0, 3, '0);
    post_access(PORT_DAT, 0, 1'b1, 0, 3, '1);
    post_access(PORT_DAT, 0, 1'b0, 0, 3, '0);
    power_on(1'b1, "power-on with BIST");
    repeat (8) @(posedge u_h.clk);
    if (first_take_cycle != ready_cycle)
      fail($sformatf("first request taken in cycle %0d, func_ready in cycle %0d", first_take_cycle,
                     ready_cycle));
    check_status_after_power_on(1'b1, "power-on with BIST");
    if (short_run) begin
      check_array_list(ids, "power-on with BIST");
      check_arrays(0, 1, "power-on with BIST");
      check_arrays(NUM_ALL_ARRAYS - 2, NUM_ALL_ARRAYS - 1, "power-on with BIST");
    end else begin
      check_arrays(0, NUM_ALL_ARRAYS - 1, "power-on with BIST");
    end

    directed_traffic();
    random_traffic(ops);
    drain_ports();
    report_traffic("traffic");
    check_register_errors();

    // TAP reset alone in mid-access, TCK stopped while it is held
    reg_write(REG_SEL, 32'd5);
    old_sel = 32'd5;
    random_traffic(ops / 2);
    ready_dropped = 0;
    u_h.tap_write_cut(REG_SEL, 32'd77, $urandom_range(10, 160));
    u_h.u_tap.tck_stop();
    u_h.u_tap.trst_assert();
    for (int n = 0; n < 100; n++) begin
      @(posedge u_h.clk);
      if (u_h.func_ready !== 1'b1) ready_dropped = 1;
    end
    u_h.u_tap.trst_release();
    u_h.u_tap.tck_start();
    // Test-Logic-Reset holds IDCODE, so a DR scan straight away returns it
    tap_idle(1);
    u_h.tap_dr(32, '0, scan_out);
    if (scan_out[31:0] !== TAP_IDCODE) fail($sformatf("IDCODE after TAP reset %08h", scan_out[31:0]));
    reg_read(REG_SEL, data);
    if (data != old_sel && data != 32'd77) fail($sformatf("SEL %0d after TAP reset", data));
    if (ready_dropped) fail("func_ready dropped during TAP reset");
    reg_read(REG_STATUS, data);
    if (!data[ST_FUNC_READY] || data[ST_BUSY]) fail($sformatf("STATUS %08h after TAP reset", data));
    drain_ports();
    report_traffic("traffic across TAP reset");

    // clk reset alone in mid-traffic, then a power-on without BIST: TAP
    // refused during the reset and served right after it, every word 0 and
    // no results afterwards. The faults go first, as no analysis will run.
    random_traffic(ops);
    repeat (200) @(negedge u_h.clk);
    cnm_fault_pkg::clear_all_faults();
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = 1'b0;
    reg_read_refused(REG_ID, data);
    predict_power_on(1'b0);
    @(negedge u_h.clk);
    u_h.rst_n = 1'b1;
    reg_read(REG_ID, data);
    if (data !== REG_ID_VALUE) fail($sformatf("first TAP access after clk reset read ID %08h", data));
    wait_ready("power-on without BIST after clk reset");
    check_status_after_power_on(1'b0, "power-on without BIST");
    if (short_run) begin
      check_array_list(ids, "power-on without BIST");
    end else begin
      check_arrays(0, NUM_ALL_ARRAYS - 1, "power-on without BIST");
    end
    drain_ports();
    read_everything();
    report_traffic("traffic after clk reset");
    if (reads_checked == 0) fail("no read was judged");
  endtask

  // Refused accesses and commands, clamped fields, port strobe errors
  static task check_register_errors();
    logic [31:0] data;
    logic [31:0] expected;

    reg_read_refused(12'h0FF, data);
    reg_write(REG_BUDGET, 32'd0);
    reg_read(REG_BUDGET, data);
    if (data !== 32'd1) fail($sformatf("BUDGET written 0 reads %0d", data));
    reg_write(REG_BUDGET, 32'd40);
    reg_read(REG_BUDGET, data);
    if (data !== 32'd32) fail($sformatf("BUDGET written 40 reads %0d", data));
    reg_write(REG_BUDGET, 32'd16);

    // RUN with first > last is refused and leaves the ports alone
    reg_write(REG_RANGE, 32'h0000_0005);
    reg_write(REG_CTRL, 32'h1 << CTRL_RUN);
    reg_read(REG_STATUS, data);
    mask_transient(data);
    expected = 32'h1 << ST_CMD_ERR | 32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE;
    if (data !== expected) fail($sformatf("STATUS %08h after a refused RUN, expected %08h", data, expected));
    reg_write(REG_STATUS, 32'h1 << ST_CMD_ERR);
    reg_write(REG_RANGE, 32'h0000_B300);

    // two strobes write nothing and set PORT_ERR
    post_raw_strobe(PORT_TAG, 2, 4'b0110, 9, '1);
    post_raw_strobe(PORT_SF, 5, 4'b0011, 9, '1);
    post_access(PORT_TAG, 2, 1'b0, 0, 9, '0);
    post_access(PORT_SF, 5, 1'b0, 0, 9, '0);
    drain_ports();
    reg_read(REG_STATUS, data);
    mask_transient(data);
    expected = 32'h1 << ST_PORT_ERR | 32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE;
    if (data !== expected) fail($sformatf("STATUS %08h after strobe errors, expected %08h", data, expected));
    reg_write(REG_STATUS, 32'h1 << ST_PORT_ERR);
    reg_read(REG_STATUS, data);
    if (data[ST_PORT_ERR] !== 1'b0) fail("PORT_ERR not cleared by writing 1");
  endtask

  // Cycles of the power-on flow with a stated population. With +LBIST the
  // flow also runs the logic BIST session of the strap, whose cycles the
  // 150,000-cycle limit does not cover, so they are reported beside it.
  static task test_poweron_cycles();
    string population;
    int ids[$];
    bit lbist;
    logic [31:0] data;
    if (!$value$plusargs("POP=%s", population)) population = "stated";
    lbist = $test$plusargs("LBIST");
    populate(population == "column");
    show_population(population);
    faulty_ids(ids);
    u_h.u_efuse.erase_all();
    u_h.lbist_on_reset = lbist;
    power_on(1'b1, "power-on");
    $display("POWERON cycles=%0d population=%s%s", poweron_cycles, population,
             lbist ? " with the logic BIST session" : "");
    if (!lbist && poweron_cycles > POWERON_LIMIT)
      fail($sformatf("power-on took %0d cycles, limit %0d", poweron_cycles, POWERON_LIMIT));
    if (lbist) begin
      reg_read(REG_LBIST_BASE + REG_ADDR_W'(LBIST_STATUS), data);
      if (data !== (32'h1 << LBIST_ST_DONE | 32'h1 << LBIST_ST_PASS | 32'h1 << LBIST_ST_POWERON))
        fail($sformatf("LBIST_STATUS %08h after the power-on session", data));
      reg_read(REG_LBIST_BASE + REG_ADDR_W'(LBIST_SIG1), data);
      if (data !== `CNM_CC_LBIST_EXPECT)
        fail($sformatf("SIG1 %08h after the power-on session, expected %08h", data,
                       `CNM_CC_LBIST_EXPECT));
    end
    check_status_after_power_on(1'b1, "power-on");
    check_array_list(ids, "power-on");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Arrays repaired from fuses: no retest and no new fuse record
  static task test_fused_no_refuse();
    int ids[$];
    int clean_cycles;
    logic [31:0] data;
    logic [31:0] slots[NUM_FUSE_RECORDS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    preset_record(0, FREC_ROW, 37, 1, 200);
    preset_record(1, FREC_COL, 37, 0, 17);
    preset_record(2, FREC_ROW, 140, 0, 5);
    preset_record(3, FREC_COL, 170, 0, 33);
    ids = '{37, 140, 170};

    power_on(1'b1, "fused arrays without faults");
    clean_cycles = poweron_cycles;
    check_status_after_power_on(1'b1, "fused arrays without faults");
    check_array_list(ids, "fused arrays without faults");

    stuck_at(37, 200, 5, 1'b1);
    stuck_at(37, 200, 90, 1'b0);
    stuck_column(37, 17, 1'b1);
    stuck_at(140, 5, 50, 1'b1);
    stuck_at(170, 10, 33, 1'b1);
    stuck_at(170, 99, 33, 1'b0);
    for (int round = 1; round <= 2; round++) begin
      string label;
      label = $sformatf("fused power-on %0d", round);
      power_on(1'b1, label);
      check_status_after_power_on(1'b1, label);
      check_array_list(ids, label);
      if (poweron_cycles > clean_cycles + 1000)
        fail($sformatf("%s took %0d cycles, %0d without faults: a retest ran", label,
                       poweron_cycles, clean_cycles));
      for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = u_h.u_efuse.peek(s);
      reg_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
      wait_status(ST_FUSE_DONE, 1'b1, 200, label);
      reg_read(REG_STATUS, data);
      if (data[ST_FUSE_BUSY] || data[ST_FUSE_ERR] || data[ST_FUSE_FULL] || data[ST_CMD_ERR])
        fail($sformatf("%s: STATUS %08h after FUSE_PROG", label, data));
      reg_write(REG_STATUS, 32'h1 << ST_FUSE_DONE);
      reg_read(REG_FUSE, data);
      if (data[7:0] != 8'd4) fail($sformatf("%s: FUSE slots used %0d after FUSE_PROG", label, data[7:0]));
      for (int s = 0; s < NUM_FUSE_RECORDS; s++)
        if (u_h.u_efuse.peek(s) !== slots[s]) fail($sformatf("%s: fuse slot %0d changed", label, s));
      traffic_on(ids);
    end
    report_traffic("traffic");
  endtask

  // A later row map for a row that another spare holds clears the older entry
  static task test_row_map_override();
    int ids[$];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    preset_record(0, FREC_ROW, 21, 0, 300);
    preset_record(1, FREC_ROW, 21, 1, 300);
    ids = '{21};
    stuck_at(21, 300, 7, 1'b1);
    stuck_at(21, 300, 64, 1'b0);
    stuck_at(21, DAT_ROWS + 0, 9, 1'b1);
    stuck_at(21, DAT_ROWS + 0, 100, 1'b0);
    stuck_at(21, DAT_ROWS + 0, 127, 1'b1);

    power_on(1'b0, "row map override without BIST");
    check_status_after_power_on(1'b0, "row map override without BIST");
    if (img_start[21].spare[0].valid || !img_start[21].spare[1].valid)
      fail("model: the older row map was not cleared");
    check_array_list(ids, "row map override without BIST");
    traffic_on(ids);

    power_on(1'b1, "row map override with BIST");
    check_status_after_power_on(1'b1, "row map override with BIST");
    check_array_list(ids, "row map override with BIST");
    read_arrays(21, 21, results, images);
    if (!results[21].spare_bad[0]) fail("spare 0 of array 21 not reported bad");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Fuse programming, then a power-on without BIST that uses the fused repair
  static task test_fuse_program();
    int ids[$];
    int others[$];
    int count;
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    img_entry_t after[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    stuck_at(10, 40, 3, 1'b1);
    stuck_at(10, 41, 100, 1'b0);
    stuck_column(10, 77, 1'b1);
    stuck_at(100, DAT_ROWS + 3, 5, 1'b1);
    stuck_at(100, 7, DAT_BITS, 1'b0);
    stuck_at(100, 7, 9, 1'b1);
    transition(130, 20, 50, 1'b1);
    stuck_at(130, 21, 51, 1'b0);
    stuck_at(175, 127, 0, 1'b1);
    cf_inv(175, 3, 4, 1'b1, 90, 12);
    faulty_ids(ids);

    power_on(1'b1, "power-on before programming");
    check_status_after_power_on(1'b1, "power-on before programming");
    check_array_list(ids, "power-on before programming");
    others = '{0, 11, 101, 131, 174};
    check_array_list(others, "power-on before programming");
    // arrays without faults hold no candidate, so the model's image stands in for them
    read_array_list(ids, results, images);
    count = program_records(images, expected);
    $display("expecting %0d fuse records", count);
    if (count == 0) fail("no fuse candidate to program");

    reg_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, 1'b1, 400, "programming");
    reg_read(REG_STATUS, data);
    if (data[ST_FUSE_BUSY] || data[ST_FUSE_ERR] || data[ST_FUSE_FULL] || data[ST_CMD_ERR])
      fail($sformatf("STATUS %08h after FUSE_PROG", data));
    reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != count || data[15:8] != 0) fail($sformatf("FUSE %08h after programming", data));
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) begin
      if (s < count && !record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf("fuse slot %0d holds %08h, expected %08h", s, u_h.u_efuse.peek(s), expected[s]));
      if (s >= count && u_h.u_efuse.peek(s) != '0) fail($sformatf("fuse slot %0d written", s));
    end
    read_array_list(ids, results, after);
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      img_entry_t want;
      want = images[id];
      for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
        if (want.spare[s].cand) begin
          want.spare[s].cand = 1'b0;
          if (!want.retired[s]) want.spare[s].fused = 1'b1;
        end
      end
      if (want.col.cand) begin
        want.col.cand = 1'b0;
        want.col.fused = 1'b1;
      end
      if (after[id].retired != want.retired || after[id].col != want.col ||
          after[id].spio_retired != want.spio_retired)
        fail($sformatf("array %0d image %016h after programming, expected %016h", id, after[id], want));
      for (int s = 0; s < NUM_SPARE_ROWS; s++)
        if (!want.retired[s] && after[id].spare[s] != want.spare[s])
          fail($sformatf("array %0d image %016h after programming, expected %016h", id, after[id],
                         want));
    end

    power_on(1'b0, "power-on from programmed fuses");
    check_status_after_power_on(1'b0, "power-on from programmed fuses");
    check_array_list(ids, "power-on from programmed fuses");
    check_array_list(others, "power-on from programmed fuses");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Two arrays of lane 3 (bank 0 ways 3 and 7), three single-cell fails each
  static task test_shared_lane();
    int ids[$];
    int others[$];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    stuck_at(3, 10, 20, 1'b1);
    stuck_at(3, 100, 40, 1'b0);
    stuck_at(3, 200, 60, 1'b1);
    stuck_at(7, 11, 21, 1'b0);
    stuck_at(7, 101, 41, 1'b1);
    transition(7, 201, 61, 1'b0);
    ids = '{3, 7};
    if (lane_of(3) != lane_of(7)) fail("model: arrays 3 and 7 are not on one lane");
    power_on(1'b1, "shared lane");
    check_status_after_power_on(1'b1, "shared lane");
    others = '{2, 4, 6, 8, 11, 35};
    check_array_list(ids, "shared lane");
    check_array_list(others, "shared lane");
    foreach (ids[i]) if (!retested[ids[i]]) fail($sformatf("model: array %0d needs no retest", ids[i]));
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Faults that change between the first run and the retest. March C-
  // writes every row five times a run, so a window of [0, 6) row writes is
  // the first run and [6, 11) the retest.
  static task test_transient();
    int ids[$];
    int count;
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    windowed(40, 100, 5, 1, 0, 6);
    windowed(41, 10, 7, 0, 0, 6);
    windowed(41, 20, 9, 1, 6, 11);
    stuck_at(42, 30, 11, 1'b1);
    windowed(42, 40, 13, 0, 0, 6);
    stuck_at(43, 50, 15, 1'b0);
    windowed(43, 60, 17, 1, 6, 11);
    windowed(140, 9, 4, 0, 0, 6);
    windowed(140, 7, 3, 1, 6, 11);
    stuck_at(45, 200, 3, 1'b0);
    for (int row = 300; row <= 305; row++) windowed(45, row, 90, 1, 0, 6);
    ids = '{40, 41, 42, 43, 45, 140};

    power_on(1'b1, "transient");
    check_status_after_power_on(1'b1, "transient");
    check_array_list(ids, "transient");
    check_arrays(39, 39, "transient");
    foreach (ids[i]) if (!retested[ids[i]]) fail($sformatf("model: array %0d needs no retest", ids[i]));
    reg_read(REG_STATUS, data);
    if (!data[ST_TRANSIENT]) fail($sformatf("STATUS %08h without TRANSIENT", data));

    // What the repeat-run rule makes of each array, independently of the model
    read_array_list(ids, results, images);
    if (!results[40].tested || results[40].failed || !results[40].transient || results[40].hard ||
        results[40].repaired || results[40].fail_count != 0)
      fail($sformatf("first-run-only fault: result %08h", results[40]));
    if (!results[41].transient || results[41].hard || results[41].rows_used != 1)
      fail($sformatf("fault moved between runs: result %08h", results[41]));
    if (!results[42].hard || !results[42].transient || results[42].rows_used != 1)
      fail($sformatf("hard fault and first-run fault: result %08h", results[42]));
    if (!results[43].hard || !results[43].transient || results[43].rows_used != 2)
      fail($sformatf("hard fault and retest-only fault: result %08h", results[43]));
    if (!results[45].hard || !results[45].transient || results[45].rows_used != 1 ||
        results[45].spio_used || images[45].col.valid)
      fail($sformatf("first-run column dropped, hard row kept: result %08h image %016h",
                     results[45], images[45]));
    if (!results[140].transient || results[140].hard)
      fail($sformatf("tag array with a moved fault: result %08h", results[140]));

    // Only the hard rows of arrays 42, 43 and 45 become fuse records
    count = program_records(images, expected);
    if (count != 3)
      fail($sformatf("%0d fuse candidates, expected the hard rows of 42, 43 and 45", count));
    reg_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, 1'b1, 400, "transient programming");
    reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != count || data[15:8] != 0) fail($sformatf("FUSE %08h after programming", data));
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf("fuse slot %0d holds %08h, expected %08h", s, u_h.u_efuse.peek(s), expected[s]));

    power_on(1'b0, "transient fuses without BIST");
    check_status_after_power_on(1'b0, "transient fuses without BIST");
    check_array_list(ids, "transient fuses without BIST");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // A column excluded in the first run and replaced by a spare row in the
  // retest. Row 30 of array 44 fails in both runs and rows 31 to 35 of the
  // same column in the first run only, so the first run needs the column and
  // the retest one spare row, which covers a hard cell.
  static task test_transient_column();
    int ids[$];
    int count;
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    stuck_at(44, 30, 11, 1'b1);
    for (int row = 31; row <= 35; row++) windowed(44, row, 11, 1, 0, 6);
    ids = '{44};

    power_on(1'b1, "column transient");
    check_status_after_power_on(1'b1, "column transient");
    check_array_list(ids, "column transient");
    foreach (ids[i]) if (!retested[ids[i]]) fail($sformatf("model: array %0d needs no retest", ids[i]));
    reg_read(REG_STATUS, data);
    if (!data[ST_TRANSIENT]) fail($sformatf("STATUS %08h without TRANSIENT", data));

    // Independently of the model: the hard row is a candidate, the column is not kept
    read_array_list(ids, results, images);
    if (!results[44].hard || !results[44].transient || results[44].rows_used != 1 ||
        results[44].spio_used || images[44].col.valid)
      fail($sformatf("first-run column replaced by a hard row: result %08h image %016h",
                     results[44], images[44]));

    count = program_records(images, expected);
    if (count != 1) fail($sformatf("%0d fuse candidates, expected the hard row of 44", count));
    reg_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, 1'b1, 400, "column transient programming");
    reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != count || data[15:8] != 0) fail($sformatf("FUSE %08h after programming", data));
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf("fuse slot %0d holds %08h, expected %08h", s, u_h.u_efuse.peek(s), expected[s]));

    power_on(1'b0, "column transient fuses without BIST");
    check_status_after_power_on(1'b0, "column transient fuses without BIST");
    check_array_list(ids, "column transient fuses without BIST");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Fuse programming of the candidates that the model expects from the
  // image entries, then a power-on without BIST and traffic on the fault rows
  static task program_and_restart(input int ids[$], input int want_count, input string label);
    int count;
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    read_array_list(ids, results, images);
    count = program_records(images, expected);
    if (count != want_count)
      fail($sformatf("%s: %0d fuse candidates, expected %0d", label, count, want_count));
    reg_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, 1'b1, 400, {label, " programming"});
    reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != count || data[15:8] != 0)
      fail($sformatf("%s: FUSE %08h after programming", label, data));
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) begin
      if (s < count && !record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf("%s: fuse slot %0d holds %08h, expected %08h", label, s, u_h.u_efuse.peek(s),
                       expected[s]));
      if (s >= count && u_h.u_efuse.peek(s) != '0)
        fail($sformatf("%s: fuse slot %0d written", label, s));
    end

    power_on(1'b0, {label, " fuses without BIST"});
    check_status_after_power_on(1'b0, {label, " fuses without BIST"});
    check_array_list(ids, {label, " fuses without BIST"});
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // The reverse of top_transient_column. Row 30 of array 46 fails in both
  // runs, alone in the first run, so that run takes a spare row. Rows 31 to
  // 35 of the same column fail in the retest only, which then needs the
  // column. The kept column covers the hard cell and is the fuse candidate,
  // and the dropped spare row makes the array transient.
  static task test_transient_row_column();
    int ids[$];
    logic [31:0] data;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    stuck_at(46, 30, 11, 1'b1);
    for (int row = 31; row <= 35; row++) windowed(46, row, 11, 1, 6, 11);
    ids = '{46};

    power_on(1'b1, "row then column");
    check_status_after_power_on(1'b1, "row then column");
    check_array_list(ids, "row then column");
    if (!retested[46]) fail("model: array 46 needs no retest");
    reg_read(REG_STATUS, data);
    if (!data[ST_TRANSIENT]) fail($sformatf("STATUS %08h without TRANSIENT", data));

    // Independently of the model: the column is kept as a candidate, no spare row
    read_array_list(ids, results, images);
    if (!results[46].hard || !results[46].transient || results[46].rows_used != 0 ||
        !results[46].spio_used || !images[46].col.valid || images[46].col.idx != 11 ||
        !images[46].col.cand)
      fail($sformatf("first-run row replaced by a hard column: result %08h image %016h",
                     results[46], images[46]));
    program_and_restart(ids, 1, "row then column");
  endtask

  // Both runs exclude column 11 as a new column, so each run counts every
  // cell of it as failing and the column is hard, in array 47 with a cell
  // that fails in both runs and in array 62 without one. Row 50 of array 63
  // fails in two columns in each run, other ones each time, so both runs
  // count the whole row and its spare is hard.
  static task test_transient_same_column();
    int ids[$];
    logic [31:0] data;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    stuck_at(47, 30, 11, 1'b1);
    for (int row = 31; row <= 35; row++) windowed(47, row, 11, 1, 0, 6);
    for (int row = 40; row <= 44; row++) windowed(47, row, 11, 1, 6, 11);
    for (int row = 31; row <= 35; row++) windowed(62, row, 11, 1, 0, 6);
    for (int row = 40; row <= 44; row++) windowed(62, row, 11, 1, 6, 11);
    windowed(63, 50, 3, 1, 0, 6);
    windowed(63, 50, 4, 1, 0, 6);
    windowed(63, 50, 5, 1, 6, 11);
    windowed(63, 50, 6, 1, 6, 11);
    ids = '{47, 62, 63};

    power_on(1'b1, "same column");
    check_status_after_power_on(1'b1, "same column");
    check_array_list(ids, "same column");
    foreach (ids[i]) if (!retested[ids[i]]) fail($sformatf("model: array %0d needs no retest", ids[i]));

    read_array_list(ids, results, images);
    if (!results[47].hard || results[47].transient || results[47].rows_used != 0 ||
        !results[47].spio_used || !images[47].col.valid || images[47].col.idx != 11 ||
        !images[47].col.cand)
      fail($sformatf("column with a hard cell in both runs: result %08h image %016h",
                     results[47], images[47]));
    if (!results[62].hard || results[62].transient || results[62].rows_used != 0 ||
        !results[62].spio_used || !images[62].col.valid || images[62].col.idx != 11 ||
        !images[62].col.cand)
      fail($sformatf("column without a common cell: result %08h image %016h", results[62],
                     images[62]));
    if (!results[63].hard || results[63].transient || results[63].rows_used != 1 ||
        results[63].spio_used)
      fail($sformatf("row with other bits failing in each run: result %08h image %016h",
                     results[63], images[63]));
    program_and_restart(ids, 3, "same column");
  endtask

  // Retests at budget 16 of the arrays at session positions 0 and 33
  // (bank 0 ways 0 and 5, lanes 0 and 1), each right after its own session
  static task test_r19_retest();
    int ids[$];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    stuck_at(0, 77, 8, 1'b1);
    stuck_at(0, 77, 100, 1'b0);
    stuck_at(5, 300, 90, 1'b0);
    stuck_at(5, 301, 91, 1'b1);
    ids = '{0, 5};
    power_on(1'b1, "positions 0 and 33");
    check_status_after_power_on(1'b1, "positions 0 and 33");
    check_array_list(ids, "positions 0 and 33");
    check_arrays(1, 4, "positions 0 and 33");
    read_array_list(ids, results, images);
    foreach (ids[i]) begin
      if (!results[ids[i]].hard || results[ids[i]].transient)
        fail($sformatf("array %0d: result %08h, a hard fault must stay hard", ids[i], results[ids[i]]));
    end
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Lane overflow at positions 0 and 64 (bank 0 ways 0 and 8, both lane 0).
  // The two fail with two bits in four consecutive rows and the next seven
  // positions of their sessions in two rows, more reports than the analysis
  // takes at once. The two must rerun in separate sessions. Four rows in
  // every array make the rerun pairs overflow too (top_overflow_pairs).
  static task test_r19_overflow();
    int ids[$];
    int id;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    for (int base = 0; base <= 64; base += 64) begin
      for (int p = base; p < base + 8; p++) begin
        id = array_at(ARR_DAT, p);
        ids.push_back(id);
        for (int r = 200; r < ((p % 64 == 0) ? 204 : 202); r++) begin
          stuck_at(id, r, 3 + p % 8, 1'b1);
          stuck_at(id, r, 70 + p % 8, 1'b0);
        end
      end
    end
    power_on(1'b1, "overflow at positions 0 and 64");
    if (!seen_overflow[0] || !seen_overflow[8])
      fail($sformatf("positions 0 and 64 did not both overflow (reruns of %s)",
                     set_string(seen_overflow)));
    $display("POWERON cycles=%0d with overflow reruns", poweron_cycles);
    check_status_after_power_on(1'b1, "overflow at positions 0 and 64");
    check_array_list(ids, "overflow at positions 0 and 64");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // Positions 0 to 3 fail with two bits in four consecutive rows, so they
  // overflow in their first run and again in their rerun pairs, and each
  // then runs alone, the earlier one first, before the next pair
  static task test_overflow_pairs();
    int ids[$];
    int id;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    for (int p = 0; p < 4; p++) begin
      id = array_at(ARR_DAT, p);
      ids.push_back(id);
      for (int r = 300; r < 304; r++) begin
        stuck_at(id, r, 10 + p, 1'b0);
        stuck_at(id, r, 90 + p, 1'b1);
      end
    end
    power_on(1'b1, "overflow in rerun pairs");
    if (seen_pair_overflow == '0) fail("no rerun pair overflowed");
    check_status_after_power_on(1'b1, "overflow in rerun pairs");
    check_array_list(ids, "overflow in rerun pairs");
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  // ELEM writes while a RUN is busy are refused and change nothing, and an
  // ALGO write is stored but not used, so the retests of the run use the
  // table and element count it started with
  static task test_elem_table();
    march_elem_t elems[MAX_ELEMS];
    march_elem_t other;
    logic [31:0] data;
    int ids[$];
    int polls;
    foreach (elems[e]) elems[e] = '0;
    elems[0] = elem(1, DIR_EITHER, OP_W0);
    elems[1] = elem(2, DIR_UP, OP_R0, OP_W1);
    elems[2] = elem(2, DIR_UP, OP_R1, OP_W0);
    elems[3] = elem(2, DIR_DOWN, OP_R0, OP_W1);
    elems[4] = elem(2, DIR_DOWN, OP_R1, OP_W0);
    elems[5] = elem(1, DIR_EITHER, OP_R0);
    other = elem(1, DIR_UP, OP_W1);
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    power_on(1'b0, "element table power-on");
    stuck_at(20, 33, 44, 1'b1);
    stuck_at(20, 34, 45, 1'b0);
    stuck_at(29, 400, 2, 1'b1);
    ids = '{20, 29};

    for (int e = 0; e < 6; e++) reg_write(REG_ELEM0 + REG_ADDR_W'(e), elems[e]);
    reg_write(REG_ALGO, 32'(6 << 4 | ALG_TABLE));
    reg_write(REG_BGSEL, 32'h1);
    reg_write(REG_BUDGET, 32'd16);
    reg_write(REG_RANGE, 32'h0000_1F00);
    run_first = 0;
    run_last = 31;
    set_session_params(0, 31, 16, ALG_TABLE, NUM_BG'(1), 1'b0, elems, 6);
    model_run();

    cnm_fault_pkg::activity_start();
    u_h.offline_active = 1;
    reg_write(REG_CTRL, 32'h1 << CTRL_RUN);
    reg_read(REG_STATUS, data);
    if (!data[ST_BUSY]) fail($sformatf("STATUS %08h right after RUN", data));
    for (int e = 0; e < 6; e++) reg_write_refused(REG_ELEM0 + REG_ADDR_W'(e), other);
    reg_write(REG_ALGO, 32'(1 << 4 | ALG_TABLE));
    reg_read(REG_ALGO, data);
    if (data !== 32'(1 << 4 | ALG_TABLE)) fail($sformatf("ALGO reads %08h after a write while busy", data));
    for (int e = 0; e < 6; e++) begin
      reg_read(REG_ELEM0 + REG_ADDR_W'(e), data);
      if (data !== elems[e]) fail($sformatf("ELEM%0d reads %08h while busy, written %08h", e, data, elems[e]));
    end
    reg_read(REG_STATUS, data);
    if (!data[ST_BUSY]) fail("the run ended before the ELEM writes were all made, lengthen it");
    polls = 0;
    do begin
      reg_read(REG_STATUS, data);
      polls++;
    end while (!data[ST_RUN_DONE] && polls < 400);
    if (!data[ST_RUN_DONE]) fail("RUN_DONE not set");
    repeat (4) @(posedge u_h.clk);
    cnm_fault_pkg::activity_stop($realtime);
    u_h.offline_active = 0;
    check_session_log("element table run");
    foreach (ids[i]) if (!retested[ids[i]]) fail($sformatf("model: array %0d needs no retest", ids[i]));
    check_arrays(0, 31, "element table run");
    reg_write(REG_STATUS, 32'h1 << ST_RUN_DONE | 32'h1 << ST_UNREPAIRABLE | 32'h1 << ST_TRANSIENT);

    // Once idle, the table takes writes again
    reg_write(REG_ELEM0, other);
    reg_read(REG_ELEM0, data);
    if (data !== other) fail($sformatf("ELEM0 reads %08h after an idle write of %08h", data, other));
    traffic_on(ids);
    report_traffic("traffic");
  endtask

  static task run(input string name);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    short_run = $test$plusargs("SHORT");
    u_h.u_bfm.log_completed = 1'b0;
    port_checks = 1'b1;
    void'($urandom(seed));
    if (!signature_selftest()) fail("reference signature unit fails the worked example");

    // The TAP model raises TRST at time 0, so it is pulled low after that
    @(negedge u_h.clk);
    u_h.u_tap.trst_assert();
    repeat (5) @(negedge u_h.tck);
    u_h.u_tap.trst_release();
    u_h.tap_idle(1);
    repeat (4) @(negedge u_h.clk);
    if (cnm_fault_pkg::arrays_registered() != NUM_ALL_ARRAYS) begin
      fail($sformatf("only %0d of %0d arrays have fault-injecting macro models",
                     cnm_fault_pkg::arrays_registered(), NUM_ALL_ARRAYS));
      u_h.finish_test();
    end

    case (name)
      "top_main", "top_main_short": test_main();
      "top_poweron_cycles", "top_poweron_cycles_column", "top_poweron_cycles_lbist":
      test_poweron_cycles();
      "top_fused_no_refuse": test_fused_no_refuse();
      "top_row_map_override": test_row_map_override();
      "top_fuse_program": test_fuse_program();
      "top_shared_lane": test_shared_lane();
      "top_transient": test_transient();
      "top_transient_column": test_transient_column();
      "top_transient_row_column": test_transient_row_column();
      "top_transient_same_column": test_transient_same_column();
      "top_r19_retest": test_r19_retest();
      "top_r19_overflow": test_r19_overflow();
      "top_overflow_pairs": test_overflow_pairs();
      "top_elem_table": test_elem_table();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (read_errors > 0) fail($sformatf("%0d read errors", read_errors));
  endtask

endclass
