// Power-on logic BIST settings of the testbenches and their fault-free signature
module tb_cc_poweron_gen;
  import cnm_pkg::*;
  import cnm_ref_lbist_pkg::*;
  import cnm_ref_cc_pkg::*;

  localparam string HEADER_PATH = "dv/lbist/cc_poweron.svh";
  localparam string COMMAND = {
    "verilator --binary -f dv/ccmodel/poweron.f --top-module tb_cc_poweron_gen",
    " -Mdir build/poweron_gen && build/poweron_gen/Vtb_cc_poweron_gen +write"
  };

  localparam int unsigned NUM_PATHS_CHECKED = NUM_SCAN_PATHS;

  int unsigned errors;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // The reference against the examples of its specification
  task automatic check_reference();
    cc_model_ref model;
    bit [CC_TAG_W-1:0] tag;
    int unsigned total;
    int unsigned longest;
    bit [CC_FLOPS-1:0] pattern;
    int unsigned counts[F_END] = '{1, 4, 1, 1, 1, 1, 16, 1, 16, 16, 1, 1, 1, 16, 9, 1, 1};

    // Field table and paths
    for (int f = 0; f < F_END; f++) begin
      check(FIELD_START[f+1] - FIELD_START[f] == counts[f] * FIELD_ELEM_W[f],
            $sformatf("field %s spans %0d flops", FIELD_NAME[f],
                      FIELD_START[f+1] - FIELD_START[f]));
    end
    total = 0;
    longest = 0;
    for (int unsigned c = 0; c < NUM_PATHS_CHECKED; c++) begin
      check(path_start(c) == total, $sformatf("path %0d starts at %0d", c, path_start(c)));
      total += path_len(c);
      if (path_len(c) > longest) longest = path_len(c);
    end
    check(total == CC_FLOPS && path_start(CC_XCAP_PATH) == 1009 && path_start(CC_XRD_PATH) == 1013,
          "paths do not cover R[0] to R[1020]");
    check(path_len(0) == 31 && path_start(1) == 31 && path_len(1) == 32, "paths 0 and 1");
    check(longest == 38 && path_len(7) == 38, "longest path");
    check(flop_name(217) == "R[217] byp[0] bit 0" && flop_name(954) == "R[954] cp[0][3]" &&
          flop_name(955) == "R[955] cp[1][1]" && flop_name(1008) == "R[1008] obs[8]",
          "flop names");

    // Every flop reads back what was written, through its named field
    model = new();
    for (int unsigned r = 0; r < CC_FLOPS; r++) pattern[r] = 1'($urandom);
    for (int unsigned r = 0; r < CC_FLOPS; r++) model.set_r(r, pattern[r]);
    for (int unsigned r = 0; r < CC_FLOPS; r++) check(model.get_r(r) == pattern[r], flop_name(r));
    model.clear_state();
    model.set_r(35 + 2 * 35, 1'b1);
    model.set_r(633 + 1, 1'b1);
    model.set_r(952 + 3 * 5 + 2, 1'b1);
    model.set_r(881 + 2 * 7 + 1, 1'b1);
    check(model.queue[2].valid && model.res.hit && model.cp[5][3] && model.own[7] == OWN_DEVICE,
          "field placement");

    // Pseudo-LRU: the walk from a clear tree is way 0, and touching way 0
    // sends it to way 8
    check(cc_model_ref::victim_of('0) == 0, "victim of a clear tree");
    check(cc_model_ref::victim_of(cc_model_ref::touch('0, 0)) == 8, "victim after way 0");
    for (int unsigned w = 0; w < CC_WAYS; w++) begin
      bit [CC_NODES-1:0] tree;
      tree = CC_NODES'($urandom);
      check(cc_model_ref::victim_of(cc_model_ref::touch(tree, WAY_W'(w))) != WAY_W'(w),
            $sformatf("walk returns to way %0d", w));
    end

    // A test-mode write lookup that matches ways 3 and 9 through the bypass
    model.clear_state();
    tag = 26'h2A5_C3F1;
    model.lk = '{tag: tag, set: 7'h25, write: 1'b1, valid: 1'b1};
    model.byp[3] = tag;
    model.byp[9] = tag;
    model.byp[4] = tag ^ 26'h100_0000;
    model.own[3] = OWN_SHARED;
    model.own[6] = OWN_PENDING;
    model.capture(1'b0);
    check(model.res == cc_res_t'{write: 1'b1, multi: 1'b1, way: 4'd3, hit: 1'b1, valid: 1'b1},
          $sformatf("result %h", model.res));
    check(model.dreq == cc_dreq_t'{addr: {7'h25, 2'b01}, way: 4'd3, write: 1'b1, valid: 1'b1},
          $sformatf("data request %h", model.dreq));
    check(model.own[3] == OWN_DEVICE && model.own[6] == OWN_SHARED && model.own[9] == OWN_INVALID,
          "ownership after a write hit");
    check(model.byp[3] == '0 && model.lk.valid == 1'b0 && model.hreq == '0, "bypass and queue");
    check(model.plru[5] == 15'b000_0000_0000_0011, $sformatf("tree 5 is %b", model.plru[5]));

    // The control points turn a one-group miss into a hit only with TP_EN
    model.clear_state();
    model.lk = '{tag: tag, set: 7'h01, write: 1'b0, valid: 1'b1};
    model.byp[12] = tag ^ 26'h000_4000;
    model.cp[12][2] = 1'b1;
    model.capture(1'b0);
    check(model.res.valid && !model.res.hit && !model.dreq.valid && model.own[0] == OWN_PENDING,
          "miss without control points");
    model.lk = '{tag: tag, set: 7'h01, write: 1'b0, valid: 1'b1};
    model.byp[12] = tag ^ 26'h000_4000;
    model.capture(1'b1);
    check(model.res.hit && model.res.way == 4'd12 && !model.res.multi && model.own[12] == OWN_SHARED
          && model.own[0] == OWN_SHARED, "hit through a control point");
  endtask

  function automatic lbist_settings_t poweron_settings();
    lbist_settings_t s;
    s.seed = 32'h1234_5679;
    s.shift = 38;
    s.patterns = 16;
    s.div = 1;
    s.dead = 2;
    s.captures = 1;
    s.rst_len = 4;
    s.tp_en = 1'b1;
    s.repeat_run = 1'b1;
    s.mask = 32'hC000_0000;
    s.expect_sig = '0;
    return s;
  endfunction

  function automatic void header_lines(input lbist_settings_t s, ref string lines[$]);
    lines.delete();
    lines.push_back({"// Generated by dv/ccmodel/tb_cc_poweron_gen.sv from the reference models,",
                     " run from the top folder: ", COMMAND});
    lines.push_back("`ifndef CNM_CC_POWERON_SVH");
    lines.push_back("`define CNM_CC_POWERON_SVH");
    lines.push_back($sformatf("`define CNM_CC_LBIST_SEED 32'h%08h", s.seed));
    lines.push_back($sformatf("`define CNM_CC_LBIST_PATTERNS %0d", s.patterns));
    lines.push_back($sformatf("`define CNM_CC_LBIST_SHIFT %0d", s.shift));
    lines.push_back($sformatf("`define CNM_CC_LBIST_DIV %0d", s.div));
    lines.push_back($sformatf("`define CNM_CC_LBIST_DEAD %0d", s.dead));
    lines.push_back($sformatf("`define CNM_CC_LBIST_CAPTURES %0d", s.captures));
    lines.push_back($sformatf("`define CNM_CC_LBIST_RST_LEN %0d", s.rst_len));
    lines.push_back($sformatf("`define CNM_CC_LBIST_TP_EN 1'b%0d", s.tp_en));
    lines.push_back($sformatf("`define CNM_CC_LBIST_REPEAT 1'b%0d", s.repeat_run));
    lines.push_back($sformatf("`define CNM_CC_LBIST_MASK 32'h%08h", s.mask));
    lines.push_back($sformatf("`define CNM_CC_LBIST_EXPECT 32'h%08h", s.expect_sig));
    lines.push_back("`endif");
  endfunction

  initial begin
    lbist_settings_t s;
    lbist_outcome_t outcome;
    cc_model_ref model;
    lbist_ref bist;
    bit known;
    bit [31:0] again;
    bit [31:0] mask;
    string lines[$];
    int file;

    errors = 0;
    check_reference();

    // Fault-free signature, from a scrambled start state, twice
    s = poweron_settings();
    check(settings_ok(s), "power-on settings fail the command checks");
    model = new();
    for (int unsigned r = 0; r < CC_FLOPS; r++) model.set_r(r, 1'($urandom));
    bist = new(model);
    s.expect_sig = bist.run_signature(s, known);
    check(known, "signature depends on an X source");
    for (int unsigned r = 0; r < CC_FLOPS; r++) model.set_r(r, 1'($urandom));
    again = bist.run_signature(s, known);
    check(again == s.expect_sig, $sformatf("second run gives %h, first %h", again, s.expect_sig));
    outcome = bist.session(s);
    check(outcome.pass && outcome.runs == 1 && outcome.sig1 == s.expect_sig, "session fails");

    // The X paths must be masked
    mask = s.mask;
    s.mask = '0;
    void'(bist.run_signature(s, known));
    check(!known, "unmasked X paths give a known signature");
    s.mask = mask;

    header_lines(s, lines);
    if ($test$plusargs("write")) begin
      file = $fopen(HEADER_PATH, "w");
      check(file != 0, {"cannot write ", HEADER_PATH});
      if (file != 0) begin
        foreach (lines[i]) $fdisplay(file, "%s", lines[i]);
        $fclose(file);
      end
    end else begin
      string text;
      int unsigned number;
      file = $fopen(HEADER_PATH, "r");
      check(file != 0, {"cannot read ", HEADER_PATH});
      number = 0;
      while (file != 0 && !$feof(file)) begin
        text = "";
        if ($fgets(text, file) == 0) break;
        if (text.len() > 0 && text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
        check(number < lines.size() && text == lines[number],
              $sformatf("%s line %0d reads \"%s\", the reference gives \"%s\"", HEADER_PATH,
                        number + 1, text, (number < lines.size()) ? lines[number] : "(end)"));
        number++;
      end
      check(number == lines.size(), $sformatf("%s has %0d lines, expected %0d", HEADER_PATH,
                                               number, lines.size()));
      if (file != 0) $fclose(file);
    end

    $display("power-on signature %h, T_run %0d cycles", s.expect_sig, lbist_ref::run_cycles(s));
    if (errors == 0) $display("PASS cc_poweron");
    else $display("FAIL cc_poweron: %0d errors", errors);
    $finish;
  end

endmodule
