// Logic BIST tests of the factory build against the reference model

// Session watch
// Compares the controller ports cycle by cycle with the reference's phase
// pattern, from cycle 0 of one session to the cycle in which func_ready rises
// again. A register session starts at the first cycle with func_ready low, a
// power-on session at the cycle before test mode rises. The scan input is
// checked against the phase shifter of the reference PRPG at every shift edge.
bit watch_on = 1'b0;
bit watch_poweron;
bit watch_started;
bit watch_done;
cnm_ref_lbist_pkg::lbist_settings_t watch_settings;
int unsigned watch_runs;
longint unsigned watch_t;
longint unsigned watch_end;
longint unsigned watch_zero_cycle;
longint unsigned watch_run_len;
int unsigned watch_mismatches;
int unsigned watch_ready_low;
int unsigned watch_capture_offers;
int unsigned watch_bfm_offers;
int unsigned watch_takes;
int unsigned watch_unknown_out;
logic [31:0] watch_prpg;
logic [NUM_SCAN_PATHS-1:0] watch_scan_in;
logic [4:0] watch_prev_ports;
logic [NUM_SCAN_PATHS-1:0] watch_prev_scan_in;

function automatic logic [4:0] watch_ports();
  return {u_h.cc_clk_en, u_h.cc_scan_en, u_h.cc_test_mode, u_h.cc_tp_en, u_h.cc_rst};
endfunction

function automatic void watch_mismatch(input string msg);
  watch_mismatches++;
  if (watch_mismatches <= 8) u_h.fail(msg);
  else u_h.errors++;
endfunction

function automatic void watch_cycle(input logic [4:0] ports);
  cnm_ref_lbist_pkg::lbist_cycle_t want;
  logic [4:0] expected;
  want = cnm_ref_lbist_pkg::lbist_ref::cycle_at(watch_settings, watch_runs, watch_t);
  expected = {want.clk_en, want.scan_en, want.test_mode, want.tp_en, want.rst};
  if (ports !== expected)
    watch_mismatch($sformatf(
                   "session cycle %0d (%s, run %0d, load %0d): clk_en scan_en test_mode tp_en rst %b, expected %b",
                   watch_t, cnm_ref_lbist_pkg::phase_name(want.phase), want.run, want.load, ports,
                   expected));
  if (!watch_poweron) begin
    if (watch_t < watch_end && u_h.func_ready !== 1'b0)
      watch_mismatch($sformatf("session cycle %0d: func_ready %b before the session ended", watch_t,
                               u_h.func_ready));
    if (watch_t == watch_end && u_h.func_ready !== 1'b1)
      watch_mismatch($sformatf("session cycle %0d: func_ready %b, expected to rise", watch_t,
                               u_h.func_ready));
    if (u_h.func_ready === 1'b0) watch_ready_low++;
  end
  if (watch_t >= 1 && u_h.cc_scan_in !== watch_scan_in)
    watch_mismatch($sformatf("session cycle %0d: scan_in %h, expected %h", watch_t, u_h.cc_scan_in,
                             watch_scan_in));

  // Next scan input, at a shift edge at the end of this cycle
  if (watch_t >= 1 && (watch_t - 1) % watch_run_len == 0) watch_prpg = watch_settings.seed;
  if (want.test_mode && want.scan_en && want.clk_en) begin
    watch_scan_in = cnm_ref_lbist_pkg::phase_shift(watch_prpg);
    watch_prpg = cnm_ref_lbist_pkg::prpg_step(watch_prpg);
  end

  if ($isunknown(u_h.cc_scan_out)) watch_unknown_out++;

  // Port traffic in the session
  if (want.phase == cnm_ref_lbist_pkg::PH_CAPTURE &&
      (u_h.u_cc_hookup.cc_tag_req.valid === 1'b1 || u_h.u_cc_hookup.cc_dat_req.valid === 1'b1))
    watch_capture_offers++;
  if (watch_t < watch_end) begin
    if (u_h.bfm_dat_req != '0 || u_h.bfm_tag_req != '0 || u_h.sf_req != '0) watch_bfm_offers++;
    for (int b = 0; b < NUM_BANKS; b++)
      if ((u_h.dat_req[b].valid && u_h.dat_ready[b]) !== 1'b0 ||
          (u_h.tag_req[b].valid && u_h.tag_ready[b]) !== 1'b0 ||
          (u_h.sf_req[b].valid && u_h.sf_ready[b]) !== 1'b0)
        watch_takes++;
  end
endfunction

always @(posedge u_h.clk) begin
  logic [4:0] ports;
  if (watch_on && !watch_done && u_h.rst_n === 1'b1) begin
    ports = watch_ports();
    if (watch_started) begin
      watch_t++;
      watch_cycle(ports);
    end else if (watch_poweron && u_h.cc_test_mode === 1'b1) begin
      // cycle 0 was the previous one
      watch_started = 1'b1;
      watch_zero_cycle = u_h.cycle - 1;
      watch_t = 0;
      watch_scan_in = watch_prev_scan_in;
      watch_cycle(watch_prev_ports);
      watch_t = 1;
      watch_cycle(ports);
    end else if (!watch_poweron && u_h.func_ready === 1'b0) begin
      watch_started = 1'b1;
      watch_zero_cycle = u_h.cycle;
      watch_t = 0;
      watch_scan_in = u_h.cc_scan_in;
      watch_cycle(ports);
    end
    if (watch_started && watch_t == 0) $display("session cycle 0 is cycle %0d", watch_zero_cycle);
    if (watch_started && watch_t >= watch_end) watch_done = 1'b1;
    watch_prev_ports = ports;
    watch_prev_scan_in = u_h.cc_scan_in;
  end
end

// Last eFuse request, the end of the fuse load in a power-on flow
longint unsigned last_fuse_request = 0;

always @(posedge u_h.clk) begin
  if (u_h.rst_n === 1'b1 && u_h.efuse_req.req === 1'b1) last_fuse_request = u_h.cycle;
end

// Controller ports away from their idle values, counted while a test
// expects no session
bit ports_watch_on = 1'b0;
int unsigned ports_busy = 0;

always @(posedge u_h.clk) begin
  if (ports_watch_on && u_h.rst_n === 1'b1 && watch_ports() !== 5'b10000) ports_busy++;
end

// Stuck-at faults on nets of the model, with constant values because a
// force takes its value continuously
task automatic model_fault(input int unsigned which);
  case (which)
    0: force u_h.u_cc_hookup.u_cc.hit = 1'b1;
    1: force u_h.u_cc_hookup.u_cc.eq[5] = 1'b1;
    default: force u_h.u_cc_hookup.u_cc.eq[9] = 1'b1;
  endcase
endtask

task automatic model_release();
  release u_h.u_cc_hookup.u_cc.hit;
  release u_h.u_cc_hookup.u_cc.eq[5];
  release u_h.u_cc_hookup.u_cc.eq[9];
endtask

class lbist_tests;

  typedef cnm_ref_lbist_pkg::lbist_settings_t settings_t;
  typedef cnm_ref_lbist_pkg::lbist_outcome_t outcome_t;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned LOOKUP_SET = 9;
  localparam int unsigned SESSION_MARGIN = 2000;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // Settings
  static function settings_t poweron_settings();
    settings_t s;
    s.seed = `CNM_CC_LBIST_SEED;
    s.patterns = `CNM_CC_LBIST_PATTERNS;
    s.shift = `CNM_CC_LBIST_SHIFT;
    s.div = `CNM_CC_LBIST_DIV;
    s.dead = `CNM_CC_LBIST_DEAD;
    s.captures = `CNM_CC_LBIST_CAPTURES;
    s.rst_len = `CNM_CC_LBIST_RST_LEN;
    s.tp_en = `CNM_CC_LBIST_TP_EN;
    s.repeat_run = `CNM_CC_LBIST_REPEAT;
    s.mask = `CNM_CC_LBIST_MASK;
    s.expect_sig = `CNM_CC_LBIST_EXPECT;
    return s;
  endfunction

  static function string settings_string(input settings_t s);
    return $sformatf(
        "SEED %08h SHIFT %0d PATTERNS %0d DIV %0d DEAD %0d CAPTURES %0d RST_LEN %0d TP_EN %0d REPEAT %0d MASK %08h EXPECT %08h",
        s.seed, s.shift, s.patterns, s.div, s.dead, s.captures, s.rst_len, s.tp_en, s.repeat_run,
        s.mask, s.expect_sig);
  endfunction

  // Reference
  // Every prediction starts a fresh controller, so that faults and state of
  // one prediction never leak into the next.
  static function outcome_t predict(input settings_t s, input string net = "",
                                    input int unsigned index = 0, input bit value = 1'b0);
    cnm_ref_cc_pkg::cc_model_ref controller;
    cnm_ref_lbist_pkg::lbist_ref model;
    controller = new();
    if (net != "") controller.set_fault(net, index, value);
    model = new(controller);
    return model.session(s);
  endfunction

  static function bit [31:0] signature(input settings_t s, input string net = "",
                                       input int unsigned index = 0, input bit value = 1'b0);
    cnm_ref_cc_pkg::cc_model_ref controller;
    cnm_ref_lbist_pkg::lbist_ref model;
    bit known;
    bit [31:0] sig;
    controller = new();
    if (net != "") controller.set_fault(net, index, value);
    model = new(controller);
    sig = model.run_signature(s, known);
    if (!known) fail($sformatf("reference: signature unknown with MASK %08h", s.mask));
    return sig;
  endfunction

  // Settings with EXPECT set to their fault-free signature
  static function settings_t passing(input settings_t s);
    s.expect_sig = signature(s);
    return s;
  endfunction

  // Register access
  static function logic [REG_ADDR_W-1:0] lbist_addr(input logic [UNIT_REG_W-1:0] offset);
    return REG_LBIST_BASE + REG_ADDR_W'(offset);
  endfunction

  static task write_settings(input settings_t s);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    for (int offset = 0; offset <= 5; offset++) begin
      writes.push_back(1'b1);
      addrs.push_back(lbist_addr(UNIT_REG_W'(offset)));
      wdata.push_back(cnm_ref_lbist_pkg::setting_word(s, offset));
    end
    top_tests::reg_stream(writes, addrs, wdata, rdata);
  endtask

  // All nine registers of the block, LBIST_CTRL to LBIST_STATUS
  static task read_block(output logic [31:0] words[9]);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    for (int offset = 0; offset < 9; offset++) begin
      writes.push_back(1'b0);
      addrs.push_back(lbist_addr(UNIT_REG_W'(offset)));
      wdata.push_back('0);
    end
    top_tests::reg_stream(writes, addrs, wdata, rdata);
    foreach (words[i]) words[i] = rdata[i];
  endtask

  static function string block_string(input logic [31:0] words[9]);
    return $sformatf("CTRL %08h SHIFT %08h PATTERNS %08h SEED %08h MASK %08h EXPECT %08h SIG1 %08h SIG2 %08h STATUS %08h",
                     words[0], words[1], words[2], words[3], words[4], words[5], words[6], words[7],
                     words[8]);
  endfunction

  // Register values a block must read with these settings stored and this
  // result of the last session
  static function void block_words(input settings_t s, input bit [31:0] sig1, input bit [31:0] sig2,
                                   input bit [31:0] status, output logic [31:0] words[9]);
    for (int offset = 0; offset <= 5; offset++)
      words[offset] = cnm_ref_lbist_pkg::setting_word(s, offset);
    words[6] = sig1;
    words[7] = sig2;
    words[8] = status;
  endfunction

  static task check_block(input logic [31:0] want[9], input string label);
    logic [31:0] words[9];
    read_block(words);
    if (words != want)
      fail($sformatf("%s: LBIST block reads %s, expected %s", label, block_string(words),
                     block_string(want)));
  endtask

  static task check_outcome(input outcome_t o, input bit poweron, input settings_t s,
                            input string label);
    logic [31:0] want[9];
    block_words(s, o.sig1, o.sig2, cnm_ref_lbist_pkg::status_word(o, poweron), want);
    check_block(want, label);
    $display("%s: SIG1 %08h SIG2 %08h pass %0d fail %0d hard %0d unstable %0d repeated %0d", label,
             o.sig1, o.sig2, o.pass, o.fail, o.hard, o.unstable, o.repeated);
  endtask

  static task check_status(input logic [31:0] want, input string label);
    logic [31:0] data;
    top_tests::reg_read(REG_STATUS, data);
    if (data !== want) fail($sformatf("%s: STATUS %08h, expected %08h", label, data, want));
  endtask

  static function logic [31:0] idle_status();
    return 32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE;
  endfunction

  static task start_command(input int unsigned bits);
    top_tests::reg_write(REG_CTRL, 32'(bits));
  endtask

  // Watch
  static function void watch(input settings_t s, input int unsigned runs, input bit poweron);
    watch_settings = s;
    watch_runs = runs;
    watch_poweron = poweron;
    watch_run_len = cnm_ref_lbist_pkg::lbist_ref::run_cycles(s);
    watch_end = cnm_ref_lbist_pkg::lbist_ref::func_ready_low_cycles(s, runs);
    watch_started = 1'b0;
    watch_done = 1'b0;
    watch_t = 0;
    watch_mismatches = 0;
    watch_ready_low = 0;
    watch_capture_offers = 0;
    watch_bfm_offers = 0;
    watch_takes = 0;
    watch_unknown_out = 0;
    watch_prpg = s.seed;
    watch_on = 1'b1;
  endfunction

  static task wait_watch(input string label);
    longint unsigned start;
    start = u_h.cycle;
    while (!watch_done && u_h.cycle - start < watch_end + SESSION_MARGIN + 200_000)
      @(posedge u_h.clk);
    @(negedge u_h.clk);
    watch_on = 1'b0;
    if (!watch_done) begin
      fail($sformatf("%s: session not seen to its end (started %0d, cycle %0d of %0d)", label,
                     watch_started, watch_t, watch_end));
      u_h.finish_test();
    end
    if (!watch_poweron && watch_ready_low != watch_end)
      fail($sformatf("%s: func_ready low for %0d cycles, expected %0d", label, watch_ready_low,
                     watch_end));
    $display("%s: %0d session cycles checked from cycle %0d, %0d mismatches, func_ready low %0d cycles",
             label, watch_end + 1, watch_zero_cycle, watch_mismatches, watch_ready_low);
  endtask

  // A register session with the settings already written, watched to its end
  static task session(input settings_t s, input outcome_t o, input string label);
    watch(s, o.runs, 1'b0);
    start_command(1 << CTRL_LBIST);
    wait_watch(label);
    check_outcome(o, 1'b0, s, label);
    check_status(idle_status(), label);
  endtask

  // Host lookups of the model in bank 0's tags. Every way gets its own tag
  // at one set, written through the BFM, and each lookup must hit its way;
  // a tag that no way holds must miss.
  static function logic [TAG_WAY_BITS-1:0] way_tag(input int unsigned way, input int unsigned salt);
    return TAG_WAY_BITS'(32'h02A5_C310 ^ (way * 32'h0013_5795) ^ (salt * 32'h0100_0001));
  endfunction

  static task check_lookups(input int unsigned salt, input string label);
    logic [TAG_BITS-1:0] word;
    bit done;
    bit hit;
    int unsigned way;
    int unsigned latency;
    int unsigned ways[$];
    for (int t = 0; t < TAGS_PER_BANK; t++) begin
      word = '0;
      for (int k = 0; k < TAGS_PER_BANK; k++)
        word[TAG_WAY_BITS*k+:TAG_WAY_BITS] = way_tag(t * TAGS_PER_BANK + k, salt);
      top_tests::post_access(PORT_TAG, 0, 1'b1, t, LOOKUP_SET, DAT_BITS'(word));
    end
    top_tests::drain_ports();
    ways = '{0, 5, 10, 15};
    foreach (ways[i]) begin
      u_h.u_cc_hookup.host_lookup(1'b0, LOOKUP_SET, way_tag(ways[i], salt), done, hit, way, latency);
      if (!done || !hit || way != ways[i])
        fail($sformatf("%s: lookup of way %0d's tag gave done %0d hit %0d way %0d", label, ways[i],
                       done, hit, way));
    end
    u_h.u_cc_hookup.host_lookup(1'b1, LOOKUP_SET, way_tag(7, salt), done, hit, way, latency);
    if (!done || !hit || way != 7)
      fail($sformatf("%s: write lookup of way 7's tag gave done %0d hit %0d way %0d", label, done,
                     hit, way));
    u_h.u_cc_hookup.host_lookup(1'b0, LOOKUP_SET, ~way_tag(3, salt), done, hit, way, latency);
    if (!done || hit) fail($sformatf("%s: lookup of an absent tag gave done %0d hit %0d", label, done, hit));
    top_tests::drain_ports();
    $display("%s: host lookups done, latency %0d cycles", label, latency);
  endtask

  static task power_on(input bit strap, input string label);
    u_h.lbist_on_reset = strap;
    top_tests::power_on(1'b0, label);
  endtask

  // Tests

  // Power-on with the strap against the same power-on without it. The sweep
  // runs beside the fuse load without the session and after it with the
  // session, so the flow grows by the session (cycle 0 to the cycle after
  // the results) plus the cycles before cycle 0.
  static task test_poweron();
    settings_t s;
    outcome_t o;
    longint unsigned cycles_plain;
    longint unsigned cycles_strap;
    longint unsigned first_op_plain;
    longint unsigned first_op_strap;
    longint unsigned zero;
    longint unsigned session_len;
    logic [31:0] data;
    logic [31:0] want[9];

    s = poweron_settings();
    o = predict(s);
    $display("power-on settings: %s", settings_string(s));
    if (!o.known || !o.pass)
      fail($sformatf("reference: the power-on settings give %08h, not their EXPECT", o.sig1));
    session_len = cnm_ref_lbist_pkg::lbist_ref::func_ready_low_cycles(s, o.runs);

    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pins_on = 1'b1;
    budget_limit = 16;

    reset_run_stats();
    mon_mode = MON_INIT;
    power_on(1'b0, "power-on without the strap");
    mon_mode = MON_OFF;
    cycles_plain = top_tests::poweron_cycles;
    first_op_plain = first_op_cycle - reset_release_cycle;
    check_sweep("power-on without the strap");
    block_words(s, 0, 0, 0, want);
    check_block(want, "power-on without the strap");

    reset_run_stats();
    mon_mode = MON_INIT;
    watch(s, o.runs, 1'b1);
    power_on(1'b1, "power-on with the strap");
    mon_mode = MON_OFF;
    wait_watch("power-on session");
    cycles_strap = top_tests::poweron_cycles;
    first_op_strap = first_op_cycle - reset_release_cycle;
    zero = watch_zero_cycle - reset_release_cycle;
    $display("last fuse read at flow cycle %0d", last_fuse_request - reset_release_cycle);
    if (last_fuse_request >= watch_zero_cycle)
      fail($sformatf("fuse read in cycle %0d, after cycle 0 of the power-on session (%0d)",
                     last_fuse_request, watch_zero_cycle));
    check_sweep("power-on with the strap");
    check_outcome(o, 1'b1, s, "power-on with the strap");
    top_tests::reg_read(REG_POWERON, data);
    if (data > cycles_strap + 2 || data + 2 < cycles_strap)
      fail($sformatf("POWERON %0d, testbench counted %0d", data, cycles_strap));
    check_status(idle_status(), "power-on with the strap");

    $display("POWERON cycles without strap=%0d with strap=%0d difference=%0d", cycles_plain,
             cycles_strap, cycles_strap - cycles_plain);
    $display("session cycle 0 at flow cycle %0d, session %0d cycles, first sweep write at %0d and %0d",
             zero, session_len, first_op_plain, first_op_strap);
    if (cycles_strap - cycles_plain != zero + session_len)
      fail($sformatf("the strap adds %0d cycles, expected %0d before cycle 0 and %0d of session",
                     cycles_strap - cycles_plain, zero, session_len));
    if (first_op_strap - first_op_plain != zero + session_len)
      fail($sformatf("the sweep starts %0d cycles later with the strap, expected %0d",
                     first_op_strap - first_op_plain, zero + session_len));
    check_lookups(1, "after the power-on session");
    top_tests::report_traffic("traffic");
  endtask

  static function void check_sweep(input string label);
    int unsigned missing;
    missing = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (init_count[id] != cnm_march_gen_pkg::depth(cnm_march_gen_pkg::kind_of(id))) missing++;
    if (missing != 0) fail($sformatf("%s: %0d arrays not fully swept", label, missing));
  endfunction

  // A register session with settings other than the power-on ones, then
  // traffic and host lookups. A PATTERNS write during the session is stored
  // for the next one only.
  static task test_tap();
    settings_t s;
    settings_t later;
    outcome_t o;
    logic [31:0] want[9];

    power_on(1'b0, "power-on");
    s = poweron_settings();
    s.seed = 32'h5EED_1234;
    s.shift = 41;
    s.patterns = 24;
    s.div = 2;
    s.dead = 3;
    s.captures = 2;
    s.rst_len = 5;
    s = passing(s);
    o = predict(s);
    if (!o.pass) fail("reference: the session does not pass its own signature");
    $display("session settings: %s", settings_string(s));
    write_settings(s);
    block_words(s, 0, 0, 0, want);
    check_block(want, "settings written");

    watch(s, o.runs, 1'b0);
    start_command(1 << CTRL_LBIST);
    later = s;
    later.patterns = 7;
    top_tests::reg_write(lbist_addr(LBIST_PATTERNS), 32'd7);
    if (!watch_started || watch_done) fail("the PATTERNS write did not land inside the session");
    wait_watch("register session");
    check_outcome(o, 1'b0, later, "register session");
    check_status(idle_status(), "register session");
    if (watch_capture_offers == 0) fail("the model made no request in a capture cycle");

    top_tests::random_traffic(40);
    top_tests::drain_ports();
    check_lookups(2, "after the register session");
    top_tests::report_traffic("traffic");
    if (reads_checked == 0) fail("no read was judged");
  endtask

  // Stuck-at faults on model nets: the same wrong signature twice
  static task test_stuck();
    settings_t s;
    outcome_t o;
    string nets[$];
    int unsigned indices[$];
    bit values[$];

    power_on(1'b0, "power-on");
    s = poweron_settings();
    nets = '{"hit", "eq"};
    indices = '{0, 5};
    values = '{1'b1, 1'b1};
    foreach (nets[i]) begin
      string label;
      label = $sformatf("%s[%0d] stuck at %0d", nets[i], indices[i], values[i]);
      o = predict(s, nets[i], indices[i], values[i]);
      if (!o.hard || o.sig1 == s.expect_sig)
        fail($sformatf("reference: %s is not a hard fault (SIG1 %08h)", label, o.sig1));
      @(negedge u_h.clk);
      model_fault(i);
      session(s, o, label);
      model_release();
    end

    // the model is whole again
    o = predict(s);
    session(s, o, "after release");
    check_lookups(3, "after the faults");
  endtask

  // A second run that differs: an unmasked X path, then a fault in the first
  // run only
  static task test_unstable();
    settings_t s;
    outcome_t o;
    outcome_t good;
    bit [31:0] faulty;
    logic [31:0] words[9];
    logic [31:0] want;

    power_on(1'b0, "power-on");

    // X paths unmasked. The free-running source has a period of 127
    // cycles, so a run length that is no multiple of it captures other values
    // in the second run.
    s = poweron_settings();
    s.mask = '0;
    o = predict(s);
    if (o.known) fail("reference: the X paths do not make the signature unknown");
    if (cnm_ref_lbist_pkg::lbist_ref::run_cycles(s) % 127 == 0)
      fail("test: the run length is a multiple of the X source's period");
    write_settings(s);
    watch(s, 2, 1'b0);
    start_command(1 << CTRL_LBIST);
    wait_watch("unmasked X paths");
    read_block(words);
    want = '0;
    want[LBIST_ST_DONE] = 1'b1;
    want[LBIST_ST_FAIL] = 1'b1;
    want[LBIST_ST_REPEATED] = 1'b1;
    want[LBIST_ST_UNSTABLE] = 1'b1;
    if (words[8] !== want || words[6] === words[7] || words[6] === s.expect_sig ||
        $isunknown(words[6]) || $isunknown(words[7]))
      fail($sformatf("unmasked X paths: %s, expected STATUS %08h and two different signatures",
                     block_string(words), want));
    $display("unmasked X paths: SIG1 %08h SIG2 %08h", words[6], words[7]);

    // eq of way 9 stuck at 1 in the first run only, released in its check
    // cycle. The run is long enough for the TAP write to return within it.
    s = poweron_settings();
    s.patterns = 60;
    s = passing(s);
    write_settings(s);
    faulty = signature(s, "eq", 9, 1'b1);
    good = predict(s);
    o = good;
    o.sig1 = faulty;
    o.sig2 = good.sig1;
    o.pass = 1'b0;
    o.fail = 1'b1;
    o.repeated = 1'b1;
    o.unstable = 1'b1;
    o.hard = 1'b0;
    o.runs = 2;
    if (faulty == good.sig1) fail("reference: eq[9] stuck at 1 does not change the signature");
    watch(s, 2, 1'b0);
    @(negedge u_h.clk);
    model_fault(2);
    start_command(1 << CTRL_LBIST);
    while (!(watch_started && watch_t >= watch_run_len)) @(negedge u_h.clk);
    if (watch_t != watch_run_len)
      fail($sformatf("fault released in session cycle %0d, after the check cycle %0d", watch_t + 1,
                     watch_run_len));
    model_release();
    wait_watch("fault in the first run");
    check_outcome(o, 1'b0, s, "fault in the first run");
    check_status(idle_status(), "fault in the first run");
    check_lookups(4, "after the unstable sessions");
  endtask

  // Masked X paths pass
  static task test_masked();
    settings_t s;
    outcome_t o;
    power_on(1'b0, "power-on");
    s = poweron_settings();
    s.seed = 32'hC0FF_EE01;
    s.patterns = 20;
    s.mask = 32'hC000_0000;
    s = passing(s);
    o = predict(s);
    if (!o.known || !o.pass) fail("reference: the masked session does not pass");
    write_settings(s);
    session(s, o, "masked X paths");
    check_lookups(5, "after the masked session");
  endtask

  // Control points off and on give the reference's two signatures
  static task test_tp();
    settings_t s;
    outcome_t o;
    bit [31:0] sig_off;
    bit [31:0] sig_on;
    power_on(1'b0, "power-on");

    // At the 16 patterns of the power-on settings no control point changes a
    // captured bit, so this test takes more
    s = poweron_settings();
    s.patterns = 64;
    s.tp_en = 1'b0;
    sig_off = signature(s);
    s.tp_en = 1'b1;
    sig_on = signature(s);
    $display("reference: TP_EN 0 gives %08h, TP_EN 1 gives %08h", sig_off, sig_on);
    if (sig_off == sig_on) fail("reference: the control points do not change the signature");

    // TP_EN 0 against the signature with control points: one failing run
    s.tp_en = 1'b0;
    s.repeat_run = 1'b0;
    s.expect_sig = sig_on;
    o = predict(s);
    if (o.sig1 != sig_off || !o.fail || o.runs != 1) fail("reference: TP_EN 0 outcome");
    write_settings(s);
    session(s, o, "TP_EN 0");

    s.tp_en = 1'b1;
    o = predict(s);
    if (o.sig1 != sig_on || !o.pass) fail("reference: TP_EN 1 outcome");
    write_settings(s);
    session(s, o, "TP_EN 1");
  endtask

  // The bank ports refuse the model's requests and return zero read data
  // during a session. BFM requests posted during the session wait for it.
  static task test_ports();
    settings_t s;
    outcome_t o;
    longint unsigned offers;
    longint unsigned takes;
    longint unsigned checks;
    power_on(1'b0, "power-on");
    s = poweron_settings();
    s.patterns = 40;
    s = passing(s);
    o = predict(s);
    write_settings(s);

    // words the BFM reads later, not zero, so that zero read data is no accident
    for (int t = 0; t < TAGS_PER_BANK; t++)
      top_tests::post_access(PORT_TAG, 0, 1'b1, t, 3, DAT_BITS'({TAG_BITS{1'b1}}));
    top_tests::post_access(PORT_DAT, 0, 1'b1, 2, 12, '1);
    top_tests::post_access(PORT_SF, 0, 1'b1, 1, 3, '1);
    top_tests::drain_ports();

    offers = u_h.u_cc_hookup.session_offers;
    takes = u_h.u_cc_hookup.session_takes;
    checks = u_h.u_cc_hookup.zero_checks;
    watch(s, o.runs, 1'b0);
    start_command(1 << CTRL_LBIST);
    for (int b = 0; b < NUM_BANKS; b++) begin
      top_tests::post_access(PORT_DAT, b, 1'b0, 2, 12, '0);
      top_tests::post_access(PORT_TAG, b, 1'b0, 0, 3, '0);
      top_tests::post_access(PORT_SF, b, 1'b0, 0, 3, '0);
    end
    wait_watch("session with port traffic");
    check_outcome(o, 1'b0, s, "session with port traffic");
    offers = u_h.u_cc_hookup.session_offers - offers;
    takes = u_h.u_cc_hookup.session_takes - takes;
    checks = u_h.u_cc_hookup.zero_checks - checks;
    $display("model requests in %0d session cycles (%0d in capture cycles), %0d taken; BFM requests in %0d cycles; %0d port takes; read data checked in %0d cycles",
             offers, watch_capture_offers, takes, watch_bfm_offers, watch_takes, checks);
    if (offers == 0 || watch_capture_offers == 0) fail("the model made no request during the session");
    if (takes != 0) fail($sformatf("%0d model requests taken during the session", takes));
    if (watch_bfm_offers == 0) fail("no BFM request waited during the session");
    if (watch_takes != 0) fail($sformatf("%0d port requests taken during the session", watch_takes));
    // Judged from cycle 1 to the cycle the results are set, one cycle fewer
    // than func_ready is low
    if (checks != watch_end - 1)
      fail($sformatf("read data judged in %0d cycles of the session, expected %0d", checks,
                     watch_end - 1));
    top_tests::drain_ports();
    check_lookups(6, "after the session");
    top_tests::report_traffic("traffic");
    if (reads_checked == 0) fail("no read was judged");
  endtask

  // Refused commands and settings
  static task test_refusals();
    settings_t s;
    settings_t good;
    outcome_t o;
    logic [31:0] want[9];
    logic [31:0] words[9];
    logic [31:0] data;
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    int ids[$];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    logic [31:0] records[NUM_FUSE_RECORDS];
    int count;

    u_h.u_efuse.erase_all();
    power_on(1'b0, "power-on");

    // a passing session leaves results that every refusal must keep
    good = poweron_settings();
    good.patterns = 12;
    good = passing(good);
    o = predict(good);
    write_settings(good);
    session(good, o, "first session");
    block_words(good, o.sig1, o.sig2, cnm_ref_lbist_pkg::status_word(o, 1'b0), want);

    // each setting that fails the command checks, written alone and put back
    ports_busy = 0;
    ports_watch_on = 1'b1;
    for (int n = 0; n < 9; n++) begin
      string label;
      int unsigned offset;
      s = good;
      case (n)
        0: s.seed = 0;
        1: s.shift = 0;
        2: s.shift = LBIST_SHIFT_MAX + 1;
        3: s.patterns = 0;
        4: s.dead = 0;
        5: s.captures = 0;
        6: s.captures = 3;
        7: s.rst_len = 1;
        default: s.rst_len = 0;
      endcase
      offset = n == 0 ? LBIST_SEED : n < 3 ? LBIST_SHIFT : n == 3 ? LBIST_PATTERNS : LBIST_CTRL;
      label = $sformatf("refused settings %0d (%s)", n, settings_string(s));
      if (cnm_ref_lbist_pkg::settings_ok(s)) fail($sformatf("reference accepts %s", label));
      writes = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
      addrs = '{lbist_addr(UNIT_REG_W'(offset)), REG_CTRL, REG_STATUS, REG_STATUS, lbist_addr(UNIT_REG_W'(offset)),
                lbist_addr(LBIST_SIG1), lbist_addr(LBIST_SIG2), lbist_addr(LBIST_STATUS),
                lbist_addr(UNIT_REG_W'(offset))};
      wdata = '{cnm_ref_lbist_pkg::setting_word(s, offset), 32'h1 << CTRL_LBIST, 0,
                32'h1 << ST_CMD_ERR, 0, 0, 0, 0, cnm_ref_lbist_pkg::setting_word(good, offset)};
      top_tests::reg_stream(writes, addrs, wdata, rdata);
      if (rdata[2] !== (idle_status() | 32'h1 << ST_CMD_ERR))
        fail($sformatf("%s: STATUS %08h, expected CMD_ERR", label, rdata[2]));
      if (rdata[4] !== cnm_ref_lbist_pkg::setting_word(s, offset) || rdata[5] !== want[6] ||
          rdata[6] !== want[7] || rdata[7] !== want[8])
        fail($sformatf("%s: register %08h, SIG1 %08h, SIG2 %08h, LBIST_STATUS %08h", label, rdata[4],
                       rdata[5], rdata[6], rdata[7]));
    end
    ports_watch_on = 1'b0;
    if (ports_busy != 0)
      fail($sformatf("refused settings: controller ports left idle in %0d cycles", ports_busy));
    check_block(want, "after the refused settings");

    // session command together with RUN: the RUN runs, the session is refused
    run_range(0, 31);
    u_h.offline_active = 1;
    ports_busy = 0;
    ports_watch_on = 1'b1;
    start_command(1 << CTRL_RUN | 1 << CTRL_LBIST);
    stream_status(data);
    if (!data[ST_BUSY] || !data[ST_CMD_ERR])
      fail($sformatf("RUN with LBIST: STATUS %08h, expected BUSY and CMD_ERR", data));
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_CMD_ERR);

    // session command during the RUN
    start_command(1 << CTRL_LBIST);
    stream_status(data);
    if (!data[ST_BUSY] || !data[ST_CMD_ERR])
      fail($sformatf("LBIST during RUN: STATUS %08h, expected BUSY and CMD_ERR", data));
    top_tests::wait_status(ST_RUN_DONE, 1'b1, 400, "RUN");
    repeat (4) @(posedge u_h.clk);
    u_h.offline_active = 0;
    ports_watch_on = 1'b0;
    if (ports_busy != 0)
      fail($sformatf("the controller ports left idle in %0d cycles of the RUN", ports_busy));
    check_block(want, "LBIST during RUN");
    check_status(idle_status() | 32'h1 << ST_RUN_DONE | 32'h1 << ST_CMD_ERR, "LBIST during RUN");
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_RUN_DONE | 32'h1 << ST_CMD_ERR);

    // a session with everything else refused inside it
    s = good;
    s.patterns = 300;
    s = passing(s);
    o = predict(s);
    write_settings(s);
    block_words(s, o.sig1, o.sig2, cnm_ref_lbist_pkg::status_word(o, 1'b0), want);
    watch(s, o.runs, 1'b0);
    start_command(1 << CTRL_LBIST);
    writes = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0};
    addrs = '{REG_CTRL, REG_STATUS, lbist_addr(LBIST_STATUS), REG_STATUS, REG_CTRL, REG_STATUS,
              REG_STATUS, REG_CTRL, REG_STATUS, REG_STATUS, REG_CTRL, REG_STATUS, lbist_addr(LBIST_STATUS)};
    wdata = '{32'h1 << CTRL_LBIST, 0, 0, 32'h1 << ST_CMD_ERR, 32'h1 << CTRL_RUN, 0,
              32'h1 << ST_CMD_ERR, 32'h1 << CTRL_FUSE_PROG, 0, 32'h1 << ST_CMD_ERR,
              32'h1 << CTRL_RELOAD, 0, 0};
    top_tests::reg_stream(writes, addrs, wdata, rdata);
    if (rdata[1] !== (32'h1 << ST_BUSY | 32'h1 << ST_POWERON_DONE | 32'h1 << ST_CMD_ERR))
      fail($sformatf("LBIST during a session: STATUS %08h", rdata[1]));
    if (rdata[2] !== 32'h1 << LBIST_ST_BUSY)
      fail($sformatf("LBIST during a session: LBIST_STATUS %08h", rdata[2]));
    if (rdata[5] !== (32'h1 << ST_BUSY | 32'h1 << ST_POWERON_DONE | 32'h1 << ST_CMD_ERR))
      fail($sformatf("RUN during a session: STATUS %08h", rdata[5]));
    if (rdata[8] !== (32'h1 << ST_BUSY | 32'h1 << ST_POWERON_DONE | 32'h1 << ST_CMD_ERR))
      fail($sformatf("FUSE_PROG during a session: STATUS %08h", rdata[8]));
    if (rdata[11] !== (32'h1 << ST_BUSY | 32'h1 << ST_POWERON_DONE | 32'h1 << ST_CMD_ERR))
      fail($sformatf("RELOAD during a session: STATUS %08h", rdata[11]));
    if (rdata[12] !== 32'h1 << LBIST_ST_BUSY)
      fail($sformatf("still in the session: LBIST_STATUS %08h, the session must outlast the commands",
                     rdata[12]));
    wait_watch("session with refused commands");
    check_block(want, "session with refused commands");
    check_status(idle_status() | 32'h1 << ST_CMD_ERR, "session with refused commands");
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_CMD_ERR);

    // fuse candidates from a RUN over four faulty tag arrays of bank 2
    ids = '{136, 137, 138, 139};
    foreach (ids[i])
      for (int r = 0; r < 3; r++) top_tests::stuck_at(ids[i], 10 + 40 * r, 5 + 30 * r + i, r % 2);
    run_range(136, 139);
    u_h.offline_active = 1;
    start_command(1 << CTRL_RUN);
    top_tests::wait_status(ST_RUN_DONE, 1'b1, 400, "RUN with faults");
    repeat (4) @(posedge u_h.clk);
    u_h.offline_active = 0;
    top_tests::check_array_list(ids, "RUN with faults");
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_RUN_DONE);
    top_tests::read_array_list(ids, results, images);
    count = program_records(images, records);
    $display("expecting %0d fuse records", count);
    if (count < 8) fail($sformatf("only %0d fuse candidates, programming may end too soon", count));

    // FUSE_PROG together with LBIST: the session is taken, FUSE_PROG refused
    o = predict(s);
    watch(s, o.runs, 1'b0);
    start_command(1 << CTRL_FUSE_PROG | 1 << CTRL_LBIST);
    wait_watch("session with FUSE_PROG in its command");
    check_block(want, "session with FUSE_PROG in its command");
    check_status(idle_status() | 32'h1 << ST_CMD_ERR, "session with FUSE_PROG in its command");
    if (u_h.u_efuse.peek(0) != '0) fail("a fuse was programmed by a refused FUSE_PROG");
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_CMD_ERR);

    // session command during fuse programming
    ports_busy = 0;
    ports_watch_on = 1'b1;
    writes = '{1'b1, 1'b1, 1'b0, 1'b0};
    addrs = '{REG_CTRL, REG_CTRL, REG_STATUS, lbist_addr(LBIST_STATUS)};
    wdata = '{32'h1 << CTRL_FUSE_PROG, 32'h1 << CTRL_LBIST, 0, 0};
    top_tests::reg_stream(writes, addrs, wdata, rdata);
    if (!rdata[2][ST_FUSE_BUSY])
      fail($sformatf("STATUS %08h: programming ended before the session command, test too short",
                     rdata[2]));
    if (!rdata[2][ST_CMD_ERR] || rdata[2][ST_BUSY])
      fail($sformatf("LBIST during FUSE_PROG: STATUS %08h, expected CMD_ERR without BUSY", rdata[2]));
    if (rdata[3] !== cnm_ref_lbist_pkg::status_word(o, 1'b0))
      fail($sformatf("LBIST during FUSE_PROG: LBIST_STATUS %08h", rdata[3]));
    top_tests::wait_status(ST_FUSE_DONE, 1'b1, 400, "programming");
    ports_watch_on = 1'b0;
    if (ports_busy != 0)
      fail($sformatf("the controller ports left idle in %0d cycles of programming", ports_busy));
    check_block(want, "LBIST during FUSE_PROG");
    top_tests::reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != count) fail($sformatf("FUSE %08h after programming", data));
    check_status(idle_status() | 32'h1 << ST_CMD_ERR | 32'h1 << ST_FUSE_DONE, "LBIST during FUSE_PROG");
    top_tests::reg_write(REG_STATUS, 32'h1 << ST_CMD_ERR | 32'h1 << ST_FUSE_DONE);
    top_tests::traffic_on(ids);
    top_tests::report_traffic("traffic");
  endtask

  static task stream_status(output logic [31:0] data);
    bit writes[$];
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    writes = '{1'b0};
    addrs = '{REG_STATUS};
    wdata = '{0};
    top_tests::reg_stream(writes, addrs, wdata, rdata);
    data = rdata[0];
  endtask

  // RANGE and the model's prediction of a RUN of March C- over first to last
  static task run_range(input int first, input int last);
    march_elem_t none[MAX_ELEMS];
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    top_tests::reg_write(REG_RANGE, 32'(last << RANGE_LAST_LSB | first << RANGE_FIRST_LSB));
    top_tests::run_first = first;
    top_tests::run_last = last;
    top_tests::set_session_params(first, last, 16, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
    top_tests::model_run();
  endtask

  // i_rst_n in a session: idle ports from the first reset edge, the
  // controller held in reset RST_LEN cycles past it, a new power-on flow, no
  // result, and a working model afterwards
  static task test_reset();
    settings_t s;
    outcome_t o;
    settings_t reset_values;
    logic [31:0] want[9];
    longint unsigned at[2];
    string phases[2];

    power_on(1'b0, "power-on");
    reset_values = poweron_settings();
    s = reset_values;
    s.patterns = 60;
    s.rst_len = 9;
    s = passing(s);
    o = predict(s);

    // late enough for the TAP write that starts the session to have returned
    at[0] = s.dead + 1 + 30 * ((s.shift + 2) * s.div + 2 * s.dead + s.captures) + 10;
    at[1] = cnm_ref_lbist_pkg::lbist_ref::run_cycles(s) * o.runs + 3;
    phases = '{"shift", "reset pulse"};
    for (int k = 0; k < 2; k++) begin
      cnm_ref_lbist_pkg::lbist_cycle_t want_cycle;
      string label;
      label = $sformatf("reset in the %s", phases[k]);
      write_settings(s);
      want_cycle = cnm_ref_lbist_pkg::lbist_ref::cycle_at(s, o.runs, at[k]);
      if (want_cycle.phase != (k == 0 ? cnm_ref_lbist_pkg::PH_LOAD :
                               cnm_ref_lbist_pkg::PH_RESET_PULSE))
        fail($sformatf("test: cycle %0d is in the %s", at[k],
                       cnm_ref_lbist_pkg::phase_name(want_cycle.phase)));
      watch(s, o.runs, 1'b0);
      start_command(1 << CTRL_LBIST);
      while (!(watch_started && watch_t + 1 >= at[k])) @(negedge u_h.clk);
      if (watch_t + 1 != at[k])
        fail($sformatf("%s: reached session cycle %0d only after cycle %0d", label, watch_t + 1,
                       at[k]));
      watch_on = 1'b0;
      $display("%s: i_rst_n falls in session cycle %0d (%s)", label, at[k],
               cnm_ref_lbist_pkg::phase_name(want_cycle.phase));
      reset_during_session(label);
      block_words(reset_values, 0, 0, 0, want);
      check_block(want, label);
      check_status(idle_status(), label);
      check_lookups(7 + k, label);
    end
    top_tests::report_traffic("traffic");
  endtask

  static task reset_during_session(input string label);
    int unsigned rst_len;
    int unsigned cycles;
    logic [4:0] ports;
    logic [4:0] idle;
    rst_len = `CNM_CC_LBIST_RST_LEN;
    idle = 5'b10000;

    // called at a falling edge, so the reset is first sampled at the edge
    // that ends this cycle
    u_h.rst_n = 1'b0;
    @(posedge u_h.clk);
    for (int n = 0; n < RESET_CYCLES; n++) begin
      @(posedge u_h.clk);
      ports = watch_ports();
      if (ports !== (idle | 5'b00001))
        fail($sformatf("%s: reset cycle %0d, clk_en scan_en test_mode tp_en rst %b", label, n, ports));
    end
    top_tests::predict_power_on(1'b0);
    @(negedge u_h.clk);
    u_h.rst_n = 1'b1;

    // cycle 0 is the first with i_rst_n high
    cycles = 0;
    while (u_h.func_ready !== 1'b1 && cycles < top_tests::POWERON_TIMEOUT) begin
      @(posedge u_h.clk);
      ports = watch_ports();
      if (ports !== (cycles < rst_len ? idle | 5'b00001 : idle))
        fail($sformatf("%s: cycle %0d after reset, clk_en scan_en test_mode tp_en rst %b", label, cycles,
                       ports));
      if (u_h.cc_scan_in !== '0) fail($sformatf("%s: scan_in %h after reset", label, u_h.cc_scan_in));
      cycles++;
    end
    top_tests::wait_ready(label);
  endtask

  // One long session
  static task test_long();
    settings_t s;
    outcome_t o;
    power_on(1'b0, "power-on");
    s = poweron_settings();
    s.seed = 32'h9E37_79B9;
    s.shift = 38;
    s.patterns = 2000;
    s.dead = 1;
    s.captures = 2;
    s.rst_len = 3;
    s = passing(s);
    o = predict(s);
    $display("session settings: %s, %0d cycles", settings_string(s),
             cnm_ref_lbist_pkg::lbist_ref::func_ready_low_cycles(s, o.runs));
    write_settings(s);
    session(s, o, "long session");
    check_lookups(9, "after the long session");
  endtask

  // Four-state run: the X sources of the model are unknown, and masked
  // sessions still give the reference's signature
  static task test_4state();
    settings_t s;
    outcome_t o;
    s = poweron_settings();
    o = predict(s);
    if ($isunknown(u_h.u_cc_hookup.u_cc.xnf) !== 1'b1)
      fail($sformatf("the model's free-running X source starts known (%b)", u_h.u_cc_hookup.u_cc.xnf));
    watch(s, o.runs, 1'b1);
    power_on(1'b1, "power-on with the strap");
    wait_watch("power-on session");
    check_outcome(o, 1'b1, s, "power-on session");
    $display("power-on session: scan outputs unknown in %0d cycles", watch_unknown_out);
    if (watch_unknown_out == 0) fail("no unknown value reached the scan outputs in the session");
    if ($isunknown(u_h.u_cc_hookup.u_cc.xnf) !== 1'b1)
      fail("the model's free-running X source became known");

    s.seed = 32'h0BAD_F00D;
    s.patterns = 10;
    s = passing(s);
    o = predict(s);
    write_settings(s);
    session(s, o, "masked register session");
    check_lookups(10, "after the sessions");
    top_tests::report_traffic("traffic");
  endtask

  static task run(input string name);
    if (!$value$plusargs("SEED=%d", top_tests::seed)) top_tests::seed = 1;
    u_h.u_bfm.log_completed = 1'b0;
    port_checks = 1'b1;
    void'($urandom(top_tests::seed));

    // The TAP model raises TRST at time 0, so it is pulled low after that
    @(negedge u_h.clk);
    u_h.u_tap.trst_assert();
    repeat (5) @(negedge u_h.tck);
    u_h.u_tap.trst_release();
    u_h.tap_idle(1);
    repeat (4) @(negedge u_h.clk);

    case (name)
      "lbist_poweron": test_poweron();
      "lbist_tap": test_tap();
      "lbist_stuck": test_stuck();
      "lbist_unstable": test_unstable();
      "lbist_masked": test_masked();
      "lbist_tp": test_tp();
      "lbist_ports": test_ports();
      "lbist_refusals": test_refusals();
      "lbist_reset": test_reset();
      "lbist_long": test_long();
      "lbist_4state": test_4state();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (read_errors > 0) fail($sformatf("%0d read errors", read_errors));
  endtask

endclass
