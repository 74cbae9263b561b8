// Scan-inserted cache controller model against its reference
`include "cc_poweron.svh"

module tb_cnm_cc_model;
  import cnm_pkg::*;
  import cnm_ref_lbist_pkg::*;
  import cnm_ref_cc_pkg::*;
  import tb_cc_model_pkg::*;

  localparam int unsigned CAPTURE_TRIALS = 300;
  localparam int unsigned STEP_TRIALS = 300;
  localparam int unsigned FLUSH_TRIALS = 20;
  localparam int unsigned TRAFFIC_CYCLES = 6000;
  localparam int unsigned SNAPSHOT_EVERY = 97;
  localparam int unsigned FAULT_TRIALS = 150;
  localparam int unsigned FAULT_TRAFFIC_CYCLES = 1500;

  // Clocks. The controller clock is gated while the cache clock is low.
  logic clk;
  logic cc_gate;
  logic cc_clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  assign cc_clk = clk & cc_gate;

  // Model ports
  logic rst;
  logic test_mode;
  logic scan_en;
  logic tp_en;
  logic [NUM_SCAN_PATHS-1:0] scan_in;
  logic [NUM_SCAN_PATHS-1:0] scan_out;
  logic host_valid;
  logic host_write;
  logic [SET_W-1:0] host_set;
  logic [CC_TAG_W-1:0] host_tag;
  logic host_done;
  logic host_hit;
  logic [WAY_W-1:0] host_way;
  tag_req_t tag_req;
  logic tag_ready;
  tag_rdata_t tag_rdata;
  dat_req_t dat_req;
  logic dat_ready;
  dat_rdata_t dat_rdata;

  cnm_cc_model u_dut (
    .i_clk       (clk),
    .i_cc_clk    (cc_clk),
    .i_rst       (rst),
    .i_test_mode (test_mode),
    .i_scan_en   (scan_en),
    .i_tp_en     (tp_en),
    .i_scan_in   (scan_in),
    .o_scan_out  (scan_out),
    .i_host_valid(host_valid),
    .i_host_write(host_write),
    .i_host_set  (host_set),
    .i_host_tag  (host_tag),
    .o_host_done (host_done),
    .o_host_hit  (host_hit),
    .o_host_way  (host_way),
    .o_tag_req   (tag_req),
    .i_tag_ready (tag_ready),
    .i_tag_rdata (tag_rdata),
    .o_dat_req   (dat_req),
    .i_dat_ready (dat_ready),
    .i_dat_rdata (dat_rdata)
  );

  cc_checker chk;
  string case_name;

  // Controller clock edge with the inputs as they stand
  task automatic cc_edge();
    cc_gate = 1'b1;
    @(posedge clk);
    @(negedge clk);
    cc_gate = 1'b0;
  endtask

  function automatic cc_inputs_t sampled_inputs();
    cc_inputs_t in;
    in.rst = rst;
    in.test_mode = test_mode;
    in.tp_en = tp_en;
    in.host_valid = host_valid;
    in.host_write = host_write;
    in.host_set = host_set;
    in.host_tag = host_tag;
    in.tag_ready = tag_ready;
    in.tag_rdata = tag_rdata;
    in.dat_rdata = dat_rdata;
    return in;
  endfunction

  task automatic randomize_inputs(input bit controls);
    if (controls) begin
      rst = 1'($urandom);
      test_mode = 1'($urandom);
      tp_en = 1'($urandom);
    end
    tag_ready = 1'($urandom);
    host_valid = 1'($urandom);
    host_write = 1'($urandom);
    host_set = SET_W'($urandom);
    host_tag = CC_TAG_W'($urandom);
    dat_ready = 1'($urandom);
    tag_rdata = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                 $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    dat_rdata = {$urandom, $urandom, $urandom, $urandom};
  endtask

  // Exchange the netlist's state for a new one and compare what comes out.
  // A noisy exchange toggles reset, test mode and the other inputs, which
  // must not matter while scan enable is high.
  task automatic reload(input path_bits_t load, input string where, input bit noisy);
    chk.start_exchange(load);
    scan_en = 1'b1;
    for (int unsigned number = 0; number < LOAD_PULSES; number++) begin
      if (noisy) randomize_inputs(1'b1);
      scan_in = chk.pulse(number, scan_out);
      cc_edge();
    end
    scan_en = 1'b0;
    rst = 1'b0;
    chk.finish_exchange(where);
  endtask

  // Captures from random states with the session's inputs, random host
  // inputs aside
  task automatic capture_trials(input int unsigned trials, input int tp_choice,
                                input int unsigned captures);
    bit tp;
    int unsigned edges;
    string last;
    last = "first load";
    for (int unsigned trial = 0; trial < trials; trial++) begin
      reload(chk.random_state(), last, 1'b1);
      tp = (tp_choice < 0) ? 1'($urandom) : 1'(tp_choice);
      edges = (captures == 0) ? $urandom_range(1, 2) : captures;
      randomize_inputs(1'b0);
      rst = 1'b0;
      test_mode = 1'b1;
      tp_en = tp;
      tag_ready = 1'b0;
      tag_rdata = '0;
      dat_rdata = '0;
      repeat (edges) begin
        cc_edge();
        chk.capture(tp);
      end
      chk.note_fault_effect();
      last = $sformatf("capture trial %0d, tp_en %0d, %0d edges", trial, tp, edges);
    end
    reload(chk.random_state(), last, 1'b0);
  endtask

  // Edges from random states with random inputs, read data matching the
  // lookup tag in some ways
  task automatic step_trials(input int unsigned trials);
    int unsigned edges;
    string last;
    last = "first load";
    for (int unsigned trial = 0; trial < trials; trial++) begin
      reload(chk.random_state(), last, 1'b1);
      edges = $urandom_range(1, 3);
      last = $sformatf("step trial %0d,", trial);
      repeat (edges) begin
        randomize_inputs(1'b1);
        rst = ($urandom_range(0, 7) == 0);
        for (int unsigned w = 0; w < CC_WAYS; w++) begin
          if ($urandom_range(0, 2) == 0) begin
            tag_rdata[w/TAGS_PER_BANK][CC_TAG_W*(w%TAGS_PER_BANK)+:CC_TAG_W] =
                chk.ref_model.lk.tag;
          end
        end
        last = {last, $sformatf(" [rst %0d tm %0d tp %0d host %0d ready %0d]", rst, test_mode,
                                tp_en, host_valid, tag_ready)};
        chk.step(sampled_inputs());
        cc_edge();
      end
      chk.note_fault_effect();
    end
    reload(chk.random_state(), last, 1'b0);
  endtask

  // Scan paths alone: what goes in comes out
  task automatic flush_trials(input int unsigned trials);
    for (int unsigned trial = 0; trial <= trials; trial++) begin
      reload(chk.random_state(), $sformatf("flush %0d", trial), 1'b1);
    end
  endtask

  // Host lookups against the tag memory, with tag port stalls that fill the
  // queue, resets in mid-traffic and a whole-state snapshot every few cycles
  task automatic traffic(input int unsigned cycles);
    tag_rdata_t read_data;
    bit read_pending;
    int unsigned stall_left;
    int unsigned reset_left;
    cc_inputs_t in;
    read_pending = 1'b0;
    stall_left = 0;
    reset_left = 0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      chk.compare_outputs(cycle, host_done, host_hit, host_way, tag_req, dat_req);

      // Snapshot, put back unchanged
      if (cycle % SNAPSHOT_EVERY == SNAPSHOT_EVERY - 1) begin
        reload(chk.state_bits(chk.ref_model), $sformatf("snapshot at cycle %0d", cycle), 1'b0);
        chk.stat_snapshots++;
      end

      // Host side
      host_valid = ($urandom_range(0, 9) < 7);
      host_write = ($urandom_range(0, 3) == 0);
      host_set = chk.host_set();
      host_tag = chk.host_tag(host_set);

      // Tag port
      if (stall_left == 0 && $urandom_range(0, 59) == 0) stall_left = $urandom_range(4, 16);
      tag_ready = (stall_left == 0) && ($urandom_range(0, 4) != 0);
      if (stall_left != 0) stall_left--;
      if (read_pending) begin
        tag_rdata = read_data;
      end else begin
        tag_rdata = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                     $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      end
      dat_rdata = {$urandom, $urandom, $urandom, $urandom};
      dat_ready = 1'($urandom);

      // Resets and a rare test-mode cycle
      if (reset_left == 0 && $urandom_range(0, 799) == 0) begin
        reset_left = $urandom_range(1, 3);
        chk.stat_resets++;
      end
      rst = (reset_left != 0);
      if (reset_left != 0) reset_left--;
      test_mode = ($urandom_range(0, 199) == 0);
      tp_en = 1'b0;

      read_pending = tag_req.valid && tag_ready;
      if (read_pending) read_data = chk.tag_mem[tag_req.set];
      in = sampled_inputs();
      chk.note_stats(in);
      chk.step(in);
      cc_edge();
    end
    chk.note_fault_effect();
  endtask

  task automatic functional(input int unsigned cycles);
    chk.fill_tag_memory();
    reload(chk.random_state(), "before functional traffic", 1'b1);
    test_mode = 1'b0;
    tp_en = 1'b0;
    repeat (3) begin
      randomize_inputs(1'b0);
      rst = 1'b1;
      chk.step(sampled_inputs());
      cc_edge();
    end
    rst = 1'b0;
    if (host_done !== 1'b0 || tag_req.valid !== 1'b0 || dat_req.valid !== 1'b0) begin
      chk.fail($sformatf("after reset: done %b tag valid %b data valid %b", host_done,
                         tag_req.valid, dat_req.valid));
    end
    traffic(cycles);
    reload(chk.random_state(), "end of traffic", 1'b0);
  endtask

  // Whole runs of patterns and signature on the netlist, with the boundary
  // registers, PRPG and MISR of the logic BIST driven from here
  task automatic stumps_run(input lbist_settings_t settings, output bit [31:0] signature);
    bit [31:0] prpg;
    bit [31:0] boundary_in;
    logic [31:0] boundary_out;
    logic [31:0] sampled;
    logic [31:0] misr;
    prpg = settings.seed;
    misr = '0;
    boundary_in = '0;
    boundary_out = '0;
    rst = 1'b0;
    test_mode = 1'b1;
    tp_en = settings.tp_en;
    for (int unsigned load = 0; load <= settings.patterns; load++) begin
      scan_en = 1'b1;
      for (int unsigned number = 0; number < settings.shift + 2; number++) begin
        randomize_inputs(1'b0);
        tag_ready = 1'b0;
        tag_rdata = '0;
        dat_rdata = '0;
        scan_in = boundary_in;
        sampled = scan_out;
        cc_edge();
        if (load != 0) misr = {misr[30:0], ^(misr & LBIST_POLY)} ^ (boundary_out & ~settings.mask);
        boundary_out = sampled;
        boundary_in = phase_shift(prpg);
        prpg = prpg_step(prpg);
      end
      scan_en = 1'b0;
      if (load < settings.patterns) repeat (settings.captures) cc_edge();
    end
    if ($isunknown(misr)) chk.fail($sformatf("netlist signature %h is unknown", misr));
    signature = misr;
  endtask

  task automatic session_case();
    lbist_settings_t settings;
    lbist_ref bist;
    cc_model_ref model;
    bit [31:0] seen;
    bit [31:0] expected;
    bit known;

    // Power-on settings, against the reference and the committed signature
    settings = default_settings();
    settings.seed = `CNM_CC_LBIST_SEED;
    settings.patterns = `CNM_CC_LBIST_PATTERNS;
    settings.shift = `CNM_CC_LBIST_SHIFT;
    settings.div = `CNM_CC_LBIST_DIV;
    settings.dead = `CNM_CC_LBIST_DEAD;
    settings.captures = `CNM_CC_LBIST_CAPTURES;
    settings.rst_len = `CNM_CC_LBIST_RST_LEN;
    settings.tp_en = `CNM_CC_LBIST_TP_EN;
    settings.repeat_run = `CNM_CC_LBIST_REPEAT;
    settings.mask = `CNM_CC_LBIST_MASK;
    settings.expect_sig = `CNM_CC_LBIST_EXPECT;
    for (int unsigned run = 0; run < 4; run++) begin
      if (run == 1) begin
        settings.tp_en = 1'b0;
        settings.captures = 2;
        settings.seed = $urandom | 32'h1;
        settings.patterns = 40;
      end else if (run >= 2) begin
        settings.tp_en = 1'($urandom);
        settings.captures = $urandom_range(1, 2);
        settings.seed = $urandom | 32'h1;
        settings.shift = $urandom_range(38, 45);
        settings.patterns = 40;
      end
      model = new();
      bist = new(model);
      expected = bist.run_signature(settings, known);
      stumps_run(settings, seen);
      chk.signatures_checked++;
      if (!known || seen !== expected) begin
        chk.fail({$sformatf("run %0d (seed %h, %0d patterns, shift %0d, tp_en %0d, %0d captures):",
                            run, settings.seed, settings.patterns, settings.shift,
                            settings.tp_en, settings.captures),
                  $sformatf(" netlist signature %h, reference %h", seen, expected)});
      end
      if (run == 0 && seen !== `CNM_CC_LBIST_EXPECT) begin
        chk.fail($sformatf("power-on signature %h, committed %h", seen, `CNM_CC_LBIST_EXPECT));
      end
      $display("run %0d: signature %h", run, seen);
    end
  endtask

  // Forced nets, the same in the netlist and the reference
  task automatic force_net(input string net);
    case (net)
      "hit": begin
        force u_dut.hit = 1'b0;
        chk.set_fault("hit", 0, 1'b0);
      end
      "eq": begin
        force u_dut.eq[5] = 1'b1;
        chk.set_fault("eq", 5, 1'b1);
      end
      "eq_g": begin
        force u_dut.eq_g[3][2] = 1'b0;
        chk.set_fault("eq_g", 3 * CC_GROUPS + 2, 1'b0);
      end
      "push": begin
        force u_dut.push = 1'b0;
        chk.set_fault("push", 0, 1'b0);
      end
      "pop": begin
        force u_dut.pop = 1'b1;
        chk.set_fault("pop", 0, 1'b1);
      end
      default: chk.fail($sformatf("no forced net %s", net));
    endcase
  endtask

  task automatic fault_case(input string net);
    force_net(net);
    capture_trials(FAULT_TRIALS, -1, 0);
    step_trials(FAULT_TRIALS);
    functional(FAULT_TRAFFIC_CYCLES);
    if (chk.fault_visible == 0) chk.fail($sformatf("forcing %s changed no predicted state", net));
  endtask

  initial begin
    cc_gate = 1'b0;
    scan_en = 1'b0;
    scan_in = '0;
    randomize_inputs(1'b1);
    rst = 1'b0;
    chk = new();
    if (!$value$plusargs("case=%s", case_name)) case_name = "capture_tp1";
    repeat (2) @(negedge clk);

    case (case_name)
      "flush": flush_trials(FLUSH_TRIALS);
      "capture_tp0": capture_trials(CAPTURE_TRIALS, 0, 1);
      "capture_tp1": capture_trials(CAPTURE_TRIALS, 1, 1);
      "capture_two": capture_trials(CAPTURE_TRIALS, -1, 2);
      "step": step_trials(STEP_TRIALS);
      "session": session_case();
      "functional": begin
        functional(TRAFFIC_CYCLES);
        chk.check_functional_coverage();
      end
      "force_hit": fault_case("hit");
      "force_eq": fault_case("eq");
      "force_eq_g": fault_case("eq_g");
      "force_push": fault_case("push");
      "force_pop": fault_case("pop");
      default: chk.fail($sformatf("unknown case %s", case_name));
    endcase

    chk.report({"cc_", case_name});
    $finish;
  end

endmodule
