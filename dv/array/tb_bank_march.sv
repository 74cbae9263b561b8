// Bank port behind the March engine and the field supply controller, with
// spurious acknowledges at the pin in mid-run
module tb_bank_march;
  import cnm_pkg::*;

  localparam int unsigned BANK = 3;
  localparam int unsigned DAT_ID = BANK * NUM_WAYS;
  localparam int unsigned TAG_ID = TAG_ID_BASE + BANK * TAGS_PER_BANK;
  localparam int unsigned SF_ID = SF_ID_BASE + BANK * SFS_PER_BANK;
  localparam int unsigned RPT_DELAY = 5;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  longint cycles = 0;
  int errors = 0;
  int runs = 0;
  string test_name = "bank_march_flag";

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // March engine
  logic start;
  arr_type_e sess_type;
  march_alg_e alg;
  logic [NUM_BG-1:0] bg_mask;
  logic access_hold;
  logic lv_req;
  logic lv_ack;
  test_op_t op;
  logic elem_start;
  logic busy;
  logic done;

  cnm_march u_march (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_start       (start),
    .i_type        (sess_type),
    .i_alg         (alg),
    .i_row_fast    (1'b0),
    .i_bg_mask     (bg_mask),
    .i_elems       ('0),
    .i_num_elems   ('0),
    .i_hold        (1'b0),
    .i_access_hold (access_hold),
    .i_ret_pause   ('0),
    .o_lv_req      (lv_req),
    .i_lv_ack      (lv_ack),
    .i_abort       (1'b0),
    .o_op          (op),
    .o_elem_start  (elem_start),
    .o_busy        (busy),
    .o_done        (done)
  );

  // Supply controller, with the acknowledge pin driven by the pulses below
  logic spurious_ack;
  logic not_nominal;
  logic ack_sync;
  logic ret_err;

  cnm_ret_ctrl #(
    .BUILD (BUILD_FIELD)
  ) u_ret_ctrl (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .o_ret_req     (),
    .o_ret_level   (),
    .i_ret_ack     (spurious_ack),
    .i_pm_hold_req (1'b0),
    .o_pm_hold_ack (),
    .i_lv_req      (lv_req),
    .i_lv_level    ('0),
    .o_lv_ack      (lv_ack),
    .i_timeout     (RET_TIMEOUT_W'(24'hFFFFFF)),
    .o_err         (ret_err),
    .o_err_cause   (),
    .o_hold_req    (),
    .i_hold_ready  (1'b0),
    .o_not_nominal (not_nominal),
    .o_ack_sync    (ack_sync)
  );

  // As in the core
  assign access_hold = not_nominal | ack_sync;

  // Bank port
  logic func_en;
  act_cmd_t act;
  dat_req_t dat_req;
  logic dat_ready;
  dat_rdata_t dat_rdata;
  tag_req_t tag_req;
  logic tag_ready;
  tag_rdata_t tag_rdata;
  sf_req_t sf_req;
  logic sf_ready;
  sf_rdata_t sf_rdata;
  fail_rpt_t [SLOTS_PER_BANK-1:0] rpt;
  logic ce_any;

  cnm_bank_port #(
    .BANK (BANK)
  ) u_bank (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_func_en       (func_en),
    .i_func_mode     (func_en),
    .i_not_nominal   (not_nominal),
    .i_dat_req       (dat_req),
    .o_dat_ready     (dat_ready),
    .o_dat_rdata     (dat_rdata),
    .i_tag_req       (tag_req),
    .o_tag_ready     (tag_ready),
    .o_tag_rdata     (tag_rdata),
    .i_sf_req        (sf_req),
    .o_sf_ready      (sf_ready),
    .o_sf_rdata      (sf_rdata),
    .o_port_err      (),
    .i_type          (sess_type),
    .i_act           (act),
    .i_op            (op),
    .o_rpt           (rpt),
    .o_ce_any        (ce_any),
    .i_chain_shift   (1'b0),
    .i_chain_dat     (1'b0),
    .o_chain_dat     (),
    .i_chain_tag     (1'b0),
    .o_chain_tag     (),
    .i_chain_sf      (1'b0),
    .o_chain_sf      (),
    .i_entry_load    ('0),
    .i_dat_spare     (1'b0),
    .i_spare_map     ('0),
    .i_spare_spare   ('0),
    .i_spare_col     ('0),
    .i_spare_rdata   ('0),
    .o_spare_func_ce (),
    .o_spare_func_we (),
    .o_spare_row     (),
    .o_spare_wdata   (),
    .o_test_mode     (),
    .o_spare_test_ce (),
    .o_spare_test_we (),
    .o_spare_act_set (),
    .i_spare_active  (1'b0),
    .o_spare_load    (),
    .o_load_hit      (),
    .o_load_set      (),
    .o_load_row      ()
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, msg);
  endtask

  // Pulses at the pin, each a start cycle and a length
  typedef struct {
    longint at;
    int len;
  } pulse_t;

  pulse_t pulses[$];

  // Counts of a run: ops that left the engine, chip enables of test
  // operations, compares, failing reports and flag cycles
  bit counting = 0;
  int ops_out;
  int test_ces;
  int compares;
  int fail_rpts;
  int flag_cycles;

  always @(negedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
    spurious_ack = 1'b0;
    foreach (pulses[i]) begin
      if (cycles >= pulses[i].at && cycles < pulses[i].at + pulses[i].len) spurious_ack = 1'b1;
    end
    if (counting) begin
      if (op.valid) ops_out++;
      if (ce_any && !func_en) test_ces++;
      if (u_bank.cmp_q) compares++;
      if (rpt != '0) fail_rpts++;
      if (not_nominal) flag_cycles++;
    end
  end

  function automatic int rows_of(input arr_type_e t);
    return (t == ARR_DAT) ? DAT_PHYS_ROWS : TAG_PHYS_ROWS;
  endfunction

  // Ids of one session of the type: one data way per slot, every tag array,
  // both snoop-filter arrays
  function automatic void session_ids(input arr_type_e t, output int ids[$]);
    ids.delete();
    case (t)
      ARR_DAT: begin
        for (int k = 0; k < SLOTS_PER_BANK; k++) begin
          ids.push_back(DAT_ID + k + SLOTS_PER_BANK * $urandom_range(3));
        end
      end
      ARR_TAG: for (int k = 0; k < TAGS_PER_BANK; k++) ids.push_back(TAG_ID + k);
      default: for (int k = 0; k < SFS_PER_BANK; k++) ids.push_back(SF_ID + k);
    endcase
  endfunction

  task automatic wait_nominal();
    while (not_nominal || ack_sync) @(negedge clk);
  endtask

  // Every logical word of the session's arrays read through the port
  task automatic read_back(input arr_type_e t, input int ids[$], input string ctx);
    int bad;
    bad = 0;
    func_en = 1'b1;
    repeat (2) @(negedge clk);
    wait_nominal();
    if (t == ARR_DAT) begin
      foreach (ids[i]) begin
        for (int r = 0; r < DAT_ROWS; r++) begin
          dat_req = '0;
          dat_req.valid = 1'b1;
          dat_req.way = WAY_W'(ids[i] - DAT_ID);
          dat_req.addr = ROW_W'(r);
          if (!dat_ready) fail({ctx, ": data port not ready"});
          @(negedge clk);
          dat_req = '0;
          if (dat_rdata !== '0) begin
            bad++;
            if (bad <= 3) fail($sformatf("%s: array %0d word %0d reads %h", ctx, ids[i], r, dat_rdata));
          end
        end
      end
    end else begin
      for (int r = 0; r < TAG_ROWS; r++) begin
        if (t == ARR_TAG) begin
          tag_req = '0;
          tag_req.valid = 1'b1;
          tag_req.set = SET_W'(r);
        end else begin
          sf_req = '0;
          sf_req.valid = 1'b1;
          sf_req.set = SET_W'(r);
        end
        @(negedge clk);
        tag_req = '0;
        sf_req = '0;
        if ((t == ARR_TAG && tag_rdata !== '0) || (t == ARR_SF && sf_rdata !== '0)) begin
          bad++;
          if (bad <= 3) fail($sformatf("%s: set %0d reads %h %h", ctx, r, tag_rdata, sf_rdata));
        end
      end
    end
    func_en = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // One session of March C- or the initialization sweep, with pulses given
  // in cycles from the start cycle. Every op must reach the macros once,
  // every compared read must pass, and with the solid background every word
  // must read 0 afterwards. The checkerboard leaves nonzero words for a
  // sweep to clear.
  task automatic session(input string name, input arr_type_e t, input march_alg_e a,
                         input pulse_t p[$], input bit checkerboard = 1'b0);
    int ids[$];
    int n;
    int want_ops;
    int want_compares;
    string ctx;

    n = rows_of(t);
    want_ops = (a == ALG_MARCH_CM) ? 10 * n : n;
    want_compares = (a == ALG_MARCH_CM) ? 5 * n : 0;
    session_ids(t, ids);
    ctx = $sformatf("%s type %0d alg %0d pulses", name, t, a);
    foreach (p[i]) ctx = {ctx, $sformatf(" %0d+%0d", p[i].at, p[i].len)};

    // Activation
    @(negedge clk);
    sess_type = t;
    act = '0;
    act.clear = 1'b1;
    foreach (ids[i]) begin
      @(negedge clk);
      act = '0;
      act.valid = 1'b1;
      act.id = ARRAY_ID_W'(ids[i]);
    end
    @(negedge clk);
    act = '0;
    wait_nominal();

    // Run
    ops_out = 0;
    test_ces = 0;
    compares = 0;
    fail_rpts = 0;
    flag_cycles = 0;
    alg = a;
    bg_mask = checkerboard ? NUM_BG'(1 << BG_CHECKER) : NUM_BG'(1);
    pulses.delete();
    foreach (p[i]) pulses.push_back('{at: cycles + 1 + p[i].at, len: p[i].len});
    start = 1'b1;
    counting = 1;
    @(negedge clk);
    start = 1'b0;
    while (!done) @(negedge clk);
    repeat (RPT_DELAY + 4) @(negedge clk);
    counting = 0;
    pulses.delete();
    runs++;

    if (ops_out != want_ops) fail($sformatf("%s: %0d ops left the engine, expected %0d", ctx, ops_out, want_ops));
    if (test_ces != want_ops) fail($sformatf("%s: %0d ops reached the macros, expected %0d", ctx, test_ces, want_ops));
    if (compares != want_compares) begin
      fail($sformatf("%s: %0d reads compared, expected %0d", ctx, compares, want_compares));
    end
    if (fail_rpts != 0) fail($sformatf("%s: %0d cycles with a failing report", ctx, fail_rpts));
    if (p.size() > 0 && flag_cycles == 0) fail({ctx, ": the flag was never set"});

    if (!checkerboard) read_back(t, ids, ctx);
  endtask

  initial begin
    pulse_t p[$];
    arr_type_e types[3];
    types = '{ARR_DAT, ARR_TAG, ARR_SF};
    rst_n = 1'b0;
    start = 1'b0;
    sess_type = ARR_DAT;
    alg = ALG_MARCH_CM;
    bg_mask = '0;
    func_en = 1'b0;
    act = '0;
    dat_req = '0;
    tag_req = '0;
    sf_req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Without pulses
    foreach (types[i]) begin
      p.delete();
      session("plain", types[i], ALG_MARCH_CM, p);
    end

    // Acknowledges of 2 to 12 cycles at each cycle of a window in the
    // element (r1,w0), and at the first and last ops of a run
    for (int len = 2; len <= 12; len += 2) begin
      for (int at = 400; at < 404; at++) begin
        p = '{'{at: at, len: len}};
        session("window", ARR_SF, ALG_MARCH_CM, p);
      end
      for (int at = 0; at < 3; at++) begin
        p = '{'{at: at, len: len}};
        session("first op", ARR_TAG, ALG_MARCH_CM, p);
      end
      for (int at = 1318; at < 1322; at++) begin
        p = '{'{at: at, len: len}};
        session("last op", ARR_TAG, ALG_MARCH_CM, p);
      end
    end

    // Random pulses in sessions of each type, both power-on algorithms
    for (int i = 0; i < 9; i++) begin
      arr_type_e t;
      march_alg_e a;
      int span;
      t = types[i % 3];
      a = (i < 6) ? ALG_MARCH_CM : ALG_INIT;
      span = rows_of(t) * ((a == ALG_INIT) ? 1 : 10);
      p.delete();
      if (a == ALG_INIT) session("checkerboard", t, ALG_MARCH_CM, p, 1'b1);
      for (int k = 0; k < $urandom_range(1, 6); k++) begin
        p.push_back('{at: $urandom_range(0, span), len: $urandom_range(2, 12)});
      end
      session("random", t, a, p);
    end

    if (errors == 0) begin
      $display("PASS %s (%0d runs, %0d cycles)", test_name, runs, cycles);
    end else begin
      $error("%0d errors", errors);
      $display("FAIL %s: %0d errors in %0d runs", test_name, errors, runs);
    end
    $finish;
  end

endmodule
