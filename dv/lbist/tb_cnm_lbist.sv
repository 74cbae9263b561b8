// Logic BIST controller unit test against the reference model
module tb_cnm_lbist
  import cnm_pkg::*;
  import cnm_ref_lbist_pkg::*;
();

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned ACK_LIMIT = 20;
  localparam int unsigned NUM_OFFSETS = 32;
  localparam int unsigned NUM_SETTINGS = 6;
  localparam logic [31:0] CTRL_FIELDS = 32'h00FF_0F3F;

  // Reset values of the controller under test: away from the defaults and
  // from zero, or with +DEFAULTS the power-on defaults of the module itself
  localparam lbist_cfg_t SET_CFG = '{
      ctrl: 32'h0005_031E,
      shift: 11'd12,
      patterns: 16'd5,
      seed: 32'h1234_5679,
      mask: 32'h0000_0100,
      expect_sig: 32'h0BAD_F00D
  };
  localparam lbist_cfg_t DEFAULT_CFG = '{
      ctrl: 32'h0010_040D,
      shift: 11'd1024,
      patterns: 16'd256,
      seed: 32'h0000_0001,
      mask: 32'h0000_0000,
      expect_sig: 32'h0000_0000
  };

  logic use_defaults;
  lbist_cfg_t reset_cfg;
  int unsigned reset_rst_len;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  int unsigned errors;
  int unsigned sessions_checked;
  int unsigned resets_checked;
  string test_name;
  string line_name;

  reg_req_t req;
  reg_rsp_t rsp;
  logic cfg_ok;
  logic accept;
  logic poweron;
  logic start;
  logic done;
  logic cc_test_mode;
  logic cc_clk_en;
  logic cc_scan_en;
  logic cc_tp_en;
  logic [NUM_SCAN_PATHS-1:0] cc_scan_in;
  logic [NUM_SCAN_PATHS-1:0] cc_scan_out;
  logic cc_rst;

  // Stub controller set-up
  int unsigned stub_length[NUM_SCAN_PATHS];
  logic stub_x_path;
  logic stub_arm;
  int unsigned fault_mode;
  int unsigned fault_path;
  int unsigned fault_pos;
  int unsigned fault_capture;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $error("watchdog");
      $display("FAIL %s: watchdog after %0d cycles", line_name, cycle);
      $finish;
    end
  end

  tb_lbist_pair #(
      .RESET_CFG(SET_CFG)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_defaults    (use_defaults),
      .i_reg_req     (req),
      .o_reg_rsp     (rsp),
      .o_cfg_ok      (cfg_ok),
      .i_accept      (accept),
      .i_poweron     (poweron),
      .i_start       (start),
      .o_done        (done),
      .o_cc_test_mode(cc_test_mode),
      .o_cc_clk_en   (cc_clk_en),
      .o_cc_scan_en  (cc_scan_en),
      .o_cc_tp_en    (cc_tp_en),
      .o_cc_scan_in  (cc_scan_in),
      .i_cc_scan_out (cc_scan_out),
      .o_cc_rst      (cc_rst)
  );

  // Root clock gate of the controller: latch while the clock is low, then AND
  logic cc_gate_en;
  logic cc_clk;

  always_latch if (!clk) cc_gate_en = cc_clk_en;

  assign cc_clk = clk & cc_gate_en;

  tb_cc_stub u_stub (
      .i_clk          (clk),
      .i_cc_clk       (cc_clk),
      .i_rst          (cc_rst),
      .i_test_mode    (cc_test_mode),
      .i_scan_en      (cc_scan_en),
      .i_tp_en        (cc_tp_en),
      .i_scan_in      (cc_scan_in),
      .o_scan_out     (cc_scan_out),
      .i_length       (stub_length),
      .i_x_path       (stub_x_path),
      .i_arm          (stub_arm),
      .i_fault_mode   (fault_mode),
      .i_fault_path   (fault_path),
      .i_fault_pos    (fault_pos),
      .i_fault_capture(fault_capture)
  );

  function automatic void fail(input string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endfunction

  // Stub set-up and prediction

  // Path lengths from 1 to longest, path 3 the longest
  task automatic set_lengths(input int unsigned longest);
    for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++)
      stub_length[c] = (c == 3) ? longest : 1 + (c * 37 + 11) % longest;
  endtask

  task automatic set_fault(input int unsigned mode, input int unsigned path, input int unsigned pos,
                           input int unsigned capture);
    fault_mode = mode;
    fault_path = path;
    fault_pos = pos;
    fault_capture = capture;
  endtask

  function automatic lbist_stub_controller stub_model();
    lbist_stub_controller model;
    model = new(stub_length, stub_x_path);
    model.fault_mode = fault_mode;
    model.fault_path = fault_path;
    model.fault_pos = fault_pos;
    model.fault_capture = fault_capture;
    return model;
  endfunction

  function automatic lbist_outcome_t predict(input lbist_settings_t s);
    lbist_ref model;
    model = new(stub_model());
    model.scan_in = cc_scan_in;
    return model.session(s);
  endfunction

  function automatic lbist_settings_t short_settings();
    lbist_settings_t s;
    s = default_settings();
    s.seed = $urandom() | 32'h1;
    s.shift = 12;
    s.patterns = 6;
    s.div = 1;
    s.dead = 2;
    s.captures = 1;
    s.rst_len = 4;
    s.tp_en = 1'b1;
    s.repeat_run = 1'b0;
    s.mask = '0;
    s.expect_sig = '0;
    return s;
  endfunction

  function automatic string settings_text(input lbist_settings_t s);
    return $sformatf(
        "SEED %h SHIFT %0d PATTERNS %0d DIV %0d DEAD %0d CAPTURES %0d RST_LEN %0d TP_EN %0d REPEAT %0d MASK %h EXPECT %h",
        s.seed,
        s.shift,
        s.patterns,
        s.div,
        s.dead,
        s.captures,
        s.rst_len,
        s.tp_en,
        s.repeat_run,
        s.mask,
        s.expect_sig
    );
  endfunction

  // Session monitor. Each posedge judges the cycle that ends there: the
  // controller ports against the reference's phase table while a session
  // runs, the idle values otherwise, and o_cc_rst against the reset rule.
  lbist_settings_t mon_s;
  int unsigned mon_runs;
  bit mon_armed;
  bit mon_active;
  bit mon_finished;
  bit mon_aborted;
  longint unsigned mon_t;
  longint unsigned mon_done_at;
  bit [31:0] mon_prpg;
  bit [31:0] mon_in_expected;
  longint unsigned mon_pulse;
  longint unsigned mon_shift_edges;
  longint unsigned mon_capture_edges;
  bit [31:0] last_scan_in;
  bit last_shift;
  bit checking;
  bit scan_in_zero;
  int unsigned rst_hold;

  // Capture consistency of the stub module and the reference's class
  lbist_stub_controller shadow;
  bit shadow_pending;

  function automatic void check_idle_cycle();
    if (cc_clk_en !== 1'b1 || cc_test_mode !== 1'b0 || cc_scan_en !== 1'b0 || cc_tp_en !== 1'b0)
      fail($sformatf(
           "idle ports: clk_en %b test_mode %b scan_en %b tp_en %b",
           cc_clk_en,
           cc_test_mode,
           cc_scan_en,
           cc_tp_en
           ));
    if (cc_rst !== (rst_hold > 0))
      fail($sformatf("o_cc_rst %b outside a session, expected %b", cc_rst, rst_hold > 0));
    if (done !== 1'b0) fail("o_done outside a session");
    if (rst_n) begin
      if (scan_in_zero && cc_scan_in !== '0)
        fail($sformatf("o_cc_scan_in %h after reset, expected 0", cc_scan_in));
      if (!scan_in_zero && cc_scan_in !== last_scan_in)
        fail($sformatf("o_cc_scan_in changed outside a session, %h to %h", last_scan_in, cc_scan_in
             ));
    end
  endfunction

  function automatic void check_session_cycle();
    lbist_cycle_t e;
    e = lbist_ref::cycle_at(mon_s, mon_runs, mon_t);
    if (cc_clk_en !== e.clk_en || cc_scan_en !== e.scan_en || cc_test_mode !== e.test_mode ||
        cc_tp_en !== e.tp_en || cc_rst !== e.rst || done !== e.done)
      fail($sformatf(
           "session cycle %0d (%s, run %0d, load %0d): clk_en %b scan_en %b test_mode %b tp_en %b rst %b done %b, expected %b %b %b %b %b %b",
           mon_t,
           phase_name(
               e.phase
           ),
           e.run,
           e.load,
           cc_clk_en,
           cc_scan_en,
           cc_test_mode,
           cc_tp_en,
           cc_rst,
           done,
           e.clk_en,
           e.scan_en,
           e.test_mode,
           e.tp_en,
           e.rst,
           e.done
           ));
    if (done === 1'b1) mon_done_at = mon_t;

    // Scan input: stable between shift edges, the phase shifter's output of
    // the previous PRPG state at each shift edge after the first of a run
    if (cc_scan_in !== last_scan_in && !last_shift)
      fail($sformatf("o_cc_scan_in changed without a shift edge in session cycle %0d", mon_t));
    if (e.phase == PH_ENTRY && mon_t == 1 + longint'(e.run) * lbist_ref::run_cycles(mon_s)) begin
      mon_prpg  = mon_s.seed;
      mon_pulse = 0;
    end
    if (cc_clk_en === 1'b1 && cc_scan_en === 1'b1) begin
      if (mon_pulse > 0 && cc_scan_in !== mon_in_expected)
        fail($sformatf(
             "shift edge %0d of run %0d: o_cc_scan_in %h, expected %h",
             mon_pulse,
             e.run,
             cc_scan_in,
             mon_in_expected
             ));
      mon_in_expected = phase_shift(mon_prpg);
      mon_prpg = prpg_step(mon_prpg);
      mon_pulse++;
      mon_shift_edges++;
    end

    // Capture edge: apply the class's capture to the stub's present state
    if (cc_clk_en === 1'b1 && cc_scan_en === 1'b0 && cc_test_mode === 1'b1) begin
      mon_capture_edges++;
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) shadow.flops[c] = u_stub.flops[c];
      shadow.captures_seen = u_stub.captures_seen;
      shadow.capture(cc_tp_en);
      shadow_pending = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (checking) begin
      if (mon_active) check_session_cycle();
      else check_idle_cycle();
    end
    last_scan_in = cc_scan_in;
    last_shift   = cc_clk_en === 1'b1 && cc_scan_en === 1'b1;

    // Next cycle
    if (!rst_n) begin
      if (mon_active || mon_armed) mon_aborted = 1'b1;
      mon_active = 1'b0;
      mon_armed = 1'b0;
      checking = 1'b1;
      scan_in_zero = 1'b1;
      rst_hold = reset_rst_len;
    end else begin
      if (rst_hold > 0) rst_hold--;
      if (mon_active) begin
        if (lbist_ref::cycle_at(mon_s, mon_runs, mon_t).phase == PH_IDLE) begin
          mon_active   = 1'b0;
          mon_finished = 1'b1;
        end else begin
          mon_t++;
        end
      end else if (mon_armed && start) begin
        mon_armed = 1'b0;
        mon_active = 1'b1;
        mon_t = 1;
        scan_in_zero = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (shadow_pending) begin
      shadow_pending = 1'b0;
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        if (shadow.path_unknown(c)) continue;
        for (int unsigned k = 0; k < stub_length[c]; k++) begin
          if (u_stub.flops[c][k] !== shadow.flops[c][k])
            fail($sformatf("stub and its class differ after a capture at path %0d flop %0d", c, k));
        end
      end
    end
  end

  // Sessions

  typedef struct {
    int unsigned start_gap;  // cycles from acceptance to the start, at least 1
    bit poweron;
    bit busy_reads;  // read the results while BUSY
    bit writes;  // write every register during the session
    longint unsigned reset_at;  // session cycle of a reset, 0 for none
    int unsigned reset_cycles;
    bit reset_before_start;  // reset between acceptance and start instead
    bit results;  // read the results at the end
  } session_opts_t;

  function automatic session_opts_t plain_opts();
    session_opts_t opts;
    opts.start_gap = 1 + $urandom_range(3);
    opts.poweron = 1'b0;
    opts.busy_reads = 1'b0;
    opts.writes = 1'b0;
    opts.reset_at = 0;
    opts.reset_cycles = 1;
    opts.reset_before_start = 1'b0;
    opts.results = 1'b1;
    return opts;
  endfunction

  // Test steps and tests are static methods of one class, so that Verilator
  // builds each body once instead of inlining it at every call
  class lbist_unit_tests;

    // Register port

    static task reg_access(input bit write, input logic [4:0] offset, input logic [31:0] wdata,
                           output logic [31:0] rdata, output logic err);
      int unsigned waited;
      @(negedge clk);
      req.valid = 1'b1;
      req.write = write;
      req.addr = REG_ADDR_W'(offset);
      req.wdata = wdata;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (rsp.ack !== 1'b1 && waited < ACK_LIMIT);
      if (rsp.ack !== 1'b1) fail($sformatf("no acknowledge for offset %h", offset));
      rdata = rsp.rdata;
      err   = rsp.err;
      @(negedge clk);
      req.valid = 1'b0;
    endtask

    static task reg_write(input logic [4:0] offset, input logic [31:0] wdata);
      logic [31:0] rdata;
      logic err;
      reg_access(1'b1, offset, wdata, rdata, err);
      if (err !== 1'b0) fail($sformatf("write of offset %h answered err", offset));
    endtask

    static task reg_read(input logic [4:0] offset, output logic [31:0] rdata);
      logic err;
      reg_access(1'b0, offset, '0, rdata, err);
      if (err !== 1'b0) fail($sformatf("read of offset %h answered err", offset));
    endtask

    static task expect_read(input logic [4:0] offset, input logic [31:0] expected,
                            input string what);
      logic [31:0] rdata;
      reg_read(offset, rdata);
      if (rdata !== expected)
        fail($sformatf("%s: offset %h read %h, expected %h", what, offset, rdata, expected));
    endtask

    static task write_settings(input lbist_settings_t s);
      for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++)
        reg_write(5'(offset), setting_word(s, offset));
    endtask

    static task wait_cycles(input longint unsigned n);
      repeat (n) @(posedge clk);
    endtask

    static task dump_settings();
      logic [31:0] words[NUM_SETTINGS];
      for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++)
        reg_read(5'(offset), words[offset]);
      $display("settings registers: CTRL %h SHIFT %h PATTERNS %h SEED %h MASK %h EXPECT %h",
               words[0], words[1], words[2], words[3], words[4], words[5]);
    endtask

    static task expect_cfg_ok(input bit expected, input string what);
      int unsigned late;
      wait_cycles(2);
      @(negedge clk);
      if (cfg_ok !== expected) begin
        // Tell a slow update from a wrong one
        late = 0;
        while (cfg_ok !== expected && late < 20) begin
          @(negedge clk);
          late++;
        end
        dump_settings();
        fail($sformatf(
             "%s: o_cfg_ok %b two cycles after the write, expected %b (%s)",
             what,
             !expected,
             expected,
             (cfg_ok === expected) ? $sformatf(
                 "right %0d cycles later", late
             ) : "still wrong 20 cycles later"
             ));
      end
    endtask

    static task check_busy_reads();
      expect_read(LBIST_STATUS, 32'h1 << LBIST_ST_BUSY, "LBIST_STATUS while BUSY");
      expect_read(LBIST_SIG1, '0, "SIG1 while BUSY");
      expect_read(LBIST_SIG2, '0, "SIG2 while BUSY");
    endtask

    // Random writes to every offset of the block while a session runs
    static task session_writes(ref lbist_settings_t written);
      logic [31:0] word;
      lbist_settings_t next;
      next = short_settings();
      next.patterns = 2 + $urandom_range(4);
      next.div = 2;
      next.captures = 2;
      next.dead = 1;
      next.rst_len = 3;
      next.repeat_run = 1'b1;
      next.mask = $urandom();
      next.expect_sig = $urandom();
      for (int unsigned offset = 0; offset <= LBIST_STATUS; offset++) begin
        word = (offset < NUM_SETTINGS) ? setting_word(next, offset) : $urandom();
        // A refused value first, then the one kept
        if (offset == LBIST_SEED) reg_write(5'(offset), '0);
        reg_write(5'(offset), word);
      end
      written = next;
    endtask

    // One session: settings written, prediction, acceptance, start, checks of
    // every port cycle by the monitor, and the results read back
    static task run_session(input lbist_settings_t s, input session_opts_t opts,
                            input bit write_regs = 1'b1);
      lbist_outcome_t o;
      lbist_settings_t written;
      longint unsigned session_len;
      longint unsigned predicted_done;
      bit did_writes;

      if (write_regs) write_settings(s);
      expect_cfg_ok(1'b1, "before a session");
      o = predict(s);
      if (!o.known) fail("the reference cannot predict this session (unmasked X path)");
      predicted_done = longint'(o.runs) * lbist_ref::run_cycles(s) + s.rst_len;
      $display("%s: session %s, %0d run(s), T_run %0d, o_done in cycle %0d, sig1 %h sig2 %h",
               test_name, settings_text(s), o.runs, lbist_ref::run_cycles(s), predicted_done,
               o.sig1, o.sig2);

      // Shadow of the stub for the capture check, counter from 0
      shadow = stub_model();
      if (fault_mode == 1) begin
        @(negedge clk);
        stub_arm = 1'b1;
        @(negedge clk);
        stub_arm = 1'b0;
      end

      // Acceptance, then the start cycle
      @(negedge clk);
      accept  = 1'b1;
      poweron = opts.poweron;
      @(negedge clk);
      accept = 1'b0;
      poweron = 1'b0;
      did_writes = 1'b0;
      if (opts.reset_before_start) begin
        mon_aborted = 1'b0;
        repeat (opts.start_gap - 1) @(negedge clk);
        rst_n = 1'b0;
        repeat (opts.reset_cycles) @(negedge clk);
        rst_n = 1'b1;
        mon_aborted = 1'b1;
        return;
      end
      if (opts.writes) begin
        // Between acceptance and start, so the copy must already be taken
        reg_write(LBIST_CTRL, ctrl_word(short_settings()) ^ 32'h0000_0103);
      end else if (opts.busy_reads) begin
        check_busy_reads();
      end else begin
        repeat (opts.start_gap - 1) @(negedge clk);
      end
      mon_s = s;
      mon_runs = o.runs;
      mon_finished = 1'b0;
      mon_aborted = 1'b0;
      mon_done_at = 0;
      mon_shift_edges = 0;
      mon_capture_edges = 0;
      mon_armed = 1'b1;
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;

      // While it runs
      session_len = predicted_done + 1;
      while (!mon_finished && !mon_aborted) begin
        if (opts.reset_at != 0 && mon_active && mon_t == opts.reset_at) begin
          rst_n = 1'b0;
          repeat (opts.reset_cycles) @(negedge clk);
          rst_n = 1'b1;
        end else if (opts.busy_reads && mon_active && mon_t + 40 < session_len && $urandom_range(
                15
            ) == 0) begin
          check_busy_reads();
        end else if (opts.writes && !did_writes && mon_active && mon_t + 80 < session_len &&
                     mon_t > session_len / 4) begin
          session_writes(written);
          did_writes = 1'b1;
        end else begin
          @(negedge clk);
        end
      end
      if (opts.reset_at != 0) return;
      if (!opts.results) return;

      if (opts.writes && !did_writes) fail("the session was too short for the register writes");
      if (mon_done_at != predicted_done)
        fail($sformatf("o_done in session cycle %0d, expected %0d", mon_done_at, predicted_done));
      if (mon_done_at + 2 != lbist_ref::func_ready_low_cycles(s, o.runs))
        fail("the reference's two lengths disagree");
      if (mon_shift_edges != longint'(o.runs) * (s.patterns + 1) * (s.shift + 2))
        fail($sformatf("%0d shift edges seen", mon_shift_edges));
      if (mon_capture_edges != longint'(o.runs) * s.patterns * s.captures)
        fail($sformatf("%0d capture edges seen", mon_capture_edges));

      // Results
      expect_read(LBIST_STATUS, status_word(o, opts.poweron), "LBIST_STATUS after the session");
      expect_read(LBIST_SIG1, o.sig1, "SIG1");
      expect_read(LBIST_SIG2, o.sig2, "SIG2");
      if (opts.writes) begin
        for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++) begin
          expect_read(5'(offset), setting_word(written, offset),
                      "register written during a session");
        end
      end
      sessions_checked++;
    endtask

    static task session(input lbist_settings_t s);
      run_session(s, plain_opts());
    endtask

    // Tests

    static task test_signatures();
      lbist_settings_t s;
      lbist_outcome_t  o;
      set_lengths(12);
      for (int round = 0; round < 8; round++) begin
        s = short_settings();
        s.patterns = 3 + $urandom_range(5);
        s.shift = (round == 5) ? 20 : 12;
        case (round)
          2: s.mask = 32'hFFFF_FFFF;
          3, 4: s.mask = $urandom();
          6: s.mask = 32'h0000_0001;
          7: s.mask = 32'h8000_0000;
          default: s.mask = '0;
        endcase
        stub_x_path = round >= 7;
        if (round == 7) s.mask |= $urandom() & 32'h00FF_0000;
        o = predict(s);
        s.expect_sig = (round % 2 == 0) ? o.sig1 : o.sig1 ^ (32'h1 << round);
        session(s);
      end
      stub_x_path = 1'b0;
    endtask

    static task test_captures();
      lbist_settings_t s;
      lbist_outcome_t  one;
      lbist_outcome_t  two;
      set_lengths(12);
      s = short_settings();
      for (int tp = 0; tp < 2; tp++) begin
        s.tp_en = tp[0];
        s.captures = 1;
        one = predict(s);
        s.expect_sig = one.sig1;
        session(s);
        s.captures = 2;
        two = predict(s);
        if (two.sig1 == one.sig1)
          fail("one and two captures give one signature, the case shows nothing");
        s.expect_sig = two.sig1 ^ 32'h10;
        session(s);
      end
    endtask

    static task test_div_dead();
      lbist_settings_t s;
      logic [31:0] first;
      logic [31:0] sig;
      set_lengths(12);
      s = short_settings();
      s.patterns = 4;
      s.captures = 2;
      for (int step = 0; step < 6; step++) begin
        s.div  = (step < 4) ? (1 << step) : 1;
        s.dead = (step == 4) ? 1 : (step == 5) ? 15 : 3;
        session(s);
        reg_read(LBIST_SIG1, sig);
        if (step == 0) first = sig;
        else if (sig !== first)
          fail($sformatf("DIV %0d DEAD %0d: SIG1 %h, at DIV 1 %h", s.div, s.dead, sig, first));
      end
    endtask

    static task test_shift_1();
      lbist_settings_t s;
      lbist_outcome_t  o;
      set_lengths(1);
      s = short_settings();
      s.shift = 1;
      s.patterns = 7;
      s.captures = 2;
      session(s);
      s.seed = $urandom() | 32'h1;
      s.captures = 1;
      s.div = 4;
      o = predict(s);
      s.expect_sig = o.sig1;
      session(s);
    endtask

    static task test_shift_1024();
      lbist_settings_t s;
      set_lengths(1024);
      s = short_settings();
      s.shift = 1024;
      s.patterns = 2;
      s.captures = 2;
      session(s);
      s.patterns = 1;
      s.div = 8;
      s.dead = 15;
      s.repeat_run = 1'b1;
      session(s);
    endtask

    // The largest PATTERNS, on paths of one flop
    static task test_patterns_max();
      lbist_settings_t s;
      set_lengths(1);
      s = short_settings();
      s.shift = 1;
      s.patterns = 65535;
      s.dead = 1;
      session(s);
    endtask

    static task test_patterns();
      lbist_settings_t s;
      lbist_outcome_t  o;
      set_lengths(12);
      s = short_settings();
      s.patterns = 1;
      session(s);
      s.captures = 2;
      s.div = 2;
      o = predict(s);
      s.expect_sig = o.sig1;
      session(s);
      s.patterns = 150;
      s.captures = 1;
      s.div = 1;
      s.dead = 1;
      session(s);
    endtask

    // Random settings, path lengths and flips
    static task test_random();
      lbist_settings_t s;
      lbist_outcome_t o;
      session_opts_t opts;
      int unsigned longest;
      for (int round = 0; round < 24; round++) begin
        longest = 1 + $urandom_range(23);
        set_lengths(longest);
        stub_x_path = $urandom_range(3) == 0;
        s = short_settings();
        s.shift = longest + $urandom_range(4);
        s.patterns = 1 + $urandom_range(9);
        s.div = 1 << $urandom_range(3);
        s.dead = 1 + $urandom_range(14);
        s.captures = 1 + $urandom_range(1);
        s.rst_len = 2 + $urandom_range(10);
        s.tp_en = $urandom_range(1);
        s.repeat_run = $urandom_range(1);
        s.mask = ($urandom_range(1) == 0) ? '0 : $urandom();
        if (stub_x_path) s.mask[NUM_SCAN_PATHS-1] = 1'b1;
        set_fault(0, 0, 0, 0);
        o = predict(s);
        s.expect_sig = ($urandom_range(2) == 0) ? $urandom() : o.sig1;
        if ($urandom_range(2) == 0) begin
          fault_path = $urandom_range(NUM_SCAN_PATHS - 2);
          set_fault(1 + $urandom_range(1), fault_path, $urandom_range(stub_length[fault_path] - 1),
                    $urandom_range(s.patterns * s.captures - 1));
        end
        opts = plain_opts();
        opts.busy_reads = $urandom_range(3) == 0;
        run_session(s, opts);
      end
      stub_x_path = 1'b0;
      set_fault(0, 0, 0, 0);
    endtask

    // Lengths at the edges of the settings, with the gap from acceptance to
    // start varied
    static task test_timing();
      lbist_settings_t s;
      session_opts_t   opts;
      set_lengths(9);
      s = short_settings();
      s.shift = 9;
      s.patterns = 3;
      s.div = 8;
      s.dead = 15;
      s.captures = 2;
      s.rst_len = 255;
      s.repeat_run = 1'b1;
      opts = plain_opts();
      opts.start_gap = 1;
      run_session(s, opts);
      s.div = 1;
      s.dead = 1;
      s.captures = 1;
      s.rst_len = 2;
      s.tp_en = 1'b0;
      opts.start_gap = 7;
      run_session(s, opts);
      s.div = 4;
      s.rst_len = 3;
      s.repeat_run = 1'b0;
      opts.start_gap = 2;
      run_session(s, opts);

      // Accepted as soon as the previous one has ended, ports checked only
      s.captures = 2;
      opts.results = 1'b0;
      opts.start_gap = 1;
      run_session(s, opts);
      opts.results = 1'b1;
      run_session(s, opts, 1'b0);

      // A long wait for the start, with reads in it
      opts.busy_reads = 1'b1;
      s.div = 2;
      run_session(s, opts);
    endtask

    // Every refused value, and the limits that pass
    static task check_setting(input lbist_settings_t good, input int unsigned offset,
                              input logic [31:0] word, input string what);
      logic [31:0] words[NUM_SETTINGS];
      logic [31:0] restore;
      bit expected;
      for (int unsigned i = 0; i < NUM_SETTINGS; i++) words[i] = setting_word(good, i);
      restore = words[offset];
      words[offset] = word;
      expected = settings_ok(
          settings_from_words(words[0], words[1], words[2], words[3], words[4], words[5]));
      reg_write(5'(offset), word);
      expect_cfg_ok(expected, what);
      expect_read(5'(offset), (offset == LBIST_CTRL) ? word & CTRL_FIELDS : word, what);
      reg_write(5'(offset), restore);
      expect_cfg_ok(1'b1, {what, ", restored"});
    endtask

    static task test_refused();
      lbist_settings_t s;
      lbist_settings_t bad;
      logic [31:0] rdata;
      s = short_settings();
      write_settings(s);
      expect_cfg_ok(1'b1, "short settings");

      // Reads leave the check alone
      for (int unsigned offset = 0; offset <= LBIST_STATUS; offset++) begin
        reg_read(5'(offset), rdata);
        expect_cfg_ok(1'b1, $sformatf("after a read of offset %0d", offset));
      end
      check_setting(s, LBIST_SEED, '0, "SEED 0");
      check_setting(s, LBIST_SHIFT, 0, "SHIFT 0");
      check_setting(s, LBIST_SHIFT, 1025, "SHIFT 1025");
      check_setting(s, LBIST_SHIFT, 2047, "SHIFT 2047");
      check_setting(s, LBIST_SHIFT, 1024, "SHIFT 1024");
      check_setting(s, LBIST_SHIFT, 1, "SHIFT 1");
      check_setting(s, LBIST_PATTERNS, 0, "PATTERNS 0");
      check_setting(s, LBIST_PATTERNS, 65535, "PATTERNS 65535");
      for (int value = 0; value < 4; value++) begin
        bad = s;
        bad.captures = value;
        check_setting(s, LBIST_CTRL, ctrl_word(bad), $sformatf("CAPTURES %0d", value));
      end
      for (int value = 0; value < 16; value += 5) begin
        bad = s;
        bad.dead = value;
        check_setting(s, LBIST_CTRL, ctrl_word(bad), $sformatf("DEAD %0d", value));
      end
      for (int value = 0; value < 4; value++) begin
        bad = s;
        bad.rst_len = (value == 3) ? 255 : value;
        check_setting(s, LBIST_CTRL, ctrl_word(bad), $sformatf("RST_LEN %0d", bad.rst_len));
      end
      for (int value = 0; value < 4; value++) begin
        bad = s;
        bad.div = 1 << value;
        check_setting(s, LBIST_CTRL, ctrl_word(bad), $sformatf("DIV %0d", bad.div));
      end
      check_setting(s, LBIST_CTRL, ctrl_word(s) | ~CTRL_FIELDS, "CTRL with every other bit set");
      // Random control words
      for (int round = 0; round < 40; round++)
        check_setting(s, LBIST_CTRL, $urandom(), "random LBIST_CTRL");
      // A refused setting is not cured by the others
      bad = s;
      bad.seed = '0;
      write_settings(bad);
      expect_cfg_ok(1'b0, "SEED 0 after every register written");
      reg_write(LBIST_SEED, 32'h8000_0000);
      expect_cfg_ok(1'b1, "SEED 0x80000000");
      // The block still runs a session afterwards
      set_lengths(12);
      s.seed = 32'h8000_0000;
      session(s);
    endtask

    // REPEAT: the same wrong signature twice, an intermittent difference, and
    // the read-as-0 rule while BUSY
    static task test_repeat();
      lbist_settings_t s;
      lbist_outcome_t  clean;
      lbist_outcome_t  o;
      session_opts_t   opts;
      set_lengths(12);
      s = short_settings();
      s.patterns = 5;
      s.captures = 2;
      s.repeat_run = 1'b1;
      opts = plain_opts();
      opts.busy_reads = 1'b1;
      set_fault(0, 0, 0, 0);
      clean = predict(s);

      // Wrong EXPECT, fault-free controller: HARD
      s.expect_sig = clean.sig1 ^ 32'h0000_0400;
      run_session(s, opts);

      // Stuck flip at every capture: HARD
      s.expect_sig = clean.sig1;
      set_fault(2, 5, 2, 0);
      o = predict(s);
      if (!o.hard || o.sig1 == clean.sig1) fail("the stuck flip does not make a hard failure");
      run_session(s, opts);

      // Flip in the first run only, second run gives EXPECT: UNSTABLE
      set_fault(1, 17, 0, 3);
      o = predict(s);
      if (!o.unstable || o.sig2 != clean.sig1)
        fail("the single flip does not make an unstable result");
      opts.poweron = 1'b1;
      run_session(s, opts);
      opts.poweron = 1'b0;

      // Flip in the first run only, another EXPECT: UNSTABLE
      s.expect_sig = clean.sig1 ^ 32'h8000_0000;
      set_fault(1, 3, 11, 0);
      run_session(s, opts);

      // Without REPEAT a flip gives FAIL alone
      s.repeat_run = 1'b0;
      s.expect_sig = clean.sig1;
      set_fault(1, 29, 1, 9);
      run_session(s, opts);

      // Fault-free again, PASS, with the power-on flag
      set_fault(0, 0, 0, 0);
      s.repeat_run = 1'b1;
      opts.poweron = 1'b1;
      run_session(s, opts);
    endtask

    // Writes to every register while a session runs change neither its
    // signature nor its length
    static task test_writes();
      lbist_settings_t s;
      lbist_settings_t next;
      session_opts_t opts;
      logic [31:0] words[NUM_SETTINGS];
      set_lengths(12);
      for (int round = 0; round < 3; round++) begin
        s = short_settings();
        s.patterns = 12;
        s.repeat_run = round != 1;
        s.expect_sig = (round == 2) ? predict(s).sig1 : $urandom();
        opts = plain_opts();
        opts.writes = 1'b1;
        run_session(s, opts);

        // The next session uses what was written
        for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++) begin
          reg_read(5'(offset), words[offset]);
        end
        next = settings_from_words(words[0], words[1], words[2], words[3], words[4], words[5]);
        run_session(next, plain_opts(), 1'b0);
      end
    endtask

    // Reset values, errors on unlisted offsets, read-only registers
    static task test_regs();
      lbist_settings_t reset_settings;
      lbist_settings_t s;
      logic [31:0] rdata;
      logic [31:0] status;
      logic [31:0] sig1;
      logic [31:0] sig2;
      logic err;
      reset_settings = settings_of(reset_cfg);
      for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++)
        expect_read(5'(offset), setting_word(reset_settings, offset), "reset value");
      expect_read(LBIST_SIG1, '0, "SIG1 after reset");
      expect_read(LBIST_SIG2, '0, "SIG2 after reset");
      expect_read(LBIST_STATUS, '0, "LBIST_STATUS after reset");
      expect_cfg_ok(1'b1, "reset values");

      // Unlisted offsets
      for (int unsigned offset = LBIST_STATUS + 1; offset < NUM_OFFSETS; offset++) begin
        reg_access(1'b0, 5'(offset), '0, rdata, err);
        if (err !== 1'b1) fail($sformatf("read of unlisted offset %h without err", offset));
        reg_access(1'b1, 5'(offset), $urandom(), rdata, err);
        if (err !== 1'b1) fail($sformatf("write of unlisted offset %h without err", offset));
      end
      for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++)
        expect_read(5'(offset), setting_word(reset_settings, offset), "after unlisted writes");

      // Settings store what is written
      for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++) begin
        rdata = $urandom();
        if (offset == LBIST_SHIFT) rdata &= 32'h7FF;
        if (offset == LBIST_PATTERNS) rdata &= 32'hFFFF;
        reg_write(5'(offset), rdata);
        expect_read(5'(offset), (offset == LBIST_CTRL) ? rdata & CTRL_FIELDS : rdata, "written");
      end

      // Results are read-only
      set_lengths(12);
      s = short_settings();
      s.repeat_run = 1'b1;
      session(s);
      reg_read(LBIST_STATUS, status);
      reg_read(LBIST_SIG1, sig1);
      reg_read(LBIST_SIG2, sig2);
      reg_write(LBIST_SIG1, ~sig1);
      reg_write(LBIST_SIG2, ~sig2);
      reg_write(LBIST_STATUS, ~status);
      expect_read(LBIST_STATUS, status, "LBIST_STATUS after a write");
      expect_read(LBIST_SIG1, sig1, "SIG1 after a write");
      expect_read(LBIST_SIG2, sig2, "SIG2 after a write");
    endtask

    // Reset in every phase of a session
    static task reset_check(input lbist_settings_t s, input string what, input longint unsigned at,
                            input int unsigned cycles, input bit before_start = 1'b0);
      session_opts_t opts;
      lbist_settings_t reset_settings;
      logic [31:0] rdata;
      int unsigned waited;
      $display("%s: reset in session cycle %0d (%s) for %0d cycle(s)", test_name, at, what, cycles);
      opts = plain_opts();
      opts.reset_at = at;
      opts.reset_cycles = cycles;
      opts.reset_before_start = before_start;
      opts.start_gap = 4;
      run_session(s, opts);
      if (!mon_aborted) begin
        fail($sformatf("reset in %s: the monitor did not see it", what));
        return;
      end

      // An access in the first cycle after the reset
      req.valid = 1'b1;
      req.write = 1'b0;
      req.addr = REG_ADDR_W'(LBIST_STATUS);
      req.wdata = '0;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (rsp.ack !== 1'b1 && waited < ACK_LIMIT);
      rdata = rsp.rdata;
      if (rsp.ack !== 1'b1) fail("no acknowledge right after reset");
      @(negedge clk);
      req.valid = 1'b0;
      if (rdata !== '0) fail($sformatf("reset in %s: LBIST_STATUS %h after reset", what, rdata));

      reset_settings = settings_of(reset_cfg);
      expect_read(LBIST_SIG1, '0, "SIG1 after reset");
      expect_read(LBIST_SIG2, '0, "SIG2 after reset");
      for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++)
        expect_read(5'(offset), setting_word(reset_settings, offset), "reset value");
      wait_cycles(reset_rst_len + 2);
      resets_checked++;
    endtask

    static function longint unsigned pick_cycle(input lbist_settings_t s, input int unsigned runs,
                                                input lbist_phase_e phase, input int unsigned run);
      longint unsigned total;
      longint unsigned chosen;
      int unsigned seen;
      lbist_cycle_t e;
      total  = longint'(runs) * lbist_ref::run_cycles(s) + s.rst_len;
      chosen = 0;
      seen   = 0;
      for (longint unsigned t = 1; t <= total; t++) begin
        e = lbist_ref::cycle_at(s, runs, t);
        if (e.phase == phase && (phase == PH_RESET_PULSE || e.run == run)) begin
          seen++;
          if ($urandom_range(seen - 1) == 0) chosen = t;
        end
      end
      return chosen;
    endfunction

    static task test_reset();
      lbist_settings_t s;
      lbist_outcome_t o;
      lbist_phase_e phases[9] = '{
          PH_ENTRY,
          PH_LOAD,
          PH_DEAD_BEFORE,
          PH_CAPTURE,
          PH_DEAD_AFTER,
          PH_UNLOAD,
          PH_END_GAP,
          PH_CHECK,
          PH_RESET_PULSE
      };
      longint unsigned at;
      set_lengths(12);
      s = short_settings();
      s.patterns = 3;
      s.div = 2;
      s.dead = 3;
      s.captures = 2;
      s.rst_len = 6;
      s.repeat_run = 1'b1;
      o = predict(s);
      s.expect_sig = o.sig1 ^ 32'h1;
      o = predict(s);
      if (o.runs != 2) fail("the reset case needs two runs");
      for (int run = 0; run < 2; run++) begin
        foreach (phases[i]) begin
          if (run == 1 && phases[i] == PH_RESET_PULSE) continue;
          at = pick_cycle(s, o.runs, phases[i], run);
          if (at == 0) begin
            fail($sformatf("no cycle of %s in run %0d", phase_name(phases[i]), run));
            continue;
          end
          reset_check(s, $sformatf("%s of run %0d", phase_name(phases[i]), run + 1), at,
                      1 + $urandom_range(2));
        end
      end
      // Between acceptance and start, and the first and last cycles
      reset_check(s, "the gap before the start", 0, 2, 1'b1);
      reset_check(s, "first cycle", 1, 1);
      reset_check(s, "last reset pulse cycle", longint'(o.runs) * lbist_ref::run_cycles(s
                  ) + s.rst_len, 2);

      // A full session afterwards
      s.expect_sig = predict(s).sig1;
      session(s);
    endtask

    // The power-on session with the reset values, two long runs
    static task test_long();
      lbist_settings_t s;
      session_opts_t   opts;
      s = settings_of(reset_cfg);
      set_lengths(s.shift);
      opts = plain_opts();
      opts.poweron = 1'b1;
      opts.busy_reads = 1'b1;
      run_session(s, opts, 1'b0);
    endtask

  endclass

  initial begin
    use_defaults = $test$plusargs("DEFAULTS");
    reset_cfg = use_defaults ? DEFAULT_CFG : SET_CFG;
    reset_rst_len = reset_cfg.ctrl.rst_len;
    errors = 0;
    sessions_checked = 0;
    resets_checked = 0;
    cycle = 0;
    checking = 1'b0;
    mon_armed = 1'b0;
    mon_active = 1'b0;
    mon_finished = 1'b0;
    mon_aborted = 1'b0;
    shadow_pending = 1'b0;
    scan_in_zero = 1'b1;
    rst_hold = 0;
    last_shift = 1'b0;
    req = '0;
    accept = 1'b0;
    poweron = 1'b0;
    start = 1'b0;
    stub_x_path = 1'b0;
    stub_arm = 1'b0;
    set_fault(0, 0, 0, 0);
    set_lengths(12);
    shadow = stub_model();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lbist_unit_signatures";
    if (!$value$plusargs("NAME=%s", line_name)) line_name = test_name;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = WATCHDOG_CYCLES;

    // Reset, long enough for the controller reset to end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    lbist_unit_tests::wait_cycles(reset_rst_len + 2);

    case (test_name)
      "lbist_unit_signatures": lbist_unit_tests::test_signatures();
      "lbist_unit_captures": lbist_unit_tests::test_captures();
      "lbist_unit_div_dead": lbist_unit_tests::test_div_dead();
      "lbist_unit_shift_1": lbist_unit_tests::test_shift_1();
      "lbist_unit_shift_1024": lbist_unit_tests::test_shift_1024();
      "lbist_unit_patterns": lbist_unit_tests::test_patterns();
      "lbist_unit_timing": lbist_unit_tests::test_timing();
      "lbist_unit_random": lbist_unit_tests::test_random();
      "lbist_unit_refused": lbist_unit_tests::test_refused();
      "lbist_unit_repeat": lbist_unit_tests::test_repeat();
      "lbist_unit_writes": lbist_unit_tests::test_writes();
      "lbist_unit_regs", "lbist_unit_regs_defaults": lbist_unit_tests::test_regs();
      "lbist_unit_reset": lbist_unit_tests::test_reset();
      "lbist_unit_long": lbist_unit_tests::test_long();
      "lbist_unit_patterns_max": lbist_unit_tests::test_patterns_max();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    lbist_unit_tests::wait_cycles(5);

    if (sessions_checked == 0) fail("no session checked");
    if (test_name == "lbist_unit_reset" && resets_checked < 20)
      fail($sformatf("only %0d resets checked", resets_checked));
    $display("%s: %0d sessions, %0d resets, %0d cycles", test_name, sessions_checked,
             resets_checked, cycle);
    if (errors == 0) $display("PASS %s", line_name);
    else $display("FAIL %s: %0d errors", line_name, errors);
    $finish;
  end

endmodule
