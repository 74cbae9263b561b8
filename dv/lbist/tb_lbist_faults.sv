// Stuck-at fault grading of the logic BIST on the cache controller model's netlist
module tb_lbist_faults
  import cnm_pkg::*;
  import cnm_ref_lbist_pkg::*;
();

`ifdef CNM_FAULT_SITES

  `include "cc_poweron.svh"

  localparam int unsigned NUM_SITES = `CNM_FAULT_SITES;
  localparam int unsigned NUM_SETTINGS = 6;
  localparam int unsigned ACK_LIMIT = 20;
  localparam int unsigned FLUSH_EDGES = 64;
  localparam int unsigned MAX_LOADS = 65536;
  localparam int unsigned NO_LOAD = MAX_LOADS;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  string test_name;

  // Controller ports
  reg_req_t req;
  reg_rsp_t rsp;
  logic cfg_ok;
  logic accept;
  logic start;
  logic done;
  logic lbist_test_mode;
  logic lbist_clk_en;
  logic lbist_scan_en;
  logic lbist_tp_en;
  logic [NUM_SCAN_PATHS-1:0] lbist_scan_in;
  logic lbist_rst;

  // Model ports, from the controller or, for the path check, from the testbench
  logic direct;
  logic direct_clk_en;
  logic direct_scan_en;
  logic [NUM_SCAN_PATHS-1:0] direct_scan_in;
  logic clk_en;
  logic gate_en;
  logic cc_clk;
  logic model_rst;
  logic model_test_mode;
  logic model_scan_en;
  logic model_tp_en;
  logic [NUM_SCAN_PATHS-1:0] model_scan_in;
  logic [NUM_SCAN_PATHS-1:0] model_scan_out;
  logic [$bits(tag_req_t)-1:0] model_tag_req;
  logic [$bits(dat_req_t)-1:0] model_dat_req;
  logic model_host_done;
  logic model_host_hit;
  logic [WAY_W-1:0] model_host_way;
  logic [NUM_SITES-1:0] stuck_0;
  logic [NUM_SITES-1:0] stuck_1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  cnm_lbist u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg_req     (req),
      .o_reg_rsp     (rsp),
      .o_cfg_ok      (cfg_ok),
      .i_accept      (accept),
      .i_poweron     (1'b0),
      .i_start       (start),
      .o_done        (done),
      .o_cc_test_mode(lbist_test_mode),
      .o_cc_clk_en   (lbist_clk_en),
      .o_cc_scan_en  (lbist_scan_en),
      .o_cc_tp_en    (lbist_tp_en),
      .o_cc_scan_in  (lbist_scan_in),
      .i_cc_scan_out (model_scan_out),
      .o_cc_rst      (lbist_rst)
  );

  // Root clock gate: latch while the clock is low, then AND
  assign clk_en = direct ? direct_clk_en : lbist_clk_en;

  always_latch if (!clk) gate_en = clk_en;

  assign cc_clk = clk & gate_en;

  assign model_rst = direct ? 1'b0 : lbist_rst;
  assign model_test_mode = direct ? 1'b1 : lbist_test_mode;
  assign model_scan_en = direct ? direct_scan_en : lbist_scan_en;
  assign model_tp_en = direct ? 1'b0 : lbist_tp_en;
  assign model_scan_in = direct ? direct_scan_in : lbist_scan_in;

  // Bank ports in a session: not ready, zero read data. Host inputs at 0.
  cnm_cc_model_faults u_model (
      .i_clk       (clk),
      .i_cc_clk    (cc_clk),
      .i_rst       (model_rst),
      .i_test_mode (model_test_mode),
      .i_scan_en   (model_scan_en),
      .i_tp_en     (model_tp_en),
      .i_scan_in   (model_scan_in),
      .o_scan_out  (model_scan_out),
      .i_host_valid(1'b0),
      .i_host_write(1'b0),
      .i_host_set  ('0),
      .i_host_tag  ('0),
      .o_host_done (model_host_done),
      .o_host_hit  (model_host_hit),
      .o_host_way  (model_host_way),
      .o_tag_req   (model_tag_req),
      .i_tag_ready (1'b0),
      .i_tag_rdata ('0),
      .o_dat_req   (model_dat_req),
      .i_dat_ready (1'b0),
      .i_dat_rdata ('0),
      .i_stuck_0   (stuck_0),
      .i_stuck_1   (stuck_1)
  );

  function automatic void fail(input string what);
    errors++;
    if (errors < 30) $display("FAIL %s: cycle %0d: %s", test_name, cycle, what);
  endfunction

  // Register port

  task automatic reg_access(input bit write, input logic [4:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int unsigned waited;
    @(negedge clk);
    req.valid <= 1'b1;
    req.write <= write;
    req.addr  <= REG_ADDR_W'(offset);
    req.wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (rsp.ack !== 1'b1 && waited < ACK_LIMIT);
    if (rsp.ack !== 1'b1) fail($sformatf("no acknowledge for offset %h", offset));
    if (rsp.err !== 1'b0) fail($sformatf("offset %h answered err", offset));
    rdata = rsp.rdata;
    @(negedge clk);
    req.valid <= 1'b0;
  endtask

  task automatic reg_write(input logic [4:0] offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    reg_access(1'b1, offset, wdata, rdata);
  endtask

  task automatic reg_read(input logic [4:0] offset, output logic [31:0] rdata);
    reg_access(1'b0, offset, '0, rdata);
  endtask

  // Graded settings
  function automatic lbist_settings_t graded_settings(input bit tp_en, input int unsigned patterns);
    lbist_settings_t s;
    s = default_settings();
    s.seed = `CNM_CC_LBIST_SEED;
    s.shift = `CNM_CC_LBIST_SHIFT;
    s.div = `CNM_CC_LBIST_DIV;
    s.dead = `CNM_CC_LBIST_DEAD;
    s.captures = `CNM_CC_LBIST_CAPTURES;
    s.rst_len = `CNM_CC_LBIST_RST_LEN;
    s.repeat_run = 1'b0;
    s.mask = `CNM_CC_LBIST_MASK;
    s.tp_en = tp_en;
    if (patterns != 0) s.patterns = patterns;
    return s;
  endfunction

  // Path lengths, by shifting a single one through every path
  task automatic check_path_lengths();
    int unsigned length[NUM_SCAN_PATHS];
    int unsigned expected;
    direct <= 1'b1;
    direct_scan_en <= 1'b1;
    direct_clk_en <= 1'b1;
    direct_scan_in <= '0;
    repeat (FLUSH_EDGES) @(negedge clk);
    direct_scan_in <= '1;
    length = '{default: 0};
    for (int unsigned edges = 1; edges <= FLUSH_EDGES; edges++) begin
      @(negedge clk);
      direct_scan_in <= '0;
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        if (model_scan_out[c] && length[c] == 0) length[c] = edges;
      end
    end
    for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
      expected = cnm_ref_cc_pkg::path_len(c);
      if (length[c] != expected)
        fail($sformatf(
             "scan path %0d of the netlist has %0d flops, expected %0d", c, length[c], expected));
    end
    $display("faults: scan path lengths of the netlist checked by shifting");
    direct_clk_en <= 1'b0;
    @(negedge clk);
    direct <= 1'b0;
  endtask

  // MISR after every load, computed at the controller's ports from the
  // specification's boundary registers
  bit [LBIST_W-1:0] mon_mask;
  int unsigned mon_load_pulses;
  bit mon_on;
  bit mon_record;
  bit mon_differs;
  int unsigned mon_pulses;
  int unsigned mon_first_diff;
  bit [LBIST_W-1:0] mon_misr;
  bit [LBIST_W-1:0] mon_scan_out;
  bit [LBIST_W-1:0] good_misr[MAX_LOADS];

  always @(posedge clk) begin
    int unsigned load;
    if (mon_on && lbist_clk_en && lbist_scan_en) begin
      if (mon_pulses >= mon_load_pulses) mon_misr = misr_step(mon_misr, mon_scan_out & ~mon_mask);
      mon_scan_out = model_scan_out;
      mon_pulses++;
      load = mon_pulses / mon_load_pulses - 1;
      if (mon_pulses % mon_load_pulses == 0) begin
        if (mon_record) begin
          good_misr[load] = mon_misr;
        end else if (mon_misr != good_misr[load] && !mon_differs) begin
          mon_differs = 1'b1;
          mon_first_diff = load;
        end
      end
    end
  end

  // One session from reset. Returns the load after which the MISR first
  // differed (NO_LOAD if never) and SIG1 when the session ran to its end.
  task automatic run_session(input lbist_settings_t s, input bit record, output int unsigned load,
                             output bit [31:0] sig1, output bit [31:0] status);
    rst_n <= 1'b0;
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    while (lbist_rst) @(negedge clk);
    for (int unsigned offset = 0; offset < NUM_SETTINGS; offset++)
      reg_write(5'(offset), setting_word(s, offset));
    @(negedge clk);
    if (!cfg_ok) fail("settings refused");
    mon_mask = s.mask;
    mon_load_pulses = s.shift + 2;
    mon_record = record;
    mon_differs = 1'b0;
    mon_pulses = 0;
    mon_misr = '0;
    mon_on = 1'b1;
    accept <= 1'b1;
    @(negedge clk);
    accept <= 1'b0;
    start  <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
    while (!done && !mon_differs) @(negedge clk);
    mon_on = 1'b0;
    load   = mon_differs ? mon_first_diff : NO_LOAD;
    sig1   = '0;
    status = '0;
    if (!mon_differs) begin
      @(negedge clk);
      reg_read(LBIST_SIG1, sig1);
      reg_read(LBIST_STATUS, status);
      if (mon_pulses != (s.patterns + 1) * (s.shift + 2))
        fail($sformatf(
             "session gave %0d shift edges, expected %0d",
             mon_pulses,
             (s.patterns + 1) * (s.shift + 2)
             ));
    end
  endtask

  // Fault-free session against the reference model
  task automatic grade_good(input lbist_settings_t s, output bit [31:0] good_sig);
    cnm_ref_cc_pkg::cc_model_ref model;
    lbist_ref reference;
    bit known;
    bit [31:0] ref_sig;
    int unsigned load;
    bit [31:0] sig1;
    bit [31:0] status;
    model = new();
    reference = new(model);
    ref_sig = reference.run_signature(s, known);
    if (!known) fail("reference signature unknown");
    s.expect_sig = ref_sig;
    stuck_0 <= '0;
    stuck_1 <= '0;
    run_session(s, 1'b1, load, sig1, status);
    good_sig = good_misr[s.patterns];
    if (good_sig != ref_sig)
      fail($sformatf("fault-free MISR %h, reference signature %h", good_sig, ref_sig));
    if (sig1 != ref_sig)
      fail($sformatf("fault-free SIG1 %h, reference signature %h", sig1, ref_sig));
    if (!status[LBIST_ST_DONE] || !status[LBIST_ST_PASS])
      fail($sformatf("fault-free LBIST_STATUS %h", status));
    $display("faults: settings SEED %h SHIFT %0d MASK %h DIV %0d DEAD %0d CAPTURES %0d %s", s.seed,
             s.shift, s.mask, s.div, s.dead, s.captures, $sformatf("TP_EN %0d PATTERNS %0d",
                                                                   s.tp_en, s.patterns));
    $display("faults: fault-free signature %h, reference %h", sig1, ref_sig);
  endtask

  initial begin
    string list_path;
    string result_path;
    string line;
    int list_file;
    int result_file;
    int fields;
    int unsigned fault;
    int unsigned label;
    int expected;
    int unsigned tp_en;
    int unsigned patterns;
    int unsigned load;
    int unsigned graded;
    int unsigned missed;
    int unsigned newly;
    bit [31:0] sig1;
    bit [31:0] status;
    bit [31:0] good_sig;
    lbist_settings_t s;

    errors = 0;
    cycle  = 0;
    rst_n <= 1'b0;
    req <= '0;
    accept <= 1'b0;
    start <= 1'b0;
    direct <= 1'b1;
    direct_clk_en <= 1'b0;
    direct_scan_en <= 1'b0;
    direct_scan_in <= '0;
    stuck_0 <= '0;
    stuck_1 <= '0;
    mon_on = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tb_lbist_faults";
    if (!$value$plusargs("TP_EN=%d", tp_en)) tp_en = 1;
    if (!$value$plusargs("PATTERNS=%d", patterns)) patterns = 0;
    if (!$value$plusargs("FAULTS=%s", list_path)) list_path = "";
    if (!$value$plusargs("RESULTS=%s", result_path)) result_path = "";
    s = graded_settings(tp_en[0], patterns);

    repeat (4) @(negedge clk);
    check_path_lengths();
    grade_good(s, good_sig);
    s.expect_sig = good_sig;

    // Faults of the list, one a line: fault number at the model's fault sites,
    // result expected from the full grading (1 detected, 0 undetected, -1
    // none) and the fault's number in the full grading
    graded = 0;
    missed = 0;
    newly = 0;
    list_file = (list_path != "") ? $fopen(list_path, "r") : 0;
    result_file = (result_path != "") ? $fopen(result_path, "w") : 0;
    if (list_path != "" && list_file == 0) fail($sformatf("cannot read %s", list_path));
    if (result_path != "" && result_file == 0) fail($sformatf("cannot write %s", result_path));
    while (list_file != 0) begin
      if ($fgets(line, list_file) == 0) break;
      fields = $sscanf(line, "%d %d %d", fault, expected, label);
      if (fields != 3) begin
        fail($sformatf("unreadable line in %s: %s", list_path, line));
        continue;
      end
      if (fault >= 2 * NUM_SITES) begin
        fail($sformatf("fault %0d is outside the fault sites", fault));
        continue;
      end
      stuck_0 <= '0;
      stuck_1 <= '0;
      if (fault % 2 == 0) stuck_0[fault/2] <= 1'b1;
      else stuck_1[fault/2] <= 1'b1;
      run_session(s, 1'b0, load, sig1, status);
      graded++;

      // A fault left undetected must leave the controller's own result alone
      if (load == NO_LOAD && (sig1 != good_sig || !status[LBIST_ST_PASS]))
        fail(
            $sformatf(
            "fault %0d: MISR equal at every load, but SIG1 %h, LBIST_STATUS %h", label, sig1, status
            ));
      if (result_file != 0) begin
        if (load == NO_LOAD) $fdisplay(result_file, "%0d\t0\t-", label);
        else $fdisplay(result_file, "%0d\t1\t%0d", label, load);
        $fflush(result_file);
      end
      if (expected == 1 && load == NO_LOAD) begin
        missed++;
        fail($sformatf("fault %0d: detected by the full grading, not detected now", label));
      end
      if (expected == 0 && load != NO_LOAD) begin
        newly++;
        $display("faults: fault %0d: undetected in the full grading, detected now after load %0d",
                 label, load);
      end
    end
    if (list_file != 0) $fclose(list_file);
    if (result_file != 0) $fclose(result_file);

    $display("faults: %0d faults graded, %0d expected detections missed, %0d new detections",
             graded, missed, newly);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("%0d errors", errors);
    $finish;
  end

`else

  // Without the netlist this is the CI sample. The netlist must be synthesized
  // and instrumented first, so we hand the whole run to the grading script,
  // which builds this testbench again with the netlist and checks the sample.
  initial begin
    string test_name;
    string command;
    int status;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lbist_faults_sample";
    command = "python3 scripts/lbist_faults.py --sample dv/lbist/fault_sample.tsv";
    $display("faults: %s", command);
    status = $system(command);
    if (status == 0) $display("PASS %s", test_name);
    else $error("fault sample failed, status %0d", status);
    $finish;
  end

`endif

endmodule
