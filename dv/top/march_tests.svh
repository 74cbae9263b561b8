// March runs of the factory build checked at the macro pins
class march_tests;

  localparam int unsigned INIT_BUDGET = 16;
  localparam int unsigned POWERON_TIMEOUT = 300_000;
  localparam int unsigned RESET_CYCLES = 16;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // Register access
  static task reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    u_h.tap_read(addr, data);
  endtask

  static task reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    u_h.tap_write(addr, data);
  endtask

  // Configuration registers are written only when they change
  static logic [31:0] shadow[REG_ELEM0 + MAX_ELEMS];

  static function void reset_shadow();
    foreach (shadow[a]) shadow[a] = '0;
    shadow[REG_BUDGET] = 32'd16;
    shadow[REG_ALGO] = 32'd2;
    shadow[REG_BGSEL] = 32'd1;
    shadow[REG_RANGE] = 32'h0000_b300;
  endfunction

  static task write_config(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    if (shadow[addr] != data) reg_write(addr, data);
    shadow[addr] = data;
  endtask

  // One REGACC scan, repeated while its capture shows the previous access in
  // flight. Returns the status and read data of that previous access.
  static task scan_taken(input logic write, input logic [REG_ADDR_W-1:0] addr,
                         input logic [31:0] wdata, output logic [TAP_STATUS_W-1:0] status,
                         output logic [31:0] rdata);
    int unsigned tries;
    tries = 0;
    do begin
      u_h.tap_scan(write, addr, wdata, status, rdata);
      tries++;
    end while (status[TAP_ST_BUSY] && tries < 100);
    if (status[TAP_ST_BUSY]) fail($sformatf("register access to 0x%03h never taken", addr));
  endtask

  // RESULT of a list of arrays with two scans each: the SEL write of the next
  // array captures the RESULT read of the one before
  static task read_results(input cnm_march_gen_pkg::uint_q_t ids, output logic [31:0] results[$]);
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    results.delete();
    foreach (ids[i]) begin
      scan_taken(1'b1, REG_SEL, 32'(ids[i]), status, rdata);
      if (i > 0) begin
        if (!status[TAP_ST_DONE] || status[TAP_ST_ERR]) begin
          fail($sformatf("RESULT read of array %0d: status %03b", ids[i-1], status));
        end
        results.push_back(rdata);
      end
      scan_taken(1'b0, REG_RESULT, '0, status, rdata);
      if (!status[TAP_ST_DONE] || status[TAP_ST_ERR]) begin
        fail($sformatf("SEL write of array %0d: status %03b", ids[i], status));
      end
    end
    scan_taken(1'b0, REG_ID, '0, status, rdata);
    if (!status[TAP_ST_DONE] || status[TAP_ST_ERR]) begin
      fail($sformatf("RESULT read of the last array: status %03b", status));
    end
    results.push_back(rdata);
    shadow[REG_SEL] = 32'(ids[ids.size()-1]);
  endtask

  // Power-on without BIST
  // The initialization sweep is checked at the pins: every row of every array
  // written once with 0, at most the default budget at once.
  static task power_on();
    logic [31:0] status;
    logic [31:0] poweron;
    longint unsigned rise_cycle;
    longint unsigned release_cycle;
    arr_type_e kind;
    int unsigned missing;
    cnm_march_gen_pkg::elem_q_t no_elems;

    mon_mode = MON_OFF;
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = 1'b0;

    // The model drives TRST high at time 0, so assert it after that
    @(posedge u_h.clk);
    u_h.u_tap.trst_assert();
    repeat (RESET_CYCLES) @(posedge u_h.clk);
    u_h.u_tap.trst_release();
    reset_run_stats();
    reset_shadow();
    foreach (tested_since_reset[id]) tested_since_reset[id] = 1'b0;
    budget_limit = INIT_BUDGET;

    @(negedge u_h.clk);
    mon_mode = MON_INIT;
    cnm_fault_pkg::activity_start();
    u_h.rst_n = 1'b1;
    @(posedge u_h.clk);
    release_cycle = u_h.cycle;
    while (!u_h.func_ready && u_h.cycle < release_cycle + POWERON_TIMEOUT) @(posedge u_h.clk);
    cnm_fault_pkg::activity_stop($realtime);
    if (!u_h.func_ready) begin
      fail($sformatf("func_ready still low %0d cycles after reset", POWERON_TIMEOUT));
      u_h.finish_test();
    end
    rise_cycle = u_h.cycle;
    check_session_order(0, NUM_ALL_ARRAYS - 1, INIT_BUDGET, ALG_INIT, 13'h1, no_elems, "power-on");
    @(negedge u_h.clk);
    mon_mode = MON_FUNC;

    missing = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      kind = cnm_march_gen_pkg::kind_of(id);
      if (init_count[id] != cnm_march_gen_pkg::depth(kind)) begin
        missing++;
        fail($sformatf("array %0d: %0d of %0d rows swept at power-on", id, init_count[id],
                       cnm_march_gen_pkg::depth(kind)));
      end
    end
    if (rise_cycle < last_op_cycle + cnm_ref_pkg::chain_length()) begin
      fail($sformatf("func_ready %0d cycles after the last sweep write, faster than a chain load",
                     rise_cycle - last_op_cycle));
    end
    $display("power-on: sweep in %0d cycles, at most %0d arrays at once, func_ready after %0d cycles",
             last_op_cycle - first_op_cycle + 1, max_active, rise_cycle - release_cycle);

    u_h.tap_logic_reset();
    reg_read(REG_STATUS, status);
    if (!status[ST_FUNC_READY] || !status[ST_POWERON_DONE] || status[ST_BUSY]) begin
      fail($sformatf("STATUS after power-on %h", status));
    end
    reg_read(REG_POWERON, poweron);
    if (longint'(poweron) + 1 < rise_cycle - release_cycle ||
        longint'(poweron) > rise_cycle - release_cycle + 1) begin
      fail($sformatf("POWERON %0d, func_ready rose %0d cycles after reset", poweron,
                     rise_cycle - release_cycle));
    end
    if (obs_q.size() != 0) fail($sformatf("%0d macro operations after power-on", obs_q.size()));
    obs_q.delete();
  endtask

  // Sessions seen at the macros against the reference model's plan for a
  // run without failures
  static function void check_session_order(input int unsigned first, input int unsigned last,
                                           input int unsigned budget, input march_alg_e alg,
                                           input logic [12:0] bgsel, input cnm_march_gen_pkg::elem_q_t elems,
                                           input string label);
    march_elem_t table_elems[MAX_ELEMS];
    string msg;
    foreach (table_elems[e]) table_elems[e] = (e < elems.size()) ? elems[e] : '0;
    cnm_ref_pkg::plan_run(first, last, budget, '0, '0);
    msg = cnm_ref_pkg::check_sessions(cnm_fault_pkg::activity, alg, bgsel, table_elems, elems.size());
    if (msg != "") fail($sformatf("%s: %s", label, msg));
    else $display("%s: %0d sessions in the planned order", label, cnm_ref_pkg::plan.size());
  endfunction

  // One on-demand run, checked at the pins against the generator
  typedef struct {
    march_alg_e alg;
    bit row_fast;
    cnm_march_gen_pkg::elem_q_t table_elems;
    logic [12:0] bgsel;
    int unsigned first;
    int unsigned last;
    int unsigned budget;
  } run_cfg_t;

  static function run_cfg_t run_cfg(input march_alg_e alg, input int unsigned first,
                                    input int unsigned last);
    run_cfg_t cfg;
    cfg.alg = alg;
    cfg.row_fast = 1'b0;
    cfg.bgsel = 13'h1;
    cfg.first = first;
    cfg.last = last;
    cfg.budget = 16;
    return cfg;
  endfunction

  static longint unsigned run_cycles;
  static task run(input run_cfg_t cfg, input string label);
    u_h.offline_active = 1'b1;
    run_body(cfg, label);
    u_h.offline_active = 1'b0;
  endtask

  static task run_body(input run_cfg_t cfg, input string label);
    logic [31:0] status;
    cnm_march_gen_pkg::elem_q_t elems;
    int unsigned polls;
    int unsigned in_range_count;
    longint unsigned start_cycle;
    int unsigned base_gap;

    // Program
    write_config(REG_BUDGET, 32'(cfg.budget));
    write_config(REG_ALGO, {23'd0, 5'(cfg.table_elems.size()), cfg.row_fast, cfg.alg});
    write_config(REG_BGSEL, 32'(cfg.bgsel));
    write_config(REG_RANGE, {16'd0, 8'(cfg.last), 8'(cfg.first)});
    foreach (cfg.table_elems[e]) write_config(REG_ELEM0 + REG_ADDR_W'(e), cfg.table_elems[e]);
    reg_write(REG_STATUS, 32'h1 << ST_RUN_DONE);

    // Expected operations
    elems = (cfg.alg == ALG_TABLE) ? cfg.table_elems : cnm_march_gen_pkg::rom_algorithm(cfg.alg);
    exp_list[ARR_DAT] = cnm_march_gen_pkg::expected_ops(ARR_DAT, elems, cfg.row_fast, cfg.bgsel);
    exp_list[ARR_TAG] = cnm_march_gen_pkg::expected_ops(ARR_TAG, elems, cfg.row_fast, cfg.bgsel);
    exp_list[ARR_SF] = cnm_march_gen_pkg::expected_ops(ARR_SF, elems, cfg.row_fast, cfg.bgsel);
    exp_list[ARR_SPARE] = cnm_march_gen_pkg::expected_ops(ARR_SPARE, elems, cfg.row_fast, cfg.bgsel);
    in_range_count = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      in_range[id] = (id >= cfg.first && id <= cfg.last);
      if (in_range[id]) begin
        in_range_count++;
        tested_since_reset[id] = 1'b1;
      end
    end
    range_first = cfg.first;
    if (obs_q.size() != 0) fail($sformatf("%s: %0d stray macro operations", label, obs_q.size()));
    obs_q.delete();

    // Start and wait
    @(negedge u_h.clk);
    reset_run_stats();
    budget_limit = cfg.budget;
    mon_mode = MON_RUN;
    start_cycle = u_h.cycle;
    cnm_fault_pkg::activity_start();
    reg_write(REG_CTRL, 32'h1 << CTRL_RUN);
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
      if (!status[ST_BUSY] && !status[ST_RUN_DONE]) begin
        fail($sformatf("%s: STATUS %h neither busy nor done", label, status));
      end
    end while (!status[ST_RUN_DONE] && polls < 2000);
    if (!status[ST_RUN_DONE]) begin
      fail($sformatf("%s: RUN_DONE not set after %0d polls", label, polls));
      u_h.finish_test();
    end
    repeat (4) @(posedge u_h.clk);
    @(negedge u_h.clk);
    cnm_fault_pkg::activity_stop($realtime);
    mon_mode = MON_FUNC;
    run_cycles = last_op_cycle - first_op_cycle + 1;
    check_session_order(cfg.first, cfg.last, cfg.budget, cfg.alg, cfg.bgsel, cfg.table_elems, label);

    // Every array of the range ran its list once
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      if (in_range[id] && !run_bad[id] && run_index[id] != exp_list[cnm_march_gen_pkg::kind_of(id)].size()) begin
        fail($sformatf("%s: array %0d ran %0d of %0d operations", label, id, run_index[id],
                       exp_list[cnm_march_gen_pkg::kind_of(id)].size()));
      end
    end

    if (outside_ops[ARR_DAT] + outside_ops[ARR_TAG] + outside_ops[ARR_SF] + outside_ops[ARR_SPARE] != 0)
    begin
      fail($sformatf("%s: operations outside RANGE on data %0d, spare %0d, tag %0d, snoop-filter %0d arrays",
                     label, outside_ops[ARR_DAT], outside_ops[ARR_SPARE], outside_ops[ARR_TAG],
                     outside_ops[ARR_SF]));
    end

    // Gaps
    if (boundary_gap_min != boundary_gap_max) begin
      fail($sformatf("%s: element boundaries take %0d to %0d idle cycles", label,
                     boundary_gap_min, boundary_gap_max));
    end
    base_gap = (boundary_gap_min < 0) ? 0 : boundary_gap_min;
    foreach (pause_gap[i]) begin
      if (pause_gap[i] != pause_len[i] + int'(base_gap)) begin
        fail($sformatf("%s: pause of %0d cycles shows as %0d idle cycles (element boundary %0d)",
                       label, pause_len[i], pause_gap[i], base_gap));
      end
    end

    // Ready and status
    if (!ready_seen_low) fail($sformatf("%s: ready never went low", label));
    if (!ready_seen_rise) fail($sformatf("%s: ready did not return", label));
    if (ready_seen_rise && ready_rise_cycle <= last_op_cycle + cnm_ref_pkg::chain_length()) begin
      fail($sformatf("%s: ready back %0d cycles after the last test operation, before a chain load could end",
                     label, ready_rise_cycle - last_op_cycle));
    end
    if (status[ST_BUSY] || !status[ST_FUNC_READY] || (status & 32'h1c70) != 0) begin
      fail($sformatf("%s: STATUS %h after the run", label, status));
    end
    if (ready_pins != '1) fail($sformatf("%s: ports not ready after RUN_DONE", label));

    $display("%s: %0d arrays, %0d test cycles, %0d sessions, at most %0d arrays at once",
             label, in_range_count, run_cycles, session_starts, max_active);
    $display("%s: idle cycles at element boundaries %0d, between backgrounds %0d..%0d, pauses %0d",
             label, base_gap, bg_gap_min, bg_gap_max, pause_gap.size());
    $display("%s: ready low from cycle +%0d to +%0d, last operation +%0d", label,
             ready_fall_cycle - start_cycle, ready_rise_cycle - start_cycle,
             last_op_cycle - start_cycle);
  endtask

  // Result entries: tested and clean after a run, clear where no run reached
  static task check_results(input cnm_march_gen_pkg::uint_q_t ids, input string label);
    logic [31:0] results[$];
    read_results(ids, results);
    foreach (ids[i]) begin
      if (results[i] != 32'(tested_since_reset[ids[i]])) begin
        fail($sformatf("%s: RESULT of array %0d is %h, expected %h", label, ids[i], results[i],
                       32'(tested_since_reset[ids[i]])));
      end
    end
  endtask

  // No repair in the image of one array
  static task check_image(input int unsigned id, input string label);
    logic [31:0] image;
    write_config(REG_SEL, 32'(id));
    reg_read(REG_IMAGE_LO, image);
    if (image != 0) fail($sformatf("%s: IMAGE_LO of array %0d is %h", label, id, image));
    reg_read(REG_IMAGE_HI, image);
    if (image != 0) fail($sformatf("%s: IMAGE_HI of array %0d is %h", label, id, image));
  endtask

  static function cnm_march_gen_pkg::uint_q_t id_span(input int unsigned first, input int unsigned last);
    cnm_march_gen_pkg::uint_q_t ids;
    for (int unsigned id = first; id <= last; id++) ids.push_back(id);
    return ids;
  endfunction

  // Up to five array ids, ids of NUM_ALL_ARRAYS and above left out
  static function cnm_march_gen_pkg::uint_q_t id_list(input int unsigned a, input int unsigned b = NUM_ALL_ARRAYS,
                                                      input int unsigned c = NUM_ALL_ARRAYS,
                                                      input int unsigned d = NUM_ALL_ARRAYS,
                                                      input int unsigned e = NUM_ALL_ARRAYS);
    cnm_march_gen_pkg::uint_q_t ids;
    if (a < NUM_ALL_ARRAYS) ids.push_back(a);
    if (b < NUM_ALL_ARRAYS) ids.push_back(b);
    if (c < NUM_ALL_ARRAYS) ids.push_back(c);
    if (d < NUM_ALL_ARRAYS) ids.push_back(d);
    if (e < NUM_ALL_ARRAYS) ids.push_back(e);
    return ids;
  endfunction

  // Operation counts of the ROM algorithms, two algorithms per test.
  // The range holds one data array, all tag arrays and one snoop-filter array.
  static task test_counts(input int unsigned first_alg);
    // Reads and writes per address of each algorithm, from its notation
    int unsigned reads[4] = '{2, 3, 5, 6};
    int unsigned writes[4] = '{3, 3, 5, 11};
    int unsigned length[4] = '{5, 6, 10, 17};
    run_cfg_t cfg;
    int unsigned n;
    for (int alg = first_alg; alg < first_alg + 2; alg++) begin
      cfg = run_cfg(march_alg_e'(alg), 127, 160);
      cfg.budget = 32;
      run(cfg, $sformatf("algorithm %0d", alg));
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
        n = (id >= 127 && id <= 160) ? cnm_march_gen_pkg::depth(cnm_march_gen_pkg::kind_of(id)) : 0;
        if (read_count[id] != reads[alg] * n || write_count[id] != writes[alg] * n ||
            read_count[id] + write_count[id] != length[alg] * n) begin
          fail($sformatf("algorithm %0d array %0d: %0d reads and %0d writes, expected %0d and %0d (%0dn, n = %0d)",
                         alg, id, read_count[id], write_count[id], reads[alg] * n,
                         writes[alg] * n, length[alg], n));
        end
      end
      $display("algorithm %0d: %0d operations on array 127, %0d on 128, %0d on 160", alg,
               read_count[127] + write_count[127], read_count[128] + write_count[128],
               read_count[160] + write_count[160]);
    end
    check_results(id_list(126, 127, 128, 159, 160), "counts");
    check_results(id_list(126, 161), "counts");
    check_image(127, "counts");
    check_image(160, "counts");
  endtask

  // Exact sequences. A programmed table with an either, a descending
  // and a six-operation element and two pause boundaries runs on two
  // backgrounds, and a short table runs every background code.
  static function cnm_march_gen_pkg::elem_q_t feature_table();
    cnm_march_gen_pkg::elem_q_t elems;
    elems.push_back(cnm_march_gen_pkg::element(DIR_EITHER, "w0"));
    elems.push_back(cnm_march_gen_pkg::pause(100));
    elems.push_back(cnm_march_gen_pkg::element(DIR_DOWN, "r0 w1 r1 w0 r0 w1"));
    elems.push_back(cnm_march_gen_pkg::pause(1));
    elems.push_back(cnm_march_gen_pkg::pause(6));
    elems.push_back(cnm_march_gen_pkg::element(DIR_EITHER, "r1 w0"));
    elems.push_back(cnm_march_gen_pkg::element(DIR_UP, "r0"));
    return elems;
  endfunction

  static function cnm_march_gen_pkg::elem_q_t background_table();
    cnm_march_gen_pkg::elem_q_t elems;
    elems.push_back(cnm_march_gen_pkg::element(DIR_EITHER, "w1"));
    elems.push_back(cnm_march_gen_pkg::element(DIR_DOWN, "r1"));
    return elems;
  endfunction

  static task test_sequence(input bit row_fast, input bit all_backgrounds);
    run_cfg_t cfg;
    int unsigned first;
    int unsigned last;

    // Column-fast: one data array, every tag array and one snoop-filter array.
    // Row-fast: two data arrays and a tag array.
    first = row_fast ? 126 : 127;
    last = row_fast ? 128 : 160;
    cfg = run_cfg(ALG_TABLE, first, last);
    cfg.row_fast = row_fast;
    cfg.budget = 32;
    if (!all_backgrounds) begin
      cfg.table_elems = feature_table();
      cfg.bgsel = row_fast ? 13'h0005 : 13'h0003;
      run(cfg, row_fast ? "feature table row-fast" : "feature table column-fast");
      if (pause_gap.size() != 2 * $countones(cfg.bgsel)) begin
        fail($sformatf("%0d pause boundaries measured", pause_gap.size()));
      end
    end else begin
      cfg.table_elems = background_table();
      cfg.bgsel = 13'h1fff;
      run(cfg, row_fast ? "all backgrounds row-fast" : "all backgrounds column-fast");
    end
    check_results(id_list(first - 1, first, 128, last, last + 1), "sequence");
    check_image(first, "sequence");

    // A ROM algorithm in row-fast order
    if (row_fast && all_backgrounds) begin
      cfg = run_cfg(ALG_MARCH_CM, 0, 0);
      cfg.row_fast = 1'b1;
      cfg.bgsel = 13'h0004;
      run(cfg, "March C- row-fast");
      check_results(id_list(0, 1), "sequence");
    end
  endtask

  // Session budget, with ranges that cross from data to tag arrays
  static task test_budget(input int unsigned budget);
    run_cfg_t cfg;
    logic [31:0] data;
    int unsigned first;
    int unsigned last;

    // Register clamps
    reg_write(REG_BUDGET, 32'd0);
    reg_read(REG_BUDGET, data);
    if (data != 1) fail($sformatf("BUDGET 0 reads %0d", data));
    reg_write(REG_BUDGET, 32'd40);
    reg_read(REG_BUDGET, data);
    if (data != 32) fail($sformatf("BUDGET 40 reads %0d", data));
    shadow[REG_BUDGET] = 32'd32;
    reg_write(REG_BUDGET, 32'(budget));
    reg_read(REG_BUDGET, data);
    if (data != 32'(budget)) fail($sformatf("BUDGET %0d reads %0d", budget, data));
    shadow[REG_BUDGET] = 32'(budget);

    case (budget)
      1: begin
        first = 126;
        last = 133;
      end
      16: begin
        first = 108;
        last = 145;
      end
      default: begin
        first = 92;
        last = 129;
      end
    endcase
    cfg = run_cfg(ALG_MATS_PLUS, first, last);
    cfg.budget = budget;
    run(cfg, $sformatf("budget %0d", budget));
    if (max_active != budget) begin
      $display("budget %0d: sessions reached %0d arrays at most", budget, max_active);
    end
    check_results(id_span(first - 1, last + 1), "budget");
  endtask

  // Ports around a run
  typedef struct {
    arr_type_e kind;
    int unsigned bank;
    int unsigned slot;
    int unsigned row;
    logic [DAT_BITS-1:0] data;
  } word_ref_t;

  static function int unsigned array_id(input arr_type_e kind, input int unsigned bank,
                                        input int unsigned slot);
    case (kind)
      ARR_DAT: return bank * NUM_WAYS + slot;
      ARR_TAG: return TAG_ID_BASE + bank * TAGS_PER_BANK + slot;
      default: return SF_ID_BASE + bank * SFS_PER_BANK + slot;
    endcase
  endfunction

  static function logic [DAT_BITS-1:0] random_word(input arr_type_e kind);
    logic [DAT_BITS-1:0] word;
    word = {$urandom, $urandom, $urandom, $urandom};
    return word & DAT_BITS'(cnm_march_gen_pkg::width_mask(kind) >> 1);
  endfunction

  // One request through the cache controller model
  static task port_access(input word_ref_t ref_word, input bit write,
                          output logic [DAT_BITS-1:0] rdata);
    txn_t request;
    txn_t result;
    case (ref_word.kind)
      ARR_DAT:
      request = u_h.u_bfm.new_txn(PORT_DAT, ref_word.bank, write, ref_word.slot, ref_word.row,
                                  ref_word.data);
      ARR_TAG:
      request = u_h.u_bfm.new_txn(PORT_TAG, ref_word.bank, write, ref_word.slot, ref_word.row,
                                  ref_word.data);
      default:
      request = u_h.u_bfm.new_txn(PORT_SF, ref_word.bank, write, ref_word.slot, ref_word.row,
                                  ref_word.data);
    endcase
    u_h.u_bfm.run(request, result);
    rdata = (ref_word.kind == ARR_DAT) ? result.rdata[0] : result.rdata[ref_word.slot];
    check_access_pins(ref_word, write);
  endtask

  // Pins of one functional access: a write is one full-width write of the
  // array with the spare I/O 0, a read touches no other row and writes nothing
  static task check_access_pins(input word_ref_t ref_word, input bit write);
    int unsigned id;
    cnm_march_gen_pkg::word_t mask;
    bit found;
    repeat (3) @(posedge u_h.clk);
    id = array_id(ref_word.kind, ref_word.bank, ref_word.slot);
    mask = cnm_march_gen_pkg::width_mask(ref_word.kind);
    found = 1'b0;
    foreach (obs_q[i]) begin
      if (write) begin
        if (obs_q[i].id != id || !obs_q[i].write || obs_q[i].row != ref_word.row ||
            (obs_q[i].covered & mask) != mask ||
            (obs_q[i].data & mask) != (cnm_march_gen_pkg::word_t'(ref_word.data) & mask)) begin
          fail($sformatf("write of array %0d row %0d data %h: pins show array %0d %s row %0d data %h cover %h",
                         id, ref_word.row, ref_word.data, obs_q[i].id,
                         obs_q[i].write ? "write" : "read", obs_q[i].row,
                         obs_q[i].data & mask, obs_q[i].covered & mask));
        end
        found = 1'b1;
      end else begin
        if (obs_q[i].write) fail($sformatf("read of array %0d wrote array %0d", id, obs_q[i].id));
        if (obs_q[i].id == id && obs_q[i].row == ref_word.row) found = 1'b1;
      end
    end
    if (!found || (write && obs_q.size() != 1)) begin
      fail($sformatf("%s of array %0d row %0d: %0d operations at the pins", write ? "write" :
                     "read", id, ref_word.row, obs_q.size()));
    end
    obs_q.delete();
  endtask

  static task write_and_check(inout word_ref_t words[$]);
    logic [DAT_BITS-1:0] rdata;
    foreach (words[i]) begin
      words[i].data = random_word(words[i].kind);
      port_access(words[i], 1'b1, rdata);
    end
    foreach (words[i]) begin
      port_access(words[i], 1'b0, rdata);
      if ((rdata ^ words[i].data) & DAT_BITS'(cnm_march_gen_pkg::width_mask(words[i].kind) >> 1)) begin
        fail($sformatf("array %0d row %0d reads %h, written %h",
                       array_id(words[i].kind, words[i].bank, words[i].slot), words[i].row,
                       rdata, words[i].data));
      end
    end
  endtask

  static task test_ports();
    word_ref_t words[$];
    run_cfg_t cfg;
    logic [31:0] status;

    // Words in tested and untested arrays, spare-adjacent rows included
    words.push_back('{ARR_DAT, 0, 0, 0, '0});
    words.push_back('{ARR_DAT, 0, 1, 511, '0});
    words.push_back('{ARR_DAT, 0, 5, 300, '0});
    words.push_back('{ARR_DAT, 3, 15, 17, '0});
    words.push_back('{ARR_TAG, 0, 0, 127, '0});
    words.push_back('{ARR_TAG, 0, 3, 5, '0});
    words.push_back('{ARR_TAG, 7, 2, 64, '0});
    words.push_back('{ARR_SF, 0, 0, 0, '0});
    words.push_back('{ARR_SF, 0, 1, 127, '0});
    words.push_back('{ARR_SF, 5, 1, 33, '0});

    write_and_check(words);

    // Requests on every port while not ready must have no effect
    u_h.u_bfm.ghost_start('1);
    cfg = run_cfg(ALG_MARCH_X, 0, 2);
    cfg.budget = 2;
    run(cfg, "March X with pestering");
    u_h.u_bfm.ghost_stop();
    $display("ports: %0d requests offered while not ready", u_h.u_bfm.ghost_offers);
    if (u_h.u_bfm.ghost_offers == 0) fail("no request was offered during the run");
    reg_read(REG_STATUS, status);
    if (status[ST_PORT_ERR]) fail("PORT_ERR set by requests that were never taken");

    // Second run over tag and snoop-filter arrays, then the words again
    cfg = run_cfg(ALG_MATS_PLUS, 128, 161);
    cfg.budget = 32;
    run(cfg, "MATS+ tag and snoop filter");
    write_and_check(words);
    check_results(id_list(0, 2, 128, 161), "ports");
    check_results(id_list(3, 162), "ports");
  endtask

  static task run_test(input string name);
    int unsigned budget;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 16;
    u_h.bist_on_reset = 1'b0;
    pins_on = 1'b1;

    power_on();
    case (name)
      "topmarch_counts_a": test_counts(0);
      "topmarch_counts_b": test_counts(2);
      "topmarch_seq_colfast": test_sequence(1'b0, 1'b0);
      "topmarch_seq_rowfast": test_sequence(1'b1, 1'b0);
      "topmarch_bg_colfast": test_sequence(1'b0, 1'b1);
      "topmarch_bg_rowfast": test_sequence(1'b1, 1'b1);
      "topmarch_budget1", "topmarch_budget16", "topmarch_budget32": test_budget(budget);
      "topmarch_ports": test_ports();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display("%s: %0d cycles", name, u_h.cycle);
  endtask

endclass
