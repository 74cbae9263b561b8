// ALGO 4 in the factory build, where a low-voltage pause is a plain pause of RET_PAUSE

class screen_tests;

  localparam int unsigned DATA_ID = 127;
  localparam int unsigned TAG_ONE = 128;
  localparam int unsigned TAG_ZERO = 129;
  localparam realtime CLK_PERIOD = 2.5ns;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // First and last cycle in which any cache array was accessed, from the
  // SRAM models, while span_on is set
  static bit span_on = 1'b0;
  static realtime span_first;
  static realtime span_last;

  static task span_start();
    span_first = 0;
    span_last = 0;
    span_on = 1'b1;
    fork
      begin
        realtime seen;
        seen = cnm_fault_pkg::last_access_time;
        while (span_on) begin
          @(negedge u_h.clk);
          if (cnm_fault_pkg::last_access_time != seen) begin
            seen = cnm_fault_pkg::last_access_time;
            if (span_first == 0) span_first = seen;
            span_last = seen;
          end
        end
      end
    join_none
  endtask

  static function longint span_cycles();
    span_on = 1'b0;
    if (span_first == 0) return 0;
    return longint'((span_last - span_first) / CLK_PERIOD + 0.5) + 1;
  endfunction

  // The reference model's run of one array from all zeros, first run and
  // retest when the first fails; returns whether the kept run fails
  static function bit predict_fail(input int unsigned id, input longint unsigned pause);
    cnm_fault_pkg::word_t mem[];
    cnm_fault_pkg::fault_q_t flist;
    march_elem_t none[MAX_ELEMS];
    longint unsigned now;
    bit failed;
    if (cnm_fault_pkg::faults[id].size() == 0) return 1'b0;
    foreach (none[e]) none[e] = '0;
    mem = new[cnm_ref_pkg::array_rows(id)];
    foreach (mem[r]) mem[r] = '0;
    flist = cnm_fault_pkg::get_faults(id);
    cnm_fault_pkg::restamp(flist, 0);
    cnm_ref_pkg::set_screen(1'b1, 1'b0, 0, pause, 0);
    now = 0;
    cnm_ref_pkg::march_sim(id, mem, flist, ALG_RETENTION, NUM_BG'(1), 1'b0, none, 0, 1, 0, now);
    failed = cnm_ref_pkg::run_count != 0;
    if (failed) begin
      cnm_ref_pkg::march_sim(id, mem, flist, ALG_RETENTION, NUM_BG'(1), 1'b0, none, 0, 1, 0, now);
      failed = cnm_ref_pkg::run_count != 0;
    end
    cnm_ref_pkg::set_screen(1'b0, 1'b1, 0, 0, 0);
    return failed;
  endfunction

  static task check_screen(input longint unsigned pause, input bit want[int unsigned],
                           input string label);
    result_t results[int unsigned];
    int unsigned ids[$];
    bit predicted;
    cnm_march_sim_pkg::table_t none;
    fault_tests::zero_faulty_arrays();
    u_h.tap_write(REG_RET_PAUSE, 32'(pause));
    ids = '{DATA_ID, TAG_ONE, TAG_ZERO};
    fault_tests::run(ALG_RETENTION, none, DATA_ID, TAG_ZERO, label);
    fault_tests::read_results(ids, results);
    foreach (ids[i]) begin
      predicted = predict_fail(ids[i], pause);
      if (predicted != want[ids[i]])
        fail($sformatf("%s: the reference model gives array %0d %s", label, ids[i],
                       predicted ? "a fail" : "a pass"));
      if (!results[ids[i]].tested) fail($sformatf("%s: array %0d not tested", label, ids[i]));
      if (results[ids[i]].failed !== predicted)
        fail($sformatf("%s: array %0d %s, expected %s", label, ids[i],
                       results[ids[i]].failed ? "failed" : "passed", predicted ? "a fail" : "a pass"));
    end
  endtask

  // Clean tag arrays 130 and 131 share one session, so ALGO 4 is longer
  // than the same walk without pauses by 2 x (P + 8) cycles
  static task check_length(input longint unsigned pause);
    cnm_march_sim_pkg::table_t plain;
    cnm_march_sim_pkg::table_t none;
    longint plain_span;
    longint screen_span;
    longint cycles;
    plain = cnm_march_sim_pkg::parse_table("U(w0) U(r0,w1) U(r1)");
    u_h.tap_write(REG_RET_PAUSE, 32'(pause));
    span_start();
    fault_tests::run(ALG_TABLE, plain, 130, 131, "plain walk");
    plain_span = span_cycles();
    span_start();
    fault_tests::run(ALG_RETENTION, none, 130, 131, "screen walk");
    screen_span = span_cycles();
    cycles = longint'(cnm_ref_pkg::ret_pause_cycles(32'(pause)));
    if (screen_span - plain_span != 2 * (cycles + 8))
      fail($sformatf("RET_PAUSE %08h: ALGO 4 spans %0d cycles, %0d more than without pauses, expected %0d",
                     pause, screen_span, screen_span - plain_span, 2 * (cycles + 8)));
    else $display("RET_PAUSE %0d: ALGO 4 spans %0d cycles", pause, screen_span);
  endtask

  static task test_algo4();
    logic [31:0] data;
    bit want[int unsigned];
    longint start;

    u_h.bist_on_reset = 1'b0;
    u_h.rst_n = 1'b0;
    u_h.u_tap.tck_stop();
    u_h.u_tap.trst_release();
    #1ns;
    u_h.u_tap.trst_assert();
    repeat (4) @(negedge u_h.clk);
    u_h.u_tap.trst_release();
    u_h.u_tap.tck_start();
    u_h.tap_idle(1);
    repeat (16) @(negedge u_h.clk);
    u_h.rst_n = 1'b1;
    start = u_h.cycle;
    while (u_h.func_ready !== 1'b1 && u_h.cycle - start < 600_000) @(posedge u_h.clk);
    if (u_h.func_ready !== 1'b1) begin
      fail("func_ready not raised");
      return;
    end

    // Registers: RET_PAUSE in both builds, the field registers refused
    u_h.tap_read(REG_RET_PAUSE, data);
    if (data !== 32'h190) fail($sformatf("RET_PAUSE resets to %08h", data));
    u_h.tap_write(REG_RET_PAUSE, 32'h0312_3456);
    u_h.tap_read(REG_RET_PAUSE, data);
    if (data !== 32'h0312_3456) fail($sformatf("RET_PAUSE reads %08h after a write", data));
    u_h.tap_read(REG_RET_LEVEL, data, 1'b1);
    u_h.tap_read(REG_RET_TIMEOUT, data, 1'b1);
    u_h.tap_read(REG_RET_STATUS, data, 1'b1);

    // Retention cells of 5,000 cycles in data and 2,000 in tag arrays: a
    // pause of 2,500 finds the tag cells only, one of 6,000 all three
    cnm_fault_pkg::clear_all_faults();
    fault_tests::place(DATA_ID, fault_tests::C_DRF0);
    fault_tests::place(TAG_ONE, fault_tests::C_DRF1);
    fault_tests::place(TAG_ZERO, fault_tests::C_DRF0);
    repeat (2) @(negedge u_h.clk);
    want = '{DATA_ID: 1'b0, TAG_ONE: 1'b1, TAG_ZERO: 1'b1};
    check_screen(2500, want, "ALGO 4, RET_PAUSE 2500");
    want = '{DATA_ID: 1'b1, TAG_ONE: 1'b1, TAG_ZERO: 1'b1};
    check_screen(6000, want, "ALGO 4, RET_PAUSE 6000");

    // Length against the walk without pauses, prescale 1 included
    check_length(100);
    check_length(32'h0100_0007);
    if (cnm_fault_pkg::off_nominal_accesses != 0)
      fail($sformatf("%0d array accesses off nominal", cnm_fault_pkg::off_nominal_accesses));
  endtask

endclass
