// March engine unit test against a generator written from the March notation
module tb_cnm_march;
  import cnm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  // Reference element, parsed from notation such as "up(r0,w1)" or "pause(12)"
  typedef struct {
    int dir;  // 0 up, 1 down, 2 either
    int pause_len;  // 0 for an operation element
    int num_ops;
    bit wr[6];
    bit val[6];
  } ref_elem_t;

  typedef struct {
    bit is_op;
    bit write;
    bit value;
    bit cmp;
    int bg;
    int addr;
    bit elem_start;
  } exp_t;

  typedef struct {
    bit valid;
    test_op_t op;
    bit elem_start;
    bit busy;
    bit done;
    bit hold;
  } trace_t;

  logic clk;
  logic rst_n;
  logic start;
  arr_type_e arr_type;
  march_alg_e alg;
  logic row_fast;
  logic [NUM_BG-1:0] bg_mask;
  march_elem_t [MAX_ELEMS-1:0] elems;
  logic [4:0] num_elems;
  logic hold;
  test_op_t op;
  logic elem_start;
  logic busy;
  logic done;

  cnm_march dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_start      (start),
    .i_type       (arr_type),
    .i_alg        (alg),
    .i_row_fast   (row_fast),
    .i_bg_mask    (bg_mask),
    .i_elems      (elems),
    .i_num_elems  (num_elems),
    .i_hold       (hold),
    .o_op         (op),
    .o_elem_start (elem_start),
    .o_busy       (busy),
    .o_done       (done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  string test_name = "tb_cnm_march";
  int runs = 0;
  longint cycles = 0;
  int hold_pct = 0;
  bit recording = 0;
  trace_t trace[$];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR: %s", msg);
  endtask

  // Watchdog and trace capture at the falling edge
  always @(negedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
    if (hold_pct > 0 && rst_n) begin
      hold = ($urandom_range(99) < hold_pct);
    end else begin
      hold = 1'b0;
    end
    if (recording) begin
      trace_t t;
      t.valid = op.valid;
      t.op = op;
      t.elem_start = elem_start;
      t.busy = busy;
      t.done = done;
      t.hold = hold;
      trace.push_back(t);
    end
  end

  // Notation parser
  function automatic void parse(input string s, output ref_elem_t el[$]);
    int i;
    el.delete();
    i = 0;
    while (i < s.len()) begin
      string name;
      string body;
      ref_elem_t e;
      int j;
      if (s[i] == " ") begin
        i++;
        continue;
      end
      j = i;
      while (s[j] != "(") j++;
      name = s.substr(i, j - 1);
      i = j + 1;
      j = i;
      while (s[j] != ")") j++;
      body = s.substr(i, j - 1);
      i = j + 1;
      e.pause_len = 0;
      e.num_ops = 0;
      e.dir = (name == "up") ? 0 : (name == "down") ? 1 : 2;
      if (name == "pause") begin
        e.pause_len = body.atoi();
      end else begin
        for (int k = 0; k < body.len(); k++) begin
          if (body[k] == "r" || body[k] == "w") begin
            e.wr[e.num_ops] = (body[k] == "w");
            e.val[e.num_ops] = (body[k+1] == "1");
            e.num_ops++;
          end
        end
      end
      el.push_back(e);
    end
  endfunction

  // Table encoding of parsed elements
  function automatic void encode(input ref_elem_t el[$], output march_elem_t [MAX_ELEMS-1:0] tbl);
    tbl = '0;
    foreach (el[i]) begin
      tbl[i].dir = (el[i].dir == 0) ? DIR_UP : (el[i].dir == 1) ? DIR_DOWN : DIR_EITHER;
      tbl[i].pause = (el[i].pause_len > 0);
      tbl[i].pause_len = PAUSE_W'(el[i].pause_len);
      tbl[i].num_ops = 3'(el[i].num_ops);
      for (int k = 0; k < el[i].num_ops; k++) tbl[i].ops[k] = march_op_e'({el[i].wr[k], el[i].val[k]});
    end
  endfunction

  function automatic int rows_of(input arr_type_e t);
    return (t == ARR_DAT) ? 516 : 132;
  endfunction

  function automatic int bits_of(input arr_type_e t);
    return (t == ARR_DAT) ? 129 : (t == ARR_TAG) ? 105 : 61;
  endfunction

  // Expected stream of one run, with idle entries for pauses
  function automatic void expected(input ref_elem_t el[$], input arr_type_e t, input bit rf,
                                   input bit [NUM_BG-1:0] mask, output exp_t q[$], output int nbg);
    int up[$];
    int bgs[$];
    int n;
    n = rows_of(t);
    q.delete();
    if (rf && t == ARR_DAT) begin
      for (int c = 0; c < 4; c++) for (int r = 0; r <= 128; r++) up.push_back(4 * r + c);
    end else begin
      for (int a = 0; a < n; a++) up.push_back(a);
    end
    for (int b = 0; b < NUM_BG; b++) if (mask[b] && b < 4 + $clog2(bits_of(t)) + 1) bgs.push_back(b);
    if (bgs.size() == 0) bgs.push_back(0);
    nbg = bgs.size();
    foreach (bgs[bi]) begin
      bit written[];
      written = new[n];
      foreach (el[ei]) begin
        if (el[ei].pause_len > 0) begin
          exp_t x;
          x = '{default: 0};
          for (int p = 0; p < el[ei].pause_len; p++) q.push_back(x);
        end else begin
          bit first;
          first = 1;
          for (int ai = 0; ai < n; ai++) begin
            int a;
            a = (el[ei].dir == 1) ? up[n-1-ai] : up[ai];
            for (int k = 0; k < el[ei].num_ops; k++) begin
              exp_t x;
              x.is_op = 1;
              x.write = el[ei].wr[k];
              x.value = el[ei].val[k];
              x.cmp = !el[ei].wr[k] && written[a];
              x.bg = bgs[bi];
              x.addr = a;
              x.elem_start = first;
              first = 0;
              q.push_back(x);
              if (el[ei].wr[k]) written[a] = 1;
            end
          end
        end
      end
    end
  endfunction

  function automatic string show(input test_op_t o, input bit es);
    return $sformatf("w%0d v%0d cmp%0d bg%0d addr%0d es%0d", o.write, o.value, o.cmp, o.bg, o.addr, es);
  endfunction

  // One run and its check; len_n is the expected number of ops per background
  // pass divided by n, or 0 when not given
  task automatic run(input string name, input string notation, input march_alg_e a,
                     input arr_type_e t, input bit rf, input bit [NUM_BG-1:0] mask,
                     input int len_n, input int hpct, input bit use_raw = 0,
                     input march_elem_t [MAX_ELEMS-1:0] raw = '0, input logic [4:0] raw_num = '0);
    ref_elem_t el[$];
    exp_t q[$];
    exp_t ops[$];
    int nbg;
    int got_ops;
    int ti;
    int oi;
    int last_op_cycle;
    int done_cycle;
    string ctx;

    parse(notation, el);
    expected(el, t, rf, mask, q, nbg);
    foreach (q[i]) if (q[i].is_op) ops.push_back(q[i]);
    ctx = $sformatf("%s type %0d rf %0d mask %h hold %0d", name, t, rf, mask, hpct);

    if (len_n > 0 && ops.size() != len_n * rows_of(t) * nbg) begin
      fail($sformatf("%s: generator gives %0d ops, notation length %0dn x %0d", ctx, ops.size(), len_n, nbg));
    end

    // Drive the start
    @(negedge clk);
    hold_pct = hpct;
    arr_type = t;
    alg = a;
    row_fast = rf;
    bg_mask = mask;
    if (use_raw) begin
      elems = raw;
      num_elems = raw_num;
    end else if (a == ALG_TABLE) begin
      march_elem_t [MAX_ELEMS-1:0] tbl;
      encode(el, tbl);
      elems = tbl;
      num_elems = 5'(el.size());
    end else begin
      elems = {MAX_ELEMS{$urandom()}};
      num_elems = 5'($urandom());
    end
    start = 1'b1;
    trace.delete();
    recording = 1;
    @(negedge clk);
    start = 1'b0;
    // Registers change after start, the engine must have latched them. The
    // element table is the exception: the registers refuse ELEM writes for
    // the whole run, and the engine reads its elements from them.
    num_elems = 5'($urandom());
    alg = march_alg_e'(3'($urandom_range(4)));
    bg_mask = NUM_BG'($urandom());
    arr_type = arr_type_e'(2'($urandom_range(2)));
    row_fast = 1'($urandom());
    while (!(trace.size() > 0 && trace[$].done)) @(negedge clk);
    recording = 0;
    hold_pct = 0;
    runs++;

    // trace[0] is the start cycle, trace[1] the first busy cycle
    if (trace[0].busy) fail({ctx, ": busy during the start cycle"});
    got_ops = 0;
    oi = 0;
    last_op_cycle = -1;
    done_cycle = trace.size() - 1;
    for (ti = 1; ti < trace.size(); ti++) begin
      if (ti < done_cycle && !trace[ti].busy) fail($sformatf("%s: busy low in cycle %0d", ctx, ti));
      if (trace[ti].done && ti != done_cycle) fail({ctx, ": early done"});
      if (trace[ti].valid) begin
        got_ops++;
        last_op_cycle = ti;
        if (trace[ti-1].hold) fail($sformatf("%s: op in the cycle after hold (cycle %0d)", ctx, ti));
        if (oi < ops.size()) begin
          exp_t x;
          x = ops[oi];
          if (trace[ti].op.write != x.write || trace[ti].op.value != x.value ||
              trace[ti].op.cmp != x.cmp || int'(trace[ti].op.bg) != x.bg ||
              int'(trace[ti].op.addr) != x.addr || trace[ti].elem_start != x.elem_start) begin
            fail($sformatf("%s: op %0d got %s expected w%0d v%0d cmp%0d bg%0d addr%0d es%0d", ctx, oi,
                           show(trace[ti].op, trace[ti].elem_start), x.write, x.value, x.cmp, x.bg,
                           x.addr, x.elem_start));
          end
        end
        oi++;
      end else if (trace[ti].elem_start) begin
        fail({ctx, ": element start without op"});
      end
    end
    if (trace[done_cycle].busy) fail({ctx, ": busy in the done cycle"});
    if (got_ops != ops.size()) fail($sformatf("%s: %0d ops, expected %0d", ctx, got_ops, ops.size()));

    // Cycle-exact timing without hold: first busy cycle carries no op, then
    // one expected entry per cycle, then done
    if (hpct == 0) begin
      if (trace.size() != q.size() + 3) begin
        fail($sformatf("%s: run took %0d cycles, expected %0d", ctx, trace.size() - 3, q.size()));
      end else begin
        if (trace[1].valid) fail({ctx, ": op in the first busy cycle"});
        foreach (q[i]) if (trace[i+2].valid != q[i].is_op) begin
          fail($sformatf("%s: cycle %0d valid %0d expected %0d", ctx, i, trace[i+2].valid, q[i].is_op));
          break;
        end
      end
    end else if (q.size() > 0 && q[$].is_op && last_op_cycle != done_cycle - 1) begin
      fail({ctx, ": done not in the cycle after the last op"});
    end
  endtask

  // Random element table in notation
  function automatic string random_table(input bit read_first);
    string s;
    int ne;
    ne = $urandom_range(1, 16);
    s = "";
    for (int e = 0; e < ne; e++) begin
      int kind;
      kind = $urandom_range(9);
      if (kind == 0 && !(read_first && e == 0)) begin
        s = {s, $sformatf("pause(%0d) ", $urandom_range(1, 40))};
      end else begin
        int nops;
        string d;
        d = (kind < 4) ? "up" : (kind < 7) ? "down" : "either";
        nops = $urandom_range(1, 6);
        s = {s, d, "("};
        for (int k = 0; k < nops; k++) begin
          bit w;
          w = (read_first && e == 0 && k == 0) ? 1'b0 : 1'($urandom());
          s = {s, w ? "w" : "r", $urandom_range(1) ? "1" : "0", (k < nops - 1) ? "," : ""};
        end
        s = {s, ") "};
      end
    end
    return s;
  endfunction

  localparam string MATS_PLUS = "either(w0) up(r0,w1) down(r1,w0)";
  localparam string MARCH_X = "either(w0) up(r0,w1) down(r1,w0) either(r0)";
  localparam string MARCH_CM = "either(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) either(r0)";
  localparam string MARCH_B =
      "either(w0) up(r0,w1,r1,w0,r0,w1) up(r1,w0,w1) down(r1,w0,w1,w0) down(r0,w1,w0)";
  localparam string INIT = "either(w0)";

  initial begin
    arr_type_e types[3];
    int seed;
    types = '{ARR_DAT, ARR_TAG, ARR_SF};
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("TEST=%s", test_name));
    rst_n = 1'b0;
    start = 1'b0;
    hold = 1'b0;
    arr_type = ARR_DAT;
    alg = ALG_MARCH_CM;
    row_fast = 1'b0;
    bg_mask = '0;
    elems = '0;
    num_elems = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (busy || op.valid || done) fail("outputs active after reset");

    // ROM algorithms, every type, both orders, solid
    foreach (types[ti]) begin
      for (int rf = 0; rf < 2; rf++) begin
        run("mats+", MATS_PLUS, ALG_MATS_PLUS, types[ti], 1'(rf), 13'h1, 5, 0);
        run("march x", MARCH_X, ALG_MARCH_X, types[ti], 1'(rf), 13'h1, 6, 0);
        run("march c-", MARCH_CM, ALG_MARCH_CM, types[ti], 1'(rf), 13'h1, 10, 0);
        run("march b", MARCH_B, ALG_MARCH_B, types[ti], 1'(rf), 13'h1, 17, 0);
        run("init", INIT, ALG_INIT, types[ti], 1'(rf), 13'h1, 1, 0);
      end
    end

    // Every background code, including those past the type's intra-word range
    foreach (types[ti]) begin
      run("all backgrounds", MATS_PLUS, ALG_MATS_PLUS, types[ti], 1'b0, 13'h1FFF, 5, 0);
      run("empty selection", MATS_PLUS, ALG_MATS_PLUS, types[ti], 1'b1, 13'h0, 5, 0);
      run("top codes only", MARCH_X, ALG_MARCH_X, types[ti], 1'b0, 13'h1C00, 6, 0);
    end
    run("all backgrounds march c-", MARCH_CM, ALG_MARCH_CM, ARR_DAT, 1'b1, 13'h1FFF, 10, 0);
    for (int i = 0; i < 6; i++) begin
      run("random backgrounds", MARCH_B, ALG_MARCH_B, types[$urandom_range(2)], 1'($urandom()),
          NUM_BG'($urandom()), 17, 0);
    end

    // Programmed tables
    run("descending and either", "down(w1) either(r1,w0,r0) down(r0) up(w1,r1)", ALG_TABLE,
        ARR_DAT, 1'b1, 13'h5, 0, 0);
    run("pauses", "pause(7) up(w0) pause(1) pause(33) down(r0,w1) pause(12)", ALG_TABLE, ARR_TAG,
        1'b0, 13'h3, 0, 0);
    run("reads first", "up(r0,r1) down(r1,w0,r0,w1,r1) up(r1)", ALG_TABLE, ARR_SF, 1'b0, 13'h9, 0, 0);
    run("reads first row-fast", "either(r0,w1,r1) down(r1)", ALG_TABLE, ARR_DAT, 1'b1, 13'h1, 0, 0);
    run("sixteen elements",
        "up(w0) up(r0) down(r0) up(r0) down(r0) up(r0) down(r0) up(r0) down(r0) up(r0) down(r0) up(r0) down(r0) up(r0) down(r0) either(r0,w1,r1,w0,r0,w1)",
        ALG_TABLE, ARR_SF, 1'b0, 13'h1, 0, 0);
    for (int i = 0; i < 12; i++) begin
      run("random table", random_table(1'($urandom())), ALG_TABLE, types[$urandom_range(2)],
          1'($urandom()), NUM_BG'($urandom()) & 13'h1F, 0, 0);
    end

    // Out-of-range fields: no ops count as one, seven as six, a zero pause as
    // one cycle, an unknown direction as up and more than 16 elements as 16
    begin
      march_elem_t [MAX_ELEMS-1:0] raw;
      raw = '0;
      raw[0].dir = DIR_DOWN;
      raw[0].num_ops = 3'd0;
      raw[0].ops[0] = OP_W1;
      raw[1].pause = 1'b1;
      raw[1].pause_len = '0;
      raw[2].dir = march_dir_e'(2'd3);
      raw[2].num_ops = 3'd7;
      for (int k = 0; k < MAX_OPS; k++) raw[2].ops[k] = march_op_e'(2'(k));
      for (int e = 3; e < MAX_ELEMS; e++) begin
        raw[e].dir = DIR_DOWN;
        raw[e].num_ops = 3'd1;
        raw[e].ops[0] = (e == MAX_ELEMS - 1) ? OP_R0 : OP_R1;
      end
      run("normalized fields",
          "down(w1) pause(1) up(r0,r1,w0,w1,r0,r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r1) down(r0)",
          ALG_TABLE, ARR_TAG, 1'b0, 13'h1, 0, 0, 1'b1, raw, 5'd31);
    end
    run("unknown algorithm code", INIT, march_alg_e'(3'd5), ARR_SF, 1'b0, 13'h3, 1, 0);
    run("unknown algorithm code", INIT, march_alg_e'(3'd6), ARR_DAT, 1'b1, 13'h1, 1, 0);

    // Random hold
    run("hold march c-", MARCH_CM, ALG_MARCH_CM, ARR_DAT, 1'b1, 13'h1, 10, 30);
    run("hold march b", MARCH_B, ALG_MARCH_B, ARR_TAG, 1'b0, 13'h3, 17, 60);
    for (int i = 0; i < 6; i++) begin
      run("hold random table", random_table(1'($urandom())), ALG_TABLE, types[$urandom_range(2)],
          1'($urandom()), NUM_BG'($urandom()) & 13'h7, 0, $urandom_range(5, 80));
    end

    // Empty table: done without ops
    @(negedge clk);
    alg = ALG_TABLE;
    num_elems = '0;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    if (!busy || op.valid) fail("empty table: expected one busy cycle");
    @(negedge clk);
    if (!done || busy || op.valid) fail("empty table: expected done");
    @(negedge clk);

    // Reset in mid-run, then a full run
    @(negedge clk);
    alg = ALG_MARCH_B;
    arr_type = ARR_DAT;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat ($urandom_range(10, 3000)) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (busy || op.valid || done) fail("outputs active after a reset in mid-run");
    repeat (3) @(negedge clk);
    if (busy || op.valid || done) fail("engine ran on after reset");
    run("after reset", MARCH_X, ALG_MARCH_X, ARR_SF, 1'b0, 13'h6, 6, 20);

    if (errors == 0) begin
      $display("PASS %s (%0d runs, %0d cycles)", test_name, runs, cycles);
    end else begin
      $error("%0d errors", errors);
      $display("FAIL %s: %0d errors in %0d runs", test_name, errors, runs);
    end
    $finish;
  end

endmodule
