// ROM algorithms of the factory build against the fault classes they must detect
class fault_tests;

  localparam int unsigned RESET_CYCLES = 16;
  localparam longint unsigned POWERON_TIMEOUT = 600_000;
  localparam longint unsigned RUN_TIMEOUT = 400_000;

  // Arrays under test: data arrays of bank 7, every tag and snoop-filter
  // array. The retention arrays sit at the low end so that a short range
  // covers them.
  localparam int unsigned FIRST_ID = 112;
  localparam int unsigned LAST_ID = 175;
  localparam int unsigned RETENTION_FIRST = 127;
  localparam int unsigned RETENTION_LAST = 129;
  localparam int unsigned PAUSE_CYCLES = 6500;

  // Results are read for the faulty arrays and these fault-free ones
  localparam int unsigned CONTROL_IDS[3] = '{147, 159, 175};

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // Fault cases, one per array. Level is the first ROM algorithm whose
  // classes include the case in the Built-In Self-Test (BIST) overview,
  // section 5 (0 MATS+, 1 March X, 2 March C-, 3 March B), or 4 for
  // retention, which no ROM algorithm covers.
  typedef enum int unsigned {
    C_SA0,
    C_SA1,
    C_AF_MAP,
    C_AF_MULTI,
    C_TF_UP,
    C_TF_DOWN,
    C_CFIN_UP,
    C_CFIN_DOWN,
    C_CFID_UP0,
    C_CFID_UP1,
    C_CFID_DOWN0,
    C_CFID_DOWN1,
    C_CFST_00,
    C_CFST_01,
    C_CFST_10,
    C_CFST_11,
    C_LINKED,
    C_DRF0,
    C_DRF1
  } case_e;

  localparam int unsigned LEVEL_RETENTION = 4;

  static int unsigned level_of[int unsigned];
  static case_e case_of[int unsigned];

  static function int unsigned case_level(input case_e c);
    case (c)
      C_SA0, C_SA1, C_AF_MAP, C_AF_MULTI: return 0;
      C_TF_UP, C_TF_DOWN, C_CFIN_UP, C_CFIN_DOWN: return 1;
      C_LINKED: return 3;
      C_DRF0, C_DRF1: return LEVEL_RETENTION;
      default: return 2;
    endcase
  endfunction

  // Coordinates spread over the macros of an array: spare rows, the spare
  // I/O, both data halves
  static function void place(input int unsigned id, input case_e c);
    arr_type_e kind = array_type(ARRAY_ID_W'(id));
    int unsigned n = phys_rows(kind);
    int unsigned w = phys_bits(kind);
    bit data = (kind == ARR_DAT);
    int unsigned upper = data ? 300 : 100;
    cnm_fault_pkg::fault_t first;
    cnm_fault_pkg::fault_t second;
    bit ok;
    case (c)
      C_SA0: ok = cnm_fault_pkg::add_stuck_at(id, n - 2, w - 1, 1'b0);
      C_SA1: ok = cnm_fault_pkg::add_stuck_at(id, upper, 5, 1'b1);
      C_AF_MAP: ok = cnm_fault_pkg::add_af_map(id, 77, n - 1);
      C_AF_MULTI: ok = cnm_fault_pkg::add_af_multi(id, n - 3, 20);
      C_TF_UP: ok = cnm_fault_pkg::add_transition(id, data ? 200 : 60, w - 1, 1'b1);
      C_TF_DOWN: ok = cnm_fault_pkg::add_transition(id, n - 3, data ? 64 : 30, 1'b0);
      C_CFIN_UP: ok = cnm_fault_pkg::add_cf_inv(id, 10, 3, 1'b1, n - 1, w - 1);
      C_CFIN_DOWN: ok = cnm_fault_pkg::add_cf_inv(id, n - 2, 0, 1'b0, data ? 260 : 70, data ? 100 : 50);
      C_CFID_UP0: ok = cnm_fault_pkg::add_cf_id(id, 30, 1, 1'b1, data ? 350 : 90, 2, 1'b0);
      C_CFID_UP1: ok = cnm_fault_pkg::add_cf_id(id, n - 1, 7, 1'b1, 45, 7, 1'b1);
      C_CFID_DOWN0: ok = cnm_fault_pkg::add_cf_id(id, 5, w - 1, 1'b0, n - 4, 9, 1'b0);
      C_CFID_DOWN1: ok = cnm_fault_pkg::add_cf_id(id, data ? 400 : 110, 11, 1'b0, 12, 12, 1'b1);
      C_CFST_00: ok = cnm_fault_pkg::add_cf_st(id, 60, 4, 1'b0, 61, 4, 1'b0);
      C_CFST_01: ok = cnm_fault_pkg::add_cf_st(id, n - 1, 0, 1'b0, 3, 0, 1'b1);
      C_CFST_10: ok = cnm_fault_pkg::add_cf_st(id, 50, w - 1, 1'b1, n - 3, w - 1, 1'b0);
      C_CFST_11: ok = cnm_fault_pkg::add_cf_st(id, data ? 250 : 120, 8, 1'b1, 6, 8, 1'b1);
      C_LINKED: begin
        first = cnm_fault_pkg::coupling(cnm_fault_pkg::FLT_CF_ID, 20, 0, 1'b1, upper, 0, 1'b1);
        second = cnm_fault_pkg::coupling(cnm_fault_pkg::FLT_CF_ID, 21, 0, 1'b1, upper, 0, 1'b0);
        ok = cnm_fault_pkg::add_linked(id, first, second);
      end
      C_DRF0: ok = cnm_fault_pkg::add_retention(id, data ? 150 : 70, data ? 33 : 20, 1'b0, data ? 5000 : 2000);
      default: ok = cnm_fault_pkg::add_retention(id, data ? 150 : 70, data ? 33 : 20, 1'b1, data ? 5000 : 2000);
    endcase
    if (!ok) fail($sformatf("array %0d could not take case %s", id, c.name()));
    level_of[id] = case_level(c);
    case_of[id]  = c;
  endfunction

  static function void place_all();
    case_e data_cases[$] = '{
        C_SA0,
        C_SA1,
        C_AF_MAP,
        C_AF_MULTI,
        C_TF_UP,
        C_TF_DOWN,
        C_CFIN_UP,
        C_CFIN_DOWN,
        C_CFID_UP0,
        C_CFID_UP1,
        C_CFID_DOWN0,
        C_CFID_DOWN1,
        C_CFST_01,
        C_CFST_10,
        C_LINKED,
        C_DRF0
    };
    case_e sf_cases[$] = '{
        C_SA0,
        C_SA1,
        C_AF_MAP,
        C_AF_MULTI,
        C_TF_UP,
        C_TF_DOWN,
        C_CFIN_UP,
        C_CFIN_DOWN,
        C_CFID_UP0,
        C_CFID_UP1,
        C_CFID_DOWN0,
        C_CFID_DOWN1,
        C_CFST_00,
        C_CFST_11,
        C_LINKED
    };
    cnm_fault_pkg::clear_all_faults();
    foreach (data_cases[i]) place(FIRST_ID + i, data_cases[i]);
    place(TAG_ID_BASE, C_DRF1);
    place(TAG_ID_BASE + 1, C_DRF0);
    for (int c = C_SA0; c <= C_LINKED; c++) place(TAG_ID_BASE + 2 + c, case_e'(c));
    foreach (sf_cases[i]) place(SF_ID_BASE + i, sf_cases[i]);
  endfunction

  // Every faulty array back to all zeros, with its retention counts
  // restarted, so that each run starts from the state the prediction
  // assumes
  static function void zero_faulty_arrays();
    cnm_fault_pkg::commit();
    for (int unsigned id = 0; id < NUM_ALL_ARRAYS; id++) begin
      if (cnm_fault_pkg::faults[id].size() == 0) continue;
      foreach (cnm_fault_pkg::cells[id][r]) cnm_fault_pkg::cells[id][r] = '0;
      cnm_fault_pkg::restamp(cnm_fault_pkg::faults[id], cnm_fault_pkg::last_cycle);
    end
  endfunction

  // Prediction: the run and, when it fails, the retest run from where the
  // first left the array. The kept result is the retest's.
  static function bit predict_fail(input int unsigned id, input cnm_march_sim_pkg::table_t elems);
    arr_type_e kind = array_type(ARRAY_ID_W'(id));
    cnm_fault_pkg::word_t mem[];
    cnm_fault_pkg::fault_q_t flist;
    cnm_march_sim_pkg::cell_t fails[$];
    longint unsigned model_cycle = 0;
    bit failed;
    if (cnm_fault_pkg::faults[id].size() == 0) return 1'b0;
    mem = new[phys_rows(kind)];
    foreach (mem[r]) mem[r] = '0;
    flist = cnm_fault_pkg::get_faults(id);
    cnm_fault_pkg::restamp(flist, 0);
    failed = cnm_march_sim_pkg::run_table(mem, flist, elems, kind, '0, 1'b0, model_cycle, fails) != 0;
    if (failed) failed = cnm_march_sim_pkg::run_table(mem, flist, elems, kind, '0, 1'b0, model_cycle, fails) != 0;
    return failed;
  endfunction

  // Register access through the TAP, pipelined: each scan carries the next
  // request and collects the previous one's result
  static task reg_stream(input bit writes[$], input logic [REG_ADDR_W-1:0] addrs[$],
                         input logic [31:0] wdata[$], output logic [31:0] rdata[$]);
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] captured;
    int issued;
    int next;
    issued = -1;
    next   = 0;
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
      end
      issued = next;
      next++;
    end
  endtask

  static task read_results(input int unsigned ids[$], output result_t results[int unsigned]);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    foreach (ids[i]) begin
      writes.push_back(1'b1);
      addrs.push_back(REG_SEL);
      wdata.push_back(32'(ids[i]));
      writes.push_back(1'b0);
      addrs.push_back(REG_RESULT);
      wdata.push_back('0);
    end
    reg_stream(writes, addrs, wdata, rdata);
    foreach (ids[i]) results[ids[i]] = result_t'(rdata[2*i+1]);
  endtask

  // One on-demand run, solid background, column-fast order
  static task run(input march_alg_e alg, input cnm_march_sim_pkg::table_t elems, input int unsigned first,
                  input int unsigned last, input string label);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    logic [31:0] status;
    longint unsigned start;

    if (alg == ALG_TABLE) begin
      foreach (elems[e]) begin
        writes.push_back(1'b1);
        addrs.push_back(REG_ELEM0 + REG_ADDR_W'(e));
        wdata.push_back(32'(elems[e]));
      end
    end
    addrs.push_back(REG_ALGO);
    wdata.push_back(32'(((alg == ALG_TABLE) ? elems.size() << 4 : 0) | int'(alg)));
    addrs.push_back(REG_BGSEL);
    wdata.push_back(32'(1 << BG_SOLID));
    addrs.push_back(REG_RANGE);
    wdata.push_back(32'((last << 8) | first));
    addrs.push_back(REG_STATUS);
    wdata.push_back(32'hFFFF_FFFF);
    addrs.push_back(REG_CTRL);
    wdata.push_back(32'(1 << CTRL_RUN));
    while (writes.size() < addrs.size()) writes.push_back(1'b1);
    u_h.offline_active = 1'b1;
    reg_stream(writes, addrs, wdata, rdata);

    start = u_h.cycle;
    do begin
      u_h.tap_read(REG_STATUS, status);
    end while (!status[ST_RUN_DONE] && u_h.cycle - start < RUN_TIMEOUT);
    if (!status[ST_RUN_DONE] || status[ST_CMD_ERR]) begin
      fail($sformatf("%s: run did not complete, STATUS %08h", label, status));
    end
    u_h.offline_active = 1'b0;
    $display("%s: run took %0d cycles", label, u_h.cycle - start);
  endtask

  // Runs a table over a range and compares the failed flag of each faulty
  // array and each control with the prediction
  static task check_run(input march_alg_e alg, input cnm_march_sim_pkg::table_t elems, input int unsigned first,
                        input int unsigned last, input string label,
                        output bit predicted[int unsigned]);
    result_t results[int unsigned];
    int unsigned ids[$];
    int unsigned failing = 0;
    zero_faulty_arrays();
    predicted.delete();
    for (int unsigned id = first; id <= last; id++) begin
      if (cnm_fault_pkg::faults[id].size() != 0 || id inside {CONTROL_IDS}) begin
        ids.push_back(id);
        predicted[id] = predict_fail(id, elems);
      end
    end
    run(alg, elems, first, last, label);
    read_results(ids, results);
    foreach (ids[i]) begin
      int unsigned id = ids[i];
      if (!results[id].tested) fail($sformatf("%s: array %0d not tested", label, id));
      if (results[id].failed !== predicted[id]) begin
        fail($sformatf(
             "%s: array %0d %s, expected %s (%s)",
             label,
             id,
             results[id].failed ? "failed" : "passed",
             predicted[id] ? "a fail" : "a pass",
             case_of.exists(
                 id
             ) ? case_of[id].name() : "no fault"
             ));
      end
      failing += results[id].failed;
    end
    $display("%s: %0d arrays failed", label, failing);
  endtask

  // Sequence

  static task run_test();
    march_alg_e algs[4] = '{ALG_MATS_PLUS, ALG_MARCH_X, ALG_MARCH_CM, ALG_MARCH_B};
    bit predicted[int unsigned];
    cnm_march_sim_pkg::table_t with_pause;
    cnm_march_sim_pkg::table_t without_pause;
    longint unsigned start;
    logic [31:0] id_value;

    u_h.bist_on_reset = 1'b0;

    // Power-on with the initialization sweep, then the faults
    u_h.rst_n = 1'b0;

    // TAP reset with TCK stopped. TRST is raised first so that its fall is
    // an event even when the simulator starts it low.
    u_h.u_tap.tck_stop();
    u_h.u_tap.trst_release();
    #1ns;
    u_h.u_tap.trst_assert();
    repeat (4) @(negedge u_h.clk);
    u_h.u_tap.trst_release();
    u_h.u_tap.tck_start();
    u_h.tap_idle(1);
    repeat (RESET_CYCLES) @(negedge u_h.clk);
    u_h.rst_n = 1'b1;
    start = u_h.cycle;
    while (u_h.func_ready !== 1'b1 && u_h.cycle - start < POWERON_TIMEOUT) @(posedge u_h.clk);
    if (u_h.func_ready !== 1'b1) fail("func_ready not raised");
    if (cnm_fault_pkg::arrays_registered() != NUM_ALL_ARRAYS) begin
      fail($sformatf("%0d of %0d arrays found by the SRAM models", cnm_fault_pkg::arrays_registered(), NUM_ALL_ARRAYS
           ));
    end
    u_h.tap_read(REG_ID, id_value);
    if (id_value !== REG_ID_VALUE) fail($sformatf("ID register reads %08h", id_value));
    place_all();
    repeat (2) @(negedge u_h.clk);

    // Each ROM algorithm over every array type
    foreach (algs[a]) begin
      check_run(algs[a], cnm_march_sim_pkg::rom_table(algs[a]), FIRST_ID, LAST_ID, algs[a].name(), predicted);
      foreach (level_of[id]) begin
        if (level_of[id] <= a && !predicted[id]) begin
          fail($sformatf(
               "%s: the March model misses %s in array %0d", algs[a].name(), case_of[id].name(), id
               ));
        end
        if (level_of[id] == LEVEL_RETENTION && predicted[id]) begin
          fail($sformatf("%s: the March model finds retention in array %0d", algs[a].name(), id));
        end
      end
    end

    // Retention: found with pause elements, not without
    with_pause =
        cnm_march_sim_pkg::parse_table($sformatf("E(w0) P(%0d) E(r0,w1) P(%0d) E(r1)", PAUSE_CYCLES, PAUSE_CYCLES));
    without_pause = cnm_march_sim_pkg::parse_table("E(w0) E(r0,w1) E(r1)");
    check_run(ALG_TABLE, without_pause, RETENTION_FIRST, RETENTION_LAST, "table without pause",
              predicted);
    foreach (predicted[id])
    if (predicted[id]) fail($sformatf("table without pause finds array %0d", id));
    check_run(ALG_TABLE, with_pause, RETENTION_FIRST, RETENTION_LAST, "table with pause",
              predicted);
    foreach (predicted[id])
    if (!predicted[id]) fail($sformatf("table with pause misses array %0d", id));
  endtask

endclass
