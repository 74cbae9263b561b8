// March engine unit test against a generator written from the March notation
module tb_cnm_march;
  import cnm_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // Reference element, parsed from notation such as "up(r0,w1)" or "pause(12)"
  typedef struct {
    int dir;  // 0 up, 1 down, 2 either
    int pause_len;  // 0 for an operation element
    bit lv;  // low-voltage pause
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
  logic access_hold;
  ret_pause_t ret_pause;
  logic lv_req;
  logic lv_ack;
  logic abort;
  test_op_t op;
  logic elem_start;
  logic busy;
  logic done;

  cnm_march dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_start       (start),
    .i_type        (arr_type),
    .i_alg         (alg),
    .i_row_fast    (row_fast),
    .i_bg_mask     (bg_mask),
    .i_elems       (elems),
    .i_num_elems   (num_elems),
    .i_hold        (hold),
    .i_access_hold (access_hold),
    .i_ret_pause   (ret_pause),
    .o_lv_req      (lv_req),
    .i_lv_ack      (lv_ack),
    .i_abort       (abort),
    .o_op          (op),
    .o_elem_start  (elem_start),
    .o_busy        (busy),
    .o_done        (done)
  );

  // Supply controllers of both builds. The field one answers the power
  // controller model below, the factory one answers the engine by itself.
  bit factory = 0;
  logic ret_req;
  logic [RET_LEVEL_W-1:0] ret_level;
  logic [RET_LEVEL_W-1:0] lv_level;
  logic pin_ack;
  logic spurious_ack = 1'b0;
  logic field_ack;
  logic factory_ack;
  logic not_nominal;
  logic ack_sync;
  logic ret_err;
  ret_cause_e ret_cause;

  cnm_ret_ctrl #(
    .BUILD (BUILD_FIELD)
  ) u_field_ctrl (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .o_ret_req     (ret_req),
    .o_ret_level   (ret_level),
    .i_ret_ack     (pin_ack || spurious_ack),
    .i_pm_hold_req (1'b0),
    .o_pm_hold_ack (),
    .i_lv_req      (lv_req && !factory),
    .i_lv_level    (lv_level),
    .o_lv_ack      (field_ack),
    .i_timeout     (RET_TIMEOUT_W'(24'hFFFFFF)),
    .o_err         (ret_err),
    .o_err_cause   (ret_cause),
    .o_hold_req    (),
    .i_hold_ready  (1'b0),
    .o_not_nominal (not_nominal),
    .o_ack_sync    (ack_sync)
  );

  cnm_ret_ctrl #(
    .BUILD (BUILD_FACTORY)
  ) u_factory_ctrl (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .o_ret_req     (),
    .o_ret_level   (),
    .i_ret_ack     (1'b0),
    .i_pm_hold_req (1'b0),
    .o_pm_hold_ack (),
    .i_lv_req      (lv_req && factory),
    .i_lv_level    (lv_level),
    .o_lv_ack      (factory_ack),
    .i_timeout     ('0),
    .o_err         (),
    .o_err_cause   (),
    .o_hold_req    (),
    .i_hold_ready  (1'b0),
    .o_not_nominal (),
    .o_ack_sync    ()
  );

  assign lv_ack = factory ? factory_ack : field_ack;

  // The core's access hold, from the field controller, in the runs that
  // check it. The other runs start without waiting for the nominal supply.
  bit use_access_hold = 0;

  assign access_hold = use_access_hold && !factory && (not_nominal || ack_sync);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  string test_name = "tb_cnm_march";
  int runs = 0;
  longint cycles = 0;
  int hold_pct = 0;
  bit recording = 0;
  trace_t trace[$];
  longint watchdog = WATCHDOG_CYCLES;

  // Spurious acknowledges at the pin, each a start cycle and a length
  typedef struct {
    longint at;
    int len;
  } pulse_t;

  pulse_t pulses[$];

  // Power controller model: the pin acknowledge rises rise_delay cycles after
  // the request is first high and falls fall_delay cycles after the request
  // is first low and the acknowledge has risen. Each handshake takes new
  // delays from the ranges.
  int rise_min = 0;
  int rise_max = 0;
  int fall_min = 0;
  int fall_max = 0;
  longint ack_rise_at = -1;
  longint ack_fall_at = -1;
  longint req_low_at = -1;
  bit prev_ret_req = 0;
  bit prev_lv_req = 0;

  // Event record of a low-voltage run, in cycles of the cycle counter
  typedef struct {
    longint cycle;
    test_op_t op;
    bit elem_start;
  } op_evt_t;

  bit lv_recording = 0;
  op_evt_t op_evts[$];
  longint req_rise[$];  // first cycle of o_ret_req high
  longint req_fall[$];  // first cycle of o_ret_req low
  longint ack_rise[$];  // K, first cycle of the pin acknowledge high
  longint ack_fall[$];  // F, first cycle of the pin acknowledge low
  longint lv_rise[$];  // first cycle of the engine's request high
  int level_bad = 0;
  longint done_at = -1;
  longint busy_low_at = -1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR: %s", msg);
  endtask

  // Watchdog and trace capture at the falling edge. A pin value set here is
  // the value of this cycle, which the next rising edge samples.
  always @(negedge clk) begin
    cycles++;
    if (cycles > watchdog) begin
      $error("watchdog");
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
    spurious_ack = 1'b0;
    foreach (pulses[i]) begin
      if (cycles >= pulses[i].at && cycles < pulses[i].at + pulses[i].len) spurious_ack = 1'b1;
    end
    if (hold_pct > 0 && rst_n) begin
      hold = ($urandom_range(99) < hold_pct);
    end else begin
      hold = 1'b0;
    end
    if (!rst_n) begin
      pin_ack = 1'b0;
      ack_rise_at = -1;
      ack_fall_at = -1;
      req_low_at = -1;
      prev_ret_req = 1'b0;
    end else begin
      if (ret_req && !prev_ret_req) begin
        ack_rise_at = cycles + $urandom_range(rise_max, rise_min);
        ack_fall_at = -1;
        if (lv_recording) begin
          req_rise.push_back(cycles);
          if (ret_level !== lv_level) level_bad++;
        end
      end
      if (!ret_req && prev_ret_req) begin
        req_low_at = cycles;
        if (lv_recording) req_fall.push_back(cycles);
      end
      prev_ret_req = ret_req;
      if (ack_rise_at >= 0 && cycles >= ack_rise_at) begin
        pin_ack = 1'b1;
        ack_rise_at = -1;
        if (lv_recording) ack_rise.push_back(cycles);
      end
      if (pin_ack && !ret_req && req_low_at >= 0 && ack_fall_at < 0) begin
        ack_fall_at = ((req_low_at > cycles) ? req_low_at : cycles) + $urandom_range(fall_max, fall_min);
      end
      if (ack_fall_at >= 0 && cycles >= ack_fall_at && ack_rise_at < 0) begin
        pin_ack = 1'b0;
        ack_fall_at = -1;
        req_low_at = -1;
        if (lv_recording) ack_fall.push_back(cycles);
      end
    end
    if (lv_recording) begin
      if (op.valid) begin
        op_evt_t e;
        e.cycle = cycles;
        e.op = op;
        e.elem_start = elem_start;
        op_evts.push_back(e);
      end
      if (lv_req && !prev_lv_req) lv_rise.push_back(cycles);
      if (done && done_at < 0) done_at = cycles;
      if (!busy && busy_low_at < 0) busy_low_at = cycles;
    end
    prev_lv_req = lv_req;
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

  typedef struct {
    test_op_t op;
    bit elem_start;
    bit busy;
    bit done;
    bit access_hold;
    bit not_nominal;
  } flag_trace_t;

  bit flag_recording = 0;
  flag_trace_t flag_trace[$];

  // Trace of a run with spurious acknowledges
  always @(negedge clk) begin
    if (flag_recording) begin
      flag_trace_t t;
      t.op = op;
      t.elem_start = elem_start;
      t.busy = busy;
      t.done = done;
      t.access_hold = access_hold;
      t.not_nominal = not_nominal;
      flag_trace.push_back(t);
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
      e.lv = (name == "lv");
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
      tbl[i].pause = (el[i].pause_len > 0) || el[i].lv;
      tbl[i].pause_len = PAUSE_W'(el[i].pause_len);
      tbl[i].num_ops = 3'(el[i].num_ops);
      for (int k = 0; k < el[i].num_ops; k++) tbl[i].ops[k] = march_op_e'({el[i].wr[k], el[i].val[k]});
      // A low-voltage pause ignores its own length and the other op bits
      if (el[i].lv) begin
        tbl[i] = march_elem_t'($urandom());
        tbl[i].pause = 1'b1;
        tbl[i][ELEM_LV_BIT] = 1'b1;
      end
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

  // Pauses in front of each expected op of a run: low-voltage pauses and
  // plain pause cycles since the op before, and those left after the last op
  typedef struct {
    int lv;
    int plain;
  } gap_t;

  function automatic void gaps(input ref_elem_t el[$], input int n, input int nbg, output gap_t g[$],
                               output gap_t tail);
    gap_t pend;
    g.delete();
    pend = '{0, 0};
    for (int b = 0; b < nbg; b++) begin
      foreach (el[ei]) begin
        if (el[ei].lv) begin
          pend.lv++;
        end else if (el[ei].pause_len > 0) begin
          pend.plain += el[ei].pause_len;
        end else begin
          for (int k = 0; k < n * el[ei].num_ops; k++) begin
            g.push_back(pend);
            pend = '{0, 0};
          end
        end
      end
    end
    tail = pend;
  endfunction

  task automatic wait_nominal();
    int guard;
    guard = 0;
    while (!factory && (not_nominal || pin_ack || ret_req)) begin
      @(negedge clk);
      guard++;
      if (guard > 100_000) begin
        fail("supply controller never became nominal");
        break;
      end
    end
  endtask

  // One run with low-voltage pauses, checked against the op stream of the
  // notation and the cycle relations of the pause at the pins. The access
  // at the macros is one cycle after the engine's op register.
  task automatic lv_run(input string name, input string notation, input march_alg_e a,
                        input arr_type_e t, input bit rf, input bit [NUM_BG-1:0] mask,
                        input int count, input int prescale, input bit fact,
                        input int rmin = 0, input int rmax = 6, input int fmin = 0, input int fmax = 6);
    ref_elem_t el[$];
    exp_t q[$];
    exp_t ops[$];
    gap_t g[$];
    gap_t tail;
    int nbg;
    int pauses;
    int j;
    longint p;
    string ctx;

    parse(notation, el);
    expected(el, t, rf, mask, q, nbg);
    foreach (q[i]) if (q[i].is_op) ops.push_back(q[i]);
    gaps(el, rows_of(t), nbg, g, tail);
    pauses = 0;
    foreach (el[i]) if (el[i].lv) pauses++;
    pauses *= nbg;
    p = longint'(count) << (4 * prescale);
    ctx = $sformatf("%s (%s) type %0d P %0d %s", name, notation, t, p, fact ? "factory" : "field");

    @(negedge clk);
    factory = fact;
    rise_min = rmin;
    rise_max = rmax;
    fall_min = fmin;
    fall_max = fmax;
    wait_nominal();
    ret_pause.count = RET_COUNT_W'(count);
    ret_pause.prescale = RET_PRESCALE_W'(prescale);
    lv_level = RET_LEVEL_W'($urandom());
    arr_type = t;
    alg = a;
    row_fast = rf;
    bg_mask = mask;
    if (a == ALG_TABLE) begin
      march_elem_t [MAX_ELEMS-1:0] tbl;
      encode(el, tbl);
      elems = tbl;
      num_elems = 5'(el.size());
    end
    op_evts.delete();
    req_rise.delete();
    req_fall.delete();
    ack_rise.delete();
    ack_fall.delete();
    lv_rise.delete();
    level_bad = 0;
    done_at = -1;
    busy_low_at = -1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    lv_recording = 1;
    while (done_at < 0) @(negedge clk);
    @(negedge clk);
    lv_recording = 0;
    runs++;

    // Op stream
    if (op_evts.size() != ops.size()) begin
      fail($sformatf("%s: %0d ops, expected %0d", ctx, op_evts.size(), ops.size()));
      return;
    end
    foreach (ops[i]) begin
      if (op_evts[i].op.write != ops[i].write || op_evts[i].op.value != ops[i].value ||
          op_evts[i].op.cmp != ops[i].cmp || int'(op_evts[i].op.bg) != ops[i].bg ||
          int'(op_evts[i].op.addr) != ops[i].addr || op_evts[i].elem_start != ops[i].elem_start) begin
        fail($sformatf("%s: op %0d got %s", ctx, i, show(op_evts[i].op, op_evts[i].elem_start)));
        return;
      end
    end
    if (busy_low_at != done_at) fail($sformatf("%s: busy fell in %0d, done in %0d", ctx, busy_low_at, done_at));

    // Handshakes
    if (fact) begin
      if (lv_rise.size() != pauses || req_rise.size() != 0) begin
        fail($sformatf("%s: %0d engine requests, %0d pin requests, expected %0d and 0", ctx,
                       lv_rise.size(), req_rise.size(), pauses));
        return;
      end
    end else begin
      if (req_rise.size() != pauses || req_fall.size() != pauses || ack_rise.size() != pauses ||
          ack_fall.size() != pauses || lv_rise.size() != pauses) begin
        fail($sformatf("%s: %0d/%0d requests, %0d/%0d acknowledges, expected %0d", ctx, req_rise.size(),
                       req_fall.size(), ack_rise.size(), ack_fall.size(), pauses));
        return;
      end
      if (level_bad != 0) fail($sformatf("%s: level differs at %0d requests", ctx, level_bad));
      for (int k = 0; k < pauses; k++) begin
        if (req_fall[k] != ack_rise[k] + 3 + p) begin
          fail($sformatf("%s: pause %0d request fell in %0d, K + 3 + P = %0d", ctx, k, req_fall[k],
                         ack_rise[k] + 3 + p));
        end
        if (k > 0 && req_rise[k] < ack_fall[k-1] + 3) begin
          fail($sformatf("%s: pause %0d requested in %0d before the acknowledge of the one before fell", ctx, k,
                         req_rise[k]));
        end
      end
    end

    // Gaps between accesses
    j = 0;
    foreach (ops[i]) begin
      longint a_prev;
      longint at;
      at = op_evts[i].cycle + 1;
      a_prev = (i > 0) ? op_evts[i-1].cycle + 1 : -1;
      if (g[i].lv == 0) begin
        if (i > 0 && at != a_prev + 1 + g[i].plain) begin
          fail($sformatf("%s: op %0d at the macros in %0d, expected %0d", ctx, i, at, a_prev + 1 + g[i].plain));
        end
      end else if (fact) begin
        if (i > 0 && g[i].lv == 1 && at != a_prev + 1 + p + 8) begin
          fail($sformatf("%s: op %0d after a pause at the macros in %0d, A + 1 + P + 8 = %0d", ctx, i, at,
                         a_prev + 1 + p + 8));
        end
        if (i > 0 && g[i].lv > 0 && lv_rise[j] <= a_prev) fail($sformatf("%s: pause %0d before its drain", ctx, j));
      end else begin
        longint last_f;
        last_f = ack_fall[j+g[i].lv-1];
        if (i > 0 && req_rise[j] != a_prev + 5) begin
          fail($sformatf("%s: pause %0d requested in %0d, A + 5 = %0d", ctx, j, req_rise[j], a_prev + 5));
        end
        if (at != last_f + 5) begin
          fail($sformatf("%s: op %0d at the macros in %0d, F + 5 = %0d", ctx, i, at, last_f + 5));
        end
        if (i > 0 && g[i].lv == 1) begin
          longint r;
          longint d;
          r = ack_rise[j] + 2 - (a_prev + 5);
          d = ack_fall[j] + 2 - (ack_rise[j] + 3 + p);
          if (at != a_prev + 1 + p + r + d + 8) begin
            fail($sformatf("%s: op %0d at the macros in %0d, A + 1 + P + R + D + 8 = %0d", ctx, i, at,
                           a_prev + 1 + p + r + d + 8));
          end
        end
      end
      j += g[i].lv;
    end
    if (j + tail.lv != pauses) fail($sformatf("%s: pause count %0d + %0d of %0d", ctx, j, tail.lv, pauses));
    if (tail.lv > 0 && !fact && done_at <= ack_fall[pauses-1] + 2) begin
      fail($sformatf("%s: done in %0d before the last acknowledge fell", ctx, done_at));
    end
  endtask

  // Abort in a phase: 0 ops, 1 drain, 2 waiting for the acknowledge, 3 pause,
  // 4 waiting for the acknowledge to fall, 5 the cycle before done
  task automatic abort_run(input int phase, input bit fact);
    string ctx;
    int seen;
    int guard;
    ctx = $sformatf("abort in phase %0d %s", phase, fact ? "factory" : "field");
    @(negedge clk);
    factory = fact;
    rise_min = 4;
    rise_max = 4;
    fall_min = 4;
    fall_max = 4;
    wait_nominal();
    ret_pause.count = RET_COUNT_W'(40);
    ret_pause.prescale = '0;
    arr_type = ARR_SF;
    alg = (phase == 5) ? ALG_MATS_PLUS : ALG_RETENTION;
    row_fast = 1'b0;
    bg_mask = 13'h1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    seen = 0;
    guard = 0;
    forever begin
      bit hit;
      if (op.valid) seen++;
      case (phase)
        0: hit = (seen == 20);
        1: hit = (seen == 132 && !op.valid && !lv_req);
        2: hit = lv_req && !lv_ack;
        3: hit = lv_req && lv_ack;
        4: hit = !lv_req && lv_ack;
        default: hit = (seen == 5 * 132);
      endcase
      if (hit) break;
      @(negedge clk);
      guard++;
      if (guard > 10_000) begin
        fail({ctx, ": phase not reached"});
        return;
      end
    end
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    for (int c = 0; c < 300; c++) begin
      if (busy || op.valid || lv_req || done) begin
        fail($sformatf("%s: busy %0d op %0d request %0d done %0d %0d cycles after the abort", ctx, busy,
                       op.valid, lv_req, done, c + 1));
        break;
      end
      @(negedge clk);
    end
    runs++;
  endtask

  // One run with spurious acknowledges at the pin, given as cycles from the
  // start cycle. An op of the engine reaches the macros in the next cycle,
  // and the bank ports drop it there if the flag is set. Every op must reach
  // the macros exactly once and in order, a read compares with the word that
  // the stream wrote last, and a run without lane hold loses a cycle only to
  // the access hold.
  task automatic flag_run(input string name, input string notation, input march_alg_e a,
                          input arr_type_e t, input bit rf, input bit [NUM_BG-1:0] mask,
                          input int hpct, input pulse_t p[$]);
    ref_elem_t el[$];
    exp_t q[$];
    exp_t ops[$];
    int nbg;
    int oi;
    int first_op;
    int last_op;
    int done_cycle;
    int dropped;
    int compared;
    int reads_expected;
    bit has_pause;
    bit mem[int];
    string ctx;
    longint start_cycle;

    parse(notation, el);
    expected(el, t, rf, mask, q, nbg);
    foreach (q[i]) if (q[i].is_op) ops.push_back(q[i]);
    has_pause = 0;
    foreach (el[i]) if (el[i].pause_len > 0) has_pause = 1;
    ctx = $sformatf("%s type %0d hold %0d pulses", name, t, hpct);
    foreach (p[i]) ctx = {ctx, $sformatf(" %0d+%0d", p[i].at, p[i].len)};

    @(negedge clk);
    factory = 1'b0;
    wait_nominal();
    hold_pct = hpct;
    arr_type = t;
    alg = a;
    row_fast = rf;
    bg_mask = mask;
    if (a == ALG_TABLE) begin
      march_elem_t [MAX_ELEMS-1:0] tbl;
      encode(el, tbl);
      elems = tbl;
      num_elems = 5'(el.size());
    end
    start_cycle = cycles + 1;
    pulses.delete();
    foreach (p[i]) pulses.push_back('{at: start_cycle + p[i].at, len: p[i].len});
    flag_trace.delete();
    start = 1'b1;
    flag_recording = 1;
    @(negedge clk);
    start = 1'b0;
    while (!(flag_trace.size() > 0 && flag_trace[$].done)) @(negedge clk);
    @(negedge clk);
    flag_recording = 0;
    hold_pct = 0;
    pulses.delete();
    runs++;

    // Ops at the macros, against the stream of the notation and a word
    // model of one array
    oi = 0;
    dropped = 0;
    compared = 0;
    reads_expected = 0;
    first_op = -1;
    last_op = -1;
    done_cycle = -1;
    foreach (ops[i]) if (ops[i].cmp) reads_expected++;
    for (int c = 1; c + 1 < flag_trace.size(); c++) begin
      flag_trace_t x;
      x = flag_trace[c];
      if (x.done && done_cycle < 0) done_cycle = c;
      if (x.access_hold && (x.op.valid || x.elem_start)) begin
        fail($sformatf("%s: op released under the access hold in cycle %0d", ctx, c));
      end
      if (!x.op.valid) continue;
      if (first_op < 0) first_op = c;
      last_op = c;
      if (flag_trace[c+1].not_nominal) begin
        dropped++;
        if (dropped <= 3) fail($sformatf("%s: op %0d meets the flag at the macros in cycle %0d", ctx, oi, c + 1));
        oi++;
        continue;
      end
      if (oi < ops.size()) begin
        exp_t e;
        int key;
        e = ops[oi];
        if (x.op.write != e.write || x.op.value != e.value || x.op.cmp != e.cmp ||
            int'(x.op.bg) != e.bg || int'(x.op.addr) != e.addr || x.elem_start != e.elem_start) begin
          fail($sformatf("%s: op %0d got %s expected w%0d v%0d cmp%0d bg%0d addr%0d es%0d", ctx, oi,
                         show(x.op, x.elem_start), e.write, e.value, e.cmp, e.bg, e.addr, e.elem_start));
          return;
        end
        key = int'(x.op.bg) * 1024 + int'(x.op.addr);
        if (x.op.write) begin
          mem[key] = x.op.value;
        end else if (x.op.cmp) begin
          compared++;
          if (!mem.exists(key) || mem[key] != x.op.value) begin
            fail($sformatf("%s: read of address %0d compares with a word that was not written", ctx, x.op.addr));
            return;
          end
        end
      end
      oi++;
    end
    if (oi != ops.size() || dropped != 0) begin
      fail($sformatf("%s: %0d ops released, %0d dropped at the macros, expected %0d", ctx, oi, dropped, ops.size()));
    end
    if (compared != reads_expected) begin
      fail($sformatf("%s: %0d reads compared, expected %0d", ctx, compared, reads_expected));
    end
    if (done_cycle != last_op + 1) fail($sformatf("%s: done in %0d, last op in %0d", ctx, done_cycle, last_op));

    // Without lane hold or pauses, each cycle of the op stream releases an op
    // or is under the access hold. A hold in the first busy cycle, when the
    // op register is still empty, costs the cycle that issues the first op.
    if (hpct == 0 && !has_pause && first_op > 0) begin
      int idle;
      idle = flag_trace[1].access_hold ? -1 : 0;
      for (int c = 2; c < first_op; c++) if (!flag_trace[c].access_hold) idle++;
      for (int c = first_op; c <= last_op; c++) begin
        if (!flag_trace[c].op.valid && !flag_trace[c].access_hold) idle++;
      end
      if (idle != 0) fail($sformatf("%s: %0d cycles without an op or the access hold", ctx, idle));
    end
  endtask

  // Abort while an op is held: the op is never released
  task automatic flag_abort(input int len);
    string ctx;
    pulse_t p;
    int seen;
    ctx = $sformatf("abort under a %0d-cycle acknowledge", len);
    @(negedge clk);
    factory = 1'b0;
    wait_nominal();
    arr_type = ARR_SF;
    alg = ALG_MATS_PLUS;
    row_fast = 1'b0;
    bg_mask = 13'h1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (40) @(negedge clk);
    pulses.delete();
    pulses.push_back('{at: cycles, len: len});
    while (!not_nominal) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    seen = 0;
    for (int c = 0; c < len + 20; c++) begin
      if (busy || op.valid || done) seen++;
      @(negedge clk);
    end
    pulses.delete();
    if (seen != 0) fail($sformatf("%s: engine active in %0d cycles after the abort", ctx, seen));
    runs++;
  endtask

  localparam string RETENTION = "up(w0) lv() up(r0,w1) lv() up(r1)";
  localparam string MATS_PLUS = "either(w0) up(r0,w1) down(r1,w0)";
  localparam string MARCH_X = "either(w0) up(r0,w1) down(r1,w0) either(r0)";
  localparam string MARCH_CM = "either(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) either(r0)";
  localparam string MARCH_B =
      "either(w0) up(r0,w1,r1,w0,r0,w1) up(r1,w0,w1) down(r1,w0,w1,w0) down(r0,w1,w0)";
  localparam string INIT = "either(w0)";

  initial begin
    int seed;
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
    abort = 1'b0;
    ret_pause = '0;
    lv_level = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (busy || op.valid || done || lv_req) fail("outputs active after reset");

    if (test_name == "march_lv") begin
      march_lv();
    end else if (test_name == "march_flag") begin
      march_flag();
    end else if (test_name == "march_lv_longest") begin
      // Largest count at prescale 0, about 16.8 M cycles
      watchdog = 64'd20_000_000;
      lv_run("largest count", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 24'hFFFFFF, 0, 1'b0, 3, 9, 3, 9);
    end else if (test_name == "march_lv_1ms") begin
      // 1 ms at prescale 1, the short form of the 100 ms pause
      watchdog = 64'd1_000_000;
      lv_run("1 ms", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 25_000, 1, 1'b0, 3, 9, 3, 9);
    end else if (test_name == "march_lv_100ms") begin
      // 100 ms at 400 MHz, 40 M cycles
      watchdog = 64'd45_000_000;
      lv_run("100 ms", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 2_500_000, 1, 1'b0, 3, 9, 3, 9);
    end else begin
      march_engine();
    end

    if (errors == 0) begin
      $display("PASS %s (%0d runs, %0d cycles)", test_name, runs, cycles);
    end else begin
      $error("%0d errors", errors);
      $display("FAIL %s: %0d errors in %0d runs", test_name, errors, runs);
    end
    $finish;
  end

  // Spurious acknowledges of 1 to 12 cycles at every cycle around an element
  // boundary, at the first and last ops of a run, and at random in longer runs
  task automatic march_flag();
    pulse_t p[$];

    use_access_hold = 1;

    // MATS+ on a snoop-filter array, around the first op of element 1 (op 132)
    for (int len = 1; len <= 12; len++) begin
      for (int at = 124; at <= 136; at++) begin
        p = '{'{at: at, len: len}};
        flag_run("boundary", MATS_PLUS, ALG_MATS_PLUS, ARR_SF, 1'b0, 13'h1, 0, p);
      end
    end

    // Start and end of a run of 660 ops
    for (int len = 1; len <= 12; len++) begin
      for (int at = 0; at <= 4; at++) begin
        p = '{'{at: at, len: len}};
        flag_run("start", MATS_PLUS, ALG_MATS_PLUS, ARR_SF, 1'b0, 13'h1, 0, p);
      end
      for (int at = 650; at <= 662; at++) begin
        p = '{'{at: at, len: len}};
        flag_run("end", MATS_PLUS, ALG_MATS_PLUS, ARR_SF, 1'b0, 13'h1, 0, p);
      end
    end

    // Back to back and overlapping pulses
    p = '{'{at: 200, len: 3}, '{at: 204, len: 1}, '{at: 205, len: 6}, '{at: 230, len: 2}, '{at: 233, len: 2}};
    flag_run("close pulses", MATS_PLUS, ALG_MATS_PLUS, ARR_TAG, 1'b0, 13'h1, 0, p);

    // Longer runs with random pulses: the power-on algorithms, other ROM
    // algorithms, several backgrounds, row-fast order and plain pauses
    for (int i = 0; i < 24; i++) begin
      arr_type_e t;
      march_alg_e a;
      string n;
      int span;
      int hpct;
      case (i % 6)
        0: begin a = ALG_MARCH_CM; n = MARCH_CM; end
        1: begin a = ALG_INIT; n = INIT; end
        2: begin a = ALG_MATS_PLUS; n = MATS_PLUS; end
        3: begin a = ALG_MARCH_X; n = MARCH_X; end
        4: begin a = ALG_MARCH_B; n = MARCH_B; end
        default: begin a = ALG_TABLE; n = "up(w1) pause(9) down(r1,w0) pause(3) either(r0,w1,r1)"; end
      endcase
      t = (i < 6) ? ARR_DAT : arr_type_e'(2'($urandom_range(2)));
      span = ((t == ARR_DAT) ? 516 : 132) * ((a == ALG_INIT) ? 1 : 5);
      hpct = (i >= 12) ? $urandom_range(5, 40) : 0;
      p.delete();
      for (int k = 0; k < $urandom_range(1, 8); k++) begin
        p.push_back('{at: $urandom_range(0, span), len: $urandom_range(1, 12)});
      end
      flag_run("random", n, a, t, 1'($urandom()), (i % 4 == 0) ? 13'h7 : 13'h1, hpct, p);
    end

    // Abort while an op waits
    for (int len = 2; len <= 12; len += 5) flag_abort(len);

    // Plain runs afterwards
    run("march c- after acknowledges", MARCH_CM, ALG_MARCH_CM, ARR_TAG, 1'b0, 13'h1, 10, 0);
    lv_run("retention after acknowledges", RETENTION, ALG_RETENTION, ARR_SF, 1'b0, 13'h1, 10, 0, 1'b0);
  endtask

  // Low-voltage pauses at short lengths
  task automatic march_lv();
    arr_type_e types[3];
    types = '{ARR_DAT, ARR_TAG, ARR_SF};

    // ROM retention algorithm, every type, both builds
    foreach (types[ti]) begin
      lv_run("retention", RETENTION, ALG_RETENTION, types[ti], 1'b0, 13'h1, 20, 0, 1'b0);
      lv_run("retention", RETENTION, ALG_RETENTION, types[ti], 1'b1, 13'h1, 20, 0, 1'b1);
    end
    lv_run("retention backgrounds", RETENTION, ALG_RETENTION, ARR_DAT, 1'b1, 13'h13, 3, 1, 1'b0);
    lv_run("retention backgrounds", RETENTION, ALG_RETENTION, ARR_TAG, 1'b0, 13'h6, 3, 1, 1'b1);

    // Pause length: each prescale at small counts, P = 0 and 1
    for (int f = 0; f < 2; f++) begin
      lv_run("count 7", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 7, 0, 1'(f));
      lv_run("prescale 1", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 5, 1, 1'(f));
      lv_run("prescale 2", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 3, 2, 1'(f));
      lv_run("prescale 3", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 2, 3, 1'(f));
      lv_run("P 0", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 0, 0, 1'(f));
      lv_run("P 0 prescale 3", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 0, 3, 1'(f));
      lv_run("P 1", "up(w0) lv() up(r0)", ALG_TABLE, ARR_SF, 1'b0, 13'h1, 1, 0, 1'(f));
    end
    lv_run("P 0 at once", "up(w0) lv() up(r0)", ALG_TABLE, ARR_TAG, 1'b0, 13'h1, 0, 0, 1'b0, 0, 0, 0, 0);
    lv_run("P 1 at once", "up(w0) lv() up(r0)", ALG_TABLE, ARR_TAG, 1'b0, 13'h1, 1, 0, 1'b0, 0, 0, 0, 0);
    lv_run("slow acknowledge", "up(w0) lv() up(r0)", ALG_TABLE, ARR_TAG, 1'b0, 13'h1, 9, 0, 1'b0, 20, 60, 30, 90);

    // Pauses first, last and back to back, across backgrounds
    for (int f = 0; f < 2; f++) begin
      lv_run("first", "lv() up(w0) down(r0,w1) up(r1)", ALG_TABLE, ARR_SF, 1'b0, 13'h5, 4, 0, 1'(f));
      lv_run("last", "up(w0) down(r0,w1) up(r1) lv()", ALG_TABLE, ARR_SF, 1'b0, 13'h5, 4, 0, 1'(f));
      lv_run("first and last", "lv() up(w1) lv()", ALG_TABLE, ARR_TAG, 1'b0, 13'h7, 0, 0, 1'(f));
      lv_run("back to back", "up(w0) lv() lv() up(r0) lv() lv() lv() down(r0,w1) lv() lv()", ALG_TABLE,
             ARR_SF, 1'b0, 13'h3, 2, 1, 1'(f));
      lv_run("only pauses", "lv() lv()", ALG_TABLE, ARR_SF, 1'b0, 13'h3, 1, 0, 1'(f));
      lv_run("with plain pauses", "up(w0) pause(5) up(r0) lv() up(r0,w1) pause(3) down(r1) lv() either(r1,w0)",
             ALG_TABLE, ARR_DAT, 1'b1, 13'h1, 6, 0, 1'(f));
    end
    for (int i = 0; i < 4; i++) begin
      lv_run("random", RETENTION, ALG_RETENTION, types[$urandom_range(2)], 1'($urandom()),
             NUM_BG'($urandom()) & 13'h7, $urandom_range(0, 30), $urandom_range(0, 1), 1'($urandom()));
    end

    // Abort in each phase, both builds
    for (int f = 0; f < 2; f++) begin
      for (int ph = 0; ph < 6; ph++) begin
        abort_run(ph, 1'(f));
      end
    end

    // A clean run after the aborts, and the other algorithms untouched
    lv_run("after aborts", RETENTION, ALG_RETENTION, ARR_SF, 1'b0, 13'h1, 10, 0, 1'b0);
    run("march c- after aborts", MARCH_CM, ALG_MARCH_CM, ARR_TAG, 1'b0, 13'h1, 10, 0);
  endtask

  task automatic march_engine();
    arr_type_e types[3];
    types = '{ARR_DAT, ARR_TAG, ARR_SF};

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
  endtask

endmodule
