// Logic BIST sessions of the cache controller in the field build

import cnm_ref_lbist_pkg::lbist_settings_t;
import cnm_ref_lbist_pkg::lbist_outcome_t;
import cnm_ref_lbist_pkg::lbist_cycle_t;
import cnm_ref_lbist_pkg::lbist_ref;
import cnm_ref_cc_pkg::cc_model_ref;

// Controller ports and the lines around them while a test traces them,
// sampled at the rising edge that ends each cycle, as the design sees them
typedef struct packed {
  longint unsigned cycle;
  logic rst_n;
  logic func_ready;
  logic test_mode;
  logic clk_en;
  logic scan_en;
  logic tp_en;
  logic rst;
  logic irq;
  logic [NUM_BANKS-1:0] lock_req;
  logic [NUM_SCAN_PATHS-1:0] scan_in;
} cc_sample_t;

bit cc_tracing = 1'b0;
cc_sample_t cc_trace[$];

// A test's grants are raised in every cycle in which func_ready is low,
// which is exactly the span in which a session ignores them
bit grants_in_session = 1'b0;

// Counts kept over the whole test
int unsigned test_mode_rises = 0;
int unsigned efuse_requests = 0;
logic test_mode_last = 1'b0;

function automatic void cc_trace_start();
  cc_trace.delete();
  cc_tracing = 1'b1;
endfunction

function automatic logic [NUM_BANKS-1:0] lock_requests();
  logic [NUM_BANKS-1:0] req;
  for (int b = 0; b < NUM_BANKS; b++) req[b] = u_h.lock_req[b].req;
  return req;
endfunction

function automatic void cc_trace_push(input cc_sample_t sample);
  cc_trace.push_back(sample);
endfunction

always @(posedge u_h.clk) begin
  if (cc_tracing)
    cc_trace_push('{u_h.cycle, u_h.rst_n, u_h.func_ready, u_h.cc_test_mode, u_h.cc_clk_en,
                  u_h.cc_scan_en, u_h.cc_tp_en, u_h.cc_rst, u_h.irq, lock_requests(),
                  u_h.cc_scan_in});
  if (u_h.cc_test_mode === 1'b1 && test_mode_last !== 1'b1) test_mode_rises++;
  test_mode_last = u_h.cc_test_mode;
  if (u_h.rst_n === 1'b1 && u_h.efuse_req.req === 1'b1) efuse_requests++;
end

always @(negedge u_h.clk)
  u_h.lock_gnt_extra = (grants_in_session && u_h.rst_n === 1'b1 && u_h.func_ready === 1'b0) ?
  '1 : '0;

// Coherence events sampled in the given cycles leave the log, because the
// recorder must not see them
function automatic int drop_events(input bit in_span[longint unsigned]);
  cnm_event_bfm_pkg::evt_log_t kept[$];
  int dropped;
  dropped = 0;
  foreach (u_h.u_evt.log[i]) begin
    if (in_span.exists(u_h.u_evt.log[i].cycle)) dropped++;
    else kept.push_back(u_h.u_evt.log[i]);
  end
  u_h.u_evt.log = kept;
  return dropped;
endfunction

class lbist_tests;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  // Settings
  // A synthesized netlist is built with the top module's defaults, which the
  // harness cannot override
  static function lbist_settings_t poweron_settings();
`ifdef CNM_NETLIST
    return cnm_ref_lbist_pkg::default_settings();
`else
    lbist_settings_t s;
    s.seed = `CNM_CC_LBIST_SEED;
    s.shift = `CNM_CC_LBIST_SHIFT;
    s.patterns = `CNM_CC_LBIST_PATTERNS;
    s.div = `CNM_CC_LBIST_DIV;
    s.dead = `CNM_CC_LBIST_DEAD;
    s.captures = `CNM_CC_LBIST_CAPTURES;
    s.rst_len = `CNM_CC_LBIST_RST_LEN;
    s.tp_en = `CNM_CC_LBIST_TP_EN;
    s.repeat_run = `CNM_CC_LBIST_REPEAT;
    s.mask = `CNM_CC_LBIST_MASK;
    s.expect_sig = `CNM_CC_LBIST_EXPECT;
    return s;
`endif
  endfunction

  static function string settings_text(input lbist_settings_t s);
    return $sformatf(
        "SEED %08h SHIFT %0d PATTERNS %0d DIV %0d DEAD %0d CAPTURES %0d RST_LEN %0d TP_EN %0b REPEAT %0b MASK %08h EXPECT %08h",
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

  // Outcome of a session on the fault-free controller model, or on one with
  // the model's net `fault_net` stuck at `fault_value`
  static function lbist_outcome_t predict(input lbist_settings_t s, input string fault_net = "",
                                          input bit fault_value = 1'b0);
    cc_model_ref controller;
    lbist_ref model;
    lbist_outcome_t outcome;
    controller = new();
    if (fault_net != "") controller.set_fault(fault_net, 0, fault_value);
    model   = new(controller);
    outcome = model.session(s);
    if (!outcome.known)
      fail($sformatf("the reference cannot predict the signature for %s", settings_text(s)));
    return outcome;
  endfunction

  // Signature of one run, from the reference
  static function logic [31:0] signature(input lbist_settings_t s);
    cc_model_ref controller;
    lbist_ref model;
    bit known;
    logic [31:0] sig;
    controller = new();
    model = new(controller);
    sig = model.run_signature(s, known);
    if (!known)
      fail($sformatf("the reference cannot predict the signature for %s", settings_text(s)));
    return sig;
  endfunction

  // Register access over the APB
  static task apb(input bit write, input logic [REG_ADDR_W-1:0] addr, input logic [31:0] wdata,
                  output apb_txn_t txn, input bit expect_err = 1'b0);
    u_h.u_apb.transfer(write, {addr, 2'b00}, wdata, write ? 4'hF : 4'h0, 3'b001, txn);
    if (txn.err !== expect_err)
      fail($sformatf(
           "%s of 0x%03h: pslverr %b, expected %0b",
           write ? "write" : "read",
           addr,
           txn.err,
           expect_err
           ));
  endtask

  static task lb_write(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] data);
    u_h.apb_write(REG_LBIST_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task lb_read(input logic [UNIT_REG_W-1:0] offset, output logic [31:0] data);
    u_h.apb_read(REG_LBIST_BASE + REG_ADDR_W'(offset), data);
  endtask

  static task command(input int unsigned bits, output apb_txn_t txn);
    apb(1'b1, REG_CTRL, 32'(bits), txn);
  endtask

  static task write_settings(input lbist_settings_t s);
    for (int k = 0; k <= int'(LBIST_EXPECT); k++)
      lb_write(UNIT_REG_W'(k), cnm_ref_lbist_pkg::setting_word(s, k));
  endtask

  // The six settings registers read back as written
  static task expect_words(input logic [31:0] want[6], input string label);
    logic [31:0] data;
    for (int k = 0; k <= int'(LBIST_EXPECT); k++) begin
      lb_read(UNIT_REG_W'(k), data);
      if (data !== want[k])
        fail($sformatf("%s: LBIST register %0d reads %08h, expected %08h", label, k, data, want[k]
             ));
    end
  endtask

  static task expect_settings(input lbist_settings_t s, input string label);
    logic [31:0] want[6];
    for (int k = 0; k < 6; k++) want[k] = cnm_ref_lbist_pkg::setting_word(s, k);
    expect_words(want, label);
  endtask

  // LBIST_STATUS, SIG1 and SIG2 against a predicted outcome
  static task expect_results(input lbist_outcome_t outcome, input bit poweron,
                             input string label);
    logic [31:0] data;
    logic [31:0] want;
    want = cnm_ref_lbist_pkg::status_word(outcome, poweron);
    lb_read(LBIST_STATUS, data);
    if (data !== want) fail($sformatf("%s: LBIST_STATUS %08h, expected %08h", label, data, want));
    lb_read(LBIST_SIG1, data);
    if (data !== outcome.sig1)
      fail($sformatf("%s: SIG1 %08h, expected %08h", label, data, outcome.sig1));
    lb_read(LBIST_SIG2, data);
    if (data !== outcome.sig2)
      fail($sformatf("%s: SIG2 %08h, expected %08h", label, data, outcome.sig2));
  endtask

  static task expect_status(input logic [31:0] want, input logic [31:0] care, input string label);
    logic [31:0] data;
    u_h.apb_read(REG_STATUS, data);
    if (((data ^ want) & care) != '0)
      fail($sformatf("%s: STATUS %08h, expected %08h under %08h", label, data, want, care));
  endtask

  static task expect_irq_status(input logic [31:0] want, input string label);
    logic [31:0] data;
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (data !== want) fail($sformatf("%s: IRQ_STATUS %08h, expected %08h", label, data, want));
  endtask

  static task clear_flags();
    u_h.apb_write(REG_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // Trace
  // Index of cycle 0 of the first session in the trace at or after `from`:
  // the first cycle with func_ready low, or for a power-on session the
  // cycle before test mode rises. -1 when there is none.
  static function int session_start(input int from, input bit poweron);
    for (int i = from; i < cc_trace.size(); i++) begin
      if (!poweron && cc_trace[i].rst_n === 1'b1 && cc_trace[i].func_ready === 1'b0) return i;
      if (poweron && i > 0 && cc_trace[i].test_mode === 1'b1) return i - 1;
    end
    return -1;
  endfunction

  static function int low_span(input int c0);
    int count;
    count = 0;
    for (int i = c0; i < cc_trace.size() && cc_trace[i].func_ready === 1'b0; i++) count++;
    return count;
  endfunction

  // Waits until the trace holds a session that ended: func_ready low after
  // `from`, and high again. The ports are up again by then.
  static task wait_session_end(input int from, input longint unsigned limit, input string label);
    longint unsigned start;
    int c0;
    start = u_h.cycle;
    do begin
      cycles(8);
      c0 = session_start(from, 1'b0);
    end while ((c0 < 0 || c0 + low_span(
        c0
    ) >= cc_trace.size()) && u_h.cycle - start < limit);
    if (c0 < 0 || c0 + low_span(c0) >= cc_trace.size())
      fail($sformatf("%s: no session seen within %0d cycles", label, limit));
    cycles(4);
  endtask

  // Every controller port from cycle 0 of a session to one cycle after
  // func_ready rises, against the reference's phase table. The interrupt
  // line is checked when `irq_enabled` says that LBIST_DONE alone is enabled.
  static function void check_session(input lbist_settings_t s, input int unsigned runs,
                                     input int c0, input bit poweron, input bit irq_enabled,
                                     input string label);
    longint unsigned run_len;
    longint unsigned low;
    longint unsigned done_at;
    longint unsigned last;
    lbist_cycle_t want;
    cc_sample_t got;
    int wrong;
    run_len = lbist_ref::run_cycles(s);
    low = lbist_ref::func_ready_low_cycles(s, runs);
    done_at = runs * run_len + s.rst_len + 1;
    last = poweron ? done_at : low;
    if (c0 < 0) begin
      fail($sformatf("%s: no session in the trace", label));
      return;
    end
    if (c0 + last >= cc_trace.size()) begin
      fail($sformatf("%s: the trace ends %0d cycles into the session", label, cc_trace.size() - c0
           ));
      return;
    end
    wrong = 0;
    for (longint unsigned j = 0; j <= last; j++) begin
      string seen;
      got  = cc_trace[c0+j];
      want = lbist_ref::cycle_at(s, runs, j);
      seen = "";
      if (got.test_mode !== want.test_mode)
        seen = {seen, $sformatf(" test_mode %b", got.test_mode)};
      if (got.clk_en !== want.clk_en) seen = {seen, $sformatf(" clk_en %b", got.clk_en)};
      if (got.scan_en !== want.scan_en) seen = {seen, $sformatf(" scan_en %b", got.scan_en)};
      if (got.tp_en !== want.tp_en) seen = {seen, $sformatf(" tp_en %b", got.tp_en)};
      if (got.rst !== want.rst) seen = {seen, $sformatf(" rst %b", got.rst)};
      if (!poweron && got.func_ready !== (j == low))
        seen = {seen, $sformatf(" func_ready %b", got.func_ready)};
      if (irq_enabled && got.irq !== (j >= done_at)) seen = {seen, $sformatf(" irq %b", got.irq)};
      if (got.rst_n !== 1'b1) seen = {seen, " in reset"};
      if (seen != "") begin
        wrong++;
        if (wrong <= 5)
          fail($sformatf(
               "%s: session cycle %0d (%s, run %0d, load %0d):%s, expected test_mode %b clk_en %b scan_en %b tp_en %b rst %b",
               label,
               j,
               cnm_ref_lbist_pkg::phase_name(
                   want.phase
               ),
               want.run,
               want.load,
               seen,
               want.test_mode,
               want.clk_en,
               want.scan_en,
               want.tp_en,
               want.rst
               ));
      end
    end
    if (wrong > 5) fail($sformatf("%s: %0d session cycles wrong in all", label, wrong));
    if (!poweron && low_span(c0) != low)
      fail($sformatf("%s: func_ready low for %0d cycles, expected %0d", label, low_span(c0), low
           ));
    note($sformatf(
         "%s: %0d run(s) of %0d cycles, func_ready low for %0d cycles",
         label,
         runs,
         run_len,
         low_span(
             c0
         )
         ));
  endfunction

  // The scan inputs change only at shift edges, over the whole trace
  static function void check_scan_in(input string label);
    for (int i = 1; i < cc_trace.size(); i++) begin
      if (cc_trace[i].rst_n !== 1'b1 || cc_trace[i-1].rst_n !== 1'b1) continue;
      if (cc_trace[i].scan_in !== cc_trace[i-1].scan_in &&
      !(cc_trace[i-1].clk_en === 1'b1 && cc_trace[i-1].scan_en === 1'b1)) begin
        fail($sformatf(
             "%s: o_cc_scan_in changed after cycle %0d without a shift edge",
             label,
             cc_trace[i-1].cycle
             ));
        return;
      end
    end
  endfunction

  // A session by APB command, with reads of STATUS, LBIST_STATUS and SIG1
  // while it runs. With write_during set, the `during` settings are written
  // a few reads into the session.
  static task run_session(input lbist_settings_t s, input lbist_outcome_t outcome,
                          input bit irq_enabled, input string label, input bit write_during,
                          input lbist_settings_t during);
    apb_txn_t cmd;
    apb_txn_t txn;
    apb_txn_t reads[$];
    logic [REG_ADDR_W-1:0] addrs[3];
    longint unsigned start;
    longint unsigned c0_cycle;
    longint unsigned done_cycle;
    int c0;
    int busy_reads;
    int n;

    addrs = '{
        REG_STATUS,
        REG_LBIST_BASE + REG_ADDR_W'(LBIST_STATUS),
        REG_LBIST_BASE + REG_ADDR_W'(LBIST_SIG1)
    };
    @(negedge u_h.clk);
    cc_trace_start();
    command(32'(1) << CTRL_LBIST, cmd);
    start = u_h.cycle;
    n = 0;
    do begin
      apb(1'b0, addrs[n%3], '0, txn);
      reads.push_back(txn);
      n++;
      if (write_during && n == 6) write_settings(during);
    end while ((u_h.func_ready !== 1'b1 || session_start(
        0, 1'b0
    ) < 0) && u_h.cycle - start < 2_000_000);
    cycles(4);
    cc_tracing = 1'b0;

    c0 = session_start(0, 1'b0);
    check_session(s, outcome.runs, c0, 1'b0, irq_enabled, label);
    check_scan_in(label);
    if (c0 < 0) return;

    // BUSY from acceptance until cycle R x T_run + RST_LEN + 1, the results
    // cleared meanwhile
    c0_cycle   = cc_trace[c0].cycle;
    done_cycle = c0_cycle + outcome.runs * lbist_ref::run_cycles(s) + s.rst_len + 1;
    busy_reads = 0;
    foreach (reads[i]) begin
      bit busy_now;
      if (reads[i].end_cycle < done_cycle) busy_now = 1'b1;
      else if (reads[i].start_cycle >= done_cycle) busy_now = 1'b0;
      else continue;
      if (reads[i].paddr[REG_ADDR_W+1:2] == REG_STATUS) begin
        if (reads[i].rdata[ST_BUSY] !== busy_now)
          fail($sformatf(
               "%s: STATUS %08h read in cycles %0d to %0d of the session",
               label,
               reads[i].rdata,
               reads[i].start_cycle - c0_cycle,
               reads[i].end_cycle - c0_cycle
               ));
        busy_reads += busy_now;
      end else if (reads[i].paddr[REG_ADDR_W+1:2] == REG_LBIST_BASE + REG_ADDR_W'(LBIST_STATUS)) begin
        if (busy_now && reads[i].rdata !== 32'h1 << LBIST_ST_BUSY ||
        !busy_now && reads[i].rdata[LBIST_ST_BUSY] !== 1'b0)
          fail($sformatf(
               "%s: LBIST_STATUS %08h read in cycles %0d to %0d of the session",
               label,
               reads[i].rdata,
               reads[i].start_cycle - c0_cycle,
               reads[i].end_cycle - c0_cycle
               ));
      end else if (busy_now && reads[i].rdata !== 32'h0) begin
        fail($sformatf("%s: SIG1 %08h read while busy", label, reads[i].rdata));
      end
    end
    if (busy_reads == 0) fail($sformatf("%s: no STATUS read fell inside the session", label));
    expect_results(outcome, 1'b0, label);
  endtask

  // Session by APB with settings of the test's own, a failing session with a
  // second run, one without, then functional traffic
  static task test_apb();
    lbist_settings_t poweron;
    lbist_settings_t first;
    lbist_settings_t second;
    lbist_settings_t third;
    lbist_outcome_t outcome;
    logic [31:0] data;
    int unsigned checked;

    u_h.power_on(1'b0, "power-on");
    poweron = poweron_settings();
    expect_settings(poweron, "after power-on");
    outcome = '{default: 0};
    lb_read(LBIST_STATUS, data);
    if (data !== 32'h0)
      fail($sformatf("LBIST_STATUS %08h after a power-on without session", data));
    lb_read(LBIST_SIG1, data);
    if (data !== 32'h0) fail($sformatf("SIG1 %08h after a power-on without session", data));
    if (test_mode_rises != 0) fail("test mode rose in a power-on without session");

    // contents that the sessions must leave alone, bank 0 included
    u_h.u_cache.random_traffic(seed, 1200, '1, 64);
    for (int w = 0; w < NUM_WAYS; w++) post_write(0, w, w * 3, {4{$urandom}});
    u_h.u_cache.wait_idle();

    // passing session, LBIST_DONE enabled
    first.seed = 32'h6A09_E667 ^ seed;
    first.shift = 40;
    first.patterns = 12;
    first.div = 2;
    first.dead = 3;
    first.captures = 2;
    first.rst_len = 5;
    first.tp_en = 1'b1;
    first.repeat_run = 1'b1;
    first.mask = 32'hC000_0000;
    first.expect_sig = '0;
    first.expect_sig = signature(first);
    outcome = predict(first);
    if (!outcome.pass) fail("reference: the first session does not pass on its own signature");
    write_settings(first);
    expect_settings(first, "first settings");
    clear_flags();
    u_h.apb_write(REG_IRQ_ENABLE, 32'h1 << IRQ_LBIST_DONE);
    if (u_h.irq !== 1'b0) fail("o_irq high before the first session");
    run_session(first, outcome, 1'b1, "passing session", 1'b0, first);
    expect_status(32'h1 << ST_FUNC_READY, 32'hFFFF_FFFF & ~(32'h1 << ST_POWERON_DONE),
                  "passing session");
    expect_irq_status(32'h1 << IRQ_LBIST_DONE, "passing session");
    @(negedge u_h.clk);
    if (u_h.irq !== 1'b1) fail("passing session: o_irq low with LBIST_DONE enabled");
    u_h.apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_LBIST_DONE);
    @(negedge u_h.clk);
    if (u_h.irq !== 1'b0) fail("passing session: o_irq high after LBIST_DONE was cleared");
    u_h.apb_write(REG_IRQ_ENABLE, 32'h0);

    // wrong EXPECT with REPEAT: a second run gives the same signature. The
    // third session's settings are written during it.
    second = first;
    second.shift = 38;
    second.patterns = 9;
    second.div = 4;
    second.dead = 2;
    second.captures = 1;
    second.rst_len = 3;
    second.tp_en = 1'b0;
    second.expect_sig = signature(second) ^ 32'h0000_0100;
    outcome = predict(second);
    if (!outcome.hard || outcome.runs != 2)
      fail("reference: the second session is not a hard fail with two runs");
    third = first;
    third.seed = 32'h3C6E_F372;
    third.patterns = 7;
    third.div = 8;
    third.repeat_run = 1'b0;
    third.rst_len = 2;
    third.mask = 32'hC000_0001;
    third.expect_sig = 32'h0BAD_5EED;
    write_settings(second);
    run_session(second, outcome, 1'b0, "hard fail with REPEAT", 1'b1, third);
    expect_settings(third, "settings written during the second session");
    expect_irq_status(32'h1 << IRQ_LBIST_DONE, "hard fail");
    @(negedge u_h.clk);
    if (u_h.irq !== 1'b0) fail("hard fail: o_irq high without the enable");

    // wrong EXPECT without REPEAT: one run
    outcome = predict(third);
    if (!outcome.fail || outcome.runs != 1) fail("reference: the third session is not a fail");
    run_session(third, outcome, 1'b0, "fail without REPEAT", 1'b0, third);
    expect_status(32'h1 << ST_FUNC_READY, 32'hFFFF_FFFF & ~(32'h1 << ST_POWERON_DONE),
                  "after the sessions");

    // the controller's requests in a session are never taken, and the
    // contents written before are all there
    if (u_h.u_cc_hookup.session_takes != 0)
      fail($sformatf(
           "%0d controller requests taken during sessions", u_h.u_cc_hookup.session_takes));
    note($sformatf("controller requests offered in sessions: %0d", u_h.u_cc_hookup.session_offers
         ));
    checked = u_h.reads_checked;
    for (int w = 0; w < NUM_WAYS; w++) post_read(0, w, w * 3);
    u_h.u_cache.random_traffic(seed, 1200, '1, 64);
    u_h.u_cache.random_traffic(seed + 1, 1500, '1, 64);
    if (u_h.reads_checked < checked + 500)
      fail($sformatf("only %0d reads judged after the sessions", u_h.reads_checked - checked));
  endtask

  // Session command during an online slice in its test pass
  static task test_slice();
    lbist_settings_t poweron;
    lbist_outcome_t outcome;
    onl_log_t none[$];
    apb_txn_t cmd;
    apb_txn_t txn;
    apb_txn_t status_reads[$];
    logic [31:0] data;
    logic [31:0] slices;
    longint unsigned start;
    longint unsigned c0_cycle;
    int id;
    int c0;
    int in_slice_reads;
    int unsigned checked;

    u_h.online_checks = 1'b1;
    u_h.power_on(1'b0, "power-on");
    poweron = poweron_settings();
    outcome = predict(poweron);
    id = dat_id(2, 5);
    online_tests::fill_way(2, 5);
    online_tests::fill_way(2, 6);
    online_tests::traffic(2, '1, ~(NUM_WAYS'(1) << 5), 40);
    online_tests::onl_read(ONL_SLICES, slices);
    online_tests::onl_configure('{id}, ALG_MARCH_CM);
    online_tests::onl_enable(1'b1);
    start = u_h.cycle;
    do
      online_tests::onl_read(ONL_STATUS, data);
    while (data[3:0] != STATE_TEST && u_h.cycle - start < 200_000);
    if (data[3:0] != STATE_TEST) fail("no test pass to end");
    cycles(1_500);
    // clearing EN lets the slice run on until the session ends it
    online_tests::onl_write(ONL_INTERVAL, HOLD_INTERVAL);
    online_tests::onl_write(ONL_CTRL, 32'(ALG_MARCH_CM << 1));
    online_tests::onl_read(ONL_STATUS, data);
    if (!data[STATUS_IN_SLICE] || data[3:0] != STATE_TEST)
      fail($sformatf("ONL_STATUS %08h before the session command", data));

    @(negedge u_h.clk);
    cc_trace_start();
    command(32'(1) << CTRL_LBIST, cmd);
    u_h.apb_read(REG_STATUS, data);
    if (!data[ST_BUSY] || data[ST_CMD_ERR])
      fail($sformatf("STATUS %08h right after the session command", data));
    start = u_h.cycle;
    do begin
      apb(1'b0, REG_ONL_BASE + REG_ADDR_W'(ONL_STATUS), '0, txn);
      status_reads.push_back(txn);
    end while (u_h.func_ready === 1'b1 && u_h.cycle - start < 200_000);
    wait_session_end(0, 100_000, "session in a slice");
    cc_tracing = 1'b0;

    c0 = session_start(0, 1'b0);
    check_session(poweron, outcome.runs, c0, 1'b0, 1'b0, "session in a slice");
    check_scan_in("session in a slice");
    expect_results(outcome, 1'b0, "session in a slice");
    if (c0 >= 0) begin
      // the ports stopped only once the slice had ended
      c0_cycle = cc_trace[c0].cycle;
      in_slice_reads = 0;
      foreach (status_reads[i]) begin
        if (status_reads[i].rdata[STATUS_IN_SLICE] && status_reads[i].start_cycle >= c0_cycle)
          fail($sformatf(
               "ONL_STATUS %08h read in cycle %0d of the session",
               status_reads[i].rdata,
               status_reads[i].start_cycle - c0_cycle
               ));
        if (status_reads[i].rdata[STATUS_IN_SLICE] && status_reads[i].end_cycle < c0_cycle)
          in_slice_reads++;
      end
      note($sformatf(
           "the engine ended its slice %0d cycles after the command, %0d reads in it",
           c0_cycle - cmd.end_cycle,
           in_slice_reads
           ));
      if (in_slice_reads == 0) fail("no ONL_STATUS read saw the slice after the command");
    end
    online_tests::onl_read(ONL_STATUS, data);
    if (data[STATUS_IN_SLICE] || data[3:0] != STATE_IDLE)
      fail($sformatf("ONL_STATUS %08h after the session", data));
    online_tests::onl_read(ONL_SLICES, data);
    if (data[15:0] != slices[15:0] + 1)
      fail($sformatf("ONL_SLICES %08h after the session, %08h before", data, slices));
    online_tests::expect_logs(none, "session in a slice");

    // every word of the way holds its last functional write
    expect_initialized("after a session in a slice");
    online_tests::traffic_stop();
    checked = u_h.reads_checked;
    online_tests::read_way(2, 5);
    online_tests::read_way(2, 6);
    // the scoreboard takes the last read at a falling edge
    repeat (2) @(negedge u_h.clk);
    if (u_h.reads_checked < checked + 2 * DAT_ROWS)
      fail($sformatf(
           "%0d of %0d reads of the two ways judged", u_h.reads_checked - checked, 2 * DAT_ROWS));
    if (u_h.u_lock.history.size() != 0)
      fail($sformatf("%0d lock requests without a write hit", u_h.u_lock.history.size()));
  endtask

  // A session leaves every word as it was, so every array that the power-on
  // flow initialized stays initialized
  static task expect_initialized(input string label);
    logic [31:0] data;
    for (int q = 0; q < NUM_DAT_ARRAYS / 32; q++) begin
      online_tests::onl_read(ONL_INIT0 + 5'(q), data);
      if (data !== '1) fail($sformatf("%s: ONL_INIT%0d %08h", label, q, data));
    end
  endtask

  // One event per cycle, taking turns on banks 2 and 5
  static function void events_one_per_cycle(input int count);
    u_h.u_evt.align();
    for (int n = 0; n < count; n++)
    for (int b = 0; b < NUM_BANKS; b++)
    u_h.u_evt.post(b, (b == ((n % 2 == 0) ? 2 : 5)) ? u_h.u_evt.random_event() : coh_evt_t'('0));
  endfunction

  // Coherence events and lock grants during a session
  static task test_quiet();
    lbist_settings_t poweron;
    lbist_outcome_t outcome;
    apb_txn_t cmd;
    apb_txn_t txn;
    logic [31:0] data;
    logic [31:0] slices;
    bit in_span[longint unsigned];
    longint unsigned start;
    longint unsigned first_low;
    longint unsigned last_low;
    longint unsigned took;
    int c0;
    int low;
    int queued;
    int dropped;
    int events_before;
    int events_after;
    onl_log_t none[$];

    poweron = poweron_settings();
    outcome = predict(poweron);
    low = int'(lbist_ref::func_ready_low_cycles(poweron, outcome.runs));
    field_tests::rec_power_on();
    field_tests::rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    online_tests::onl_configure('{dat_id(4, 2)}, ALG_MATS_PLUS, 400);
    online_tests::onl_read(ONL_SLICES, slices);
    expect_initialized("before the session");

    // light traffic before the command
    u_h.u_evt.burst(300, '1, 3);

    // one event per cycle around cycle 0, the engine's interval running out
    // in the session, and grants on every bank in the session
    online_tests::onl_enable(1'b1);
    events_one_per_cycle(60);
    grants_in_session = 1'b1;
    @(negedge u_h.clk);
    cc_trace_start();
    command(32'(1) << CTRL_LBIST, cmd);
    start = u_h.cycle;
    while (session_start(0, 1'b0) < 0 && u_h.cycle - start < 1_000) @(posedge u_h.clk);
    c0 = session_start(0, 1'b0);
    if (c0 < 0) begin
      fail("no session started");
      return;
    end

    // eight banks every cycle up to 40 cycles before the predicted end, then
    // one event per cycle across the end and light traffic after it
    queued = u_h.u_evt.pending[0].size();
    u_h.u_evt.post_burst(int'(cc_trace[c0].cycle + low - u_h.cycle) - 40 - queued, '1, 100);
    events_one_per_cycle(80);
    u_h.u_evt.post_burst(300, '1, 3);

    // no slice starts and the way is never locked in the session
    while (u_h.func_ready !== 1'b1 && u_h.cycle - start < 100_000) begin
      apb(1'b0, REG_ONL_BASE + REG_ADDR_W'(ONL_STATUS), '0, txn);
      if (u_h.func_ready === 1'b0 && (txn.rdata[STATUS_IN_SLICE] || txn.rdata[12]))
        fail($sformatf("ONL_STATUS %08h during the session", txn.rdata));
    end
    wait_session_end(0, 100_000, "quiet session");
    grants_in_session = 1'b0;
    u_h.u_evt.wait_idle();
    cc_tracing = 1'b0;
    check_session(poweron, outcome.runs, c0, 1'b0, 1'b0, "quiet session");
    expect_results(outcome, 1'b0, "quiet session");
    expect_initialized("after the quiet session");

    // the cycles with func_ready low, in which events and grants are ignored
    first_low = cc_trace[c0].cycle;
    last_low  = first_low;
    for (int i = c0; i < cc_trace.size() && cc_trace[i].func_ready === 1'b0; i++) begin
      in_span[cc_trace[i].cycle] = 1'b1;
      last_low = cc_trace[i].cycle;
      if (cc_trace[i].lock_req !== '0)
        fail($sformatf("lock request %b in session cycle %0d", cc_trace[i].lock_req, i - c0));
    end
    events_before = 0;
    events_after  = 0;
    foreach (u_h.u_evt.log[i]) begin
      if (u_h.u_evt.log[i].cycle == first_low - 1) events_before++;
      if (u_h.u_evt.log[i].cycle == last_low + 1) events_after++;
    end
    if (events_before == 0 || events_after == 0)
      fail($sformatf(
           "no event in the cycle before (%0d) or after (%0d) the session",
           events_before,
           events_after
           ));
    dropped = drop_events(in_span);
    note($sformatf(
         "%0d events in the %0d session cycles, %0d kept",
         dropped,
         in_span.size(),
         u_h.u_evt.log.size()
         ));
    if (dropped < 4 * in_span.size()) fail("too few events presented during the session");

    // the recorder against the model of the events outside the session
    field_tests::rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_FREEZE);
    cycles(4);
    field_tests::rec_check("events around a session");
    u_h.apb_read(REG_REC_LOSS, data);
    if (data !== 32'h0) fail($sformatf("REC_LOSS %08h", data));

    // the engine takes its slice after the session, with no lock
    online_tests::wait_slices(1, 60_000, "slice after the session", took);
    online_tests::onl_stop("after the session");
    online_tests::expect_logs(none, "after the session");
    online_tests::onl_read(ONL_SLICES, data);
    if (data[31:16] != slices[31:16])
      fail($sformatf("ONL_SLICES %08h, %08h before the session", data, slices));
    if (u_h.u_lock.history.size() != 0)
      fail($sformatf("%0d lock requests without a write hit", u_h.u_lock.history.size()));
  endtask

  // A session command refused by a setting, with STATUS, LBIST_STATUS and
  // the registers as they were
  static task refused_setting(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] value,
                              input lbist_settings_t good, input string label);
    lbist_settings_t bad;
    logic [31:0] want[6];
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] words[6];
    apb_txn_t cmd;
    int unsigned rises;
    for (int k = 0; k < 6; k++) words[k] = cnm_ref_lbist_pkg::setting_word(good, k);
    words[offset] = value;
    bad = cnm_ref_lbist_pkg::settings_from_words(words[0], words[1], words[2], words[3], words[4],
                                                 words[5]);
    if (cnm_ref_lbist_pkg::settings_ok(bad))
      fail($sformatf("reference: %s passes the checks", label));
    lb_read(LBIST_STATUS, status);
    lb_write(offset, value);
    clear_flags();
    rises = test_mode_rises;
    command(32'(1) << CTRL_LBIST, cmd);
    cycles(4);
    expect_status(32'h1 << ST_FUNC_READY | 32'h1 << ST_CMD_ERR,
                  32'h1 << ST_BUSY | 32'h1 << ST_FUNC_READY | 32'h1 << ST_CMD_ERR, label);
    expect_irq_status(32'h1 << IRQ_CMD_ERR, label);
    lb_read(LBIST_STATUS, data);
    if (data !== status)
      fail($sformatf("%s: LBIST_STATUS %08h, %08h before", label, data, status));
    expect_words(words, label);
    if (test_mode_rises != rises) fail($sformatf("%s: a session ran", label));
    lb_write(offset, cnm_ref_lbist_pkg::setting_word(good, offset));
  endtask

  // Commands refused around sessions, RUN and fuse programming
  static task test_refusals();
    lbist_settings_t poweron;
    lbist_outcome_t outcome;
    logic [31:0] data;
    logic [31:0] range;
    apb_txn_t cmd;
    apb_txn_t txn;
    int ids[$];
    int unsigned rises;
    int unsigned requests;
    int c0;

    u_h.power_on(1'b0, "power-on");
    poweron = poweron_settings();
    outcome = predict(poweron);
    clear_flags();
    run_session(poweron, outcome, 1'b0, "first session", 1'b0, poweron);

    // settings that fail a check
    refused_setting(LBIST_SEED, 32'h0, poweron, "SEED 0");
    refused_setting(LBIST_SHIFT, 32'h0, poweron, "SHIFT 0");
    refused_setting(LBIST_SHIFT, 32'd1025, poweron, "SHIFT 1025");
    refused_setting(LBIST_PATTERNS, 32'h0, poweron, "PATTERNS 0");
    refused_setting(LBIST_CTRL, cnm_ref_lbist_pkg::setting_word(poweron, 0) & ~32'h0000_0F00,
                    poweron, "DEAD 0");
    refused_setting(LBIST_CTRL, cnm_ref_lbist_pkg::setting_word(poweron, 0) & ~32'h3, poweron,
                    "CAPTURES 0");
    refused_setting(LBIST_CTRL, cnm_ref_lbist_pkg::setting_word(poweron, 0) | 32'h3, poweron,
                    "CAPTURES 3");
    refused_setting(LBIST_CTRL, cnm_ref_lbist_pkg::setting_word(poweron, 0
                    ) & ~32'h00FF_0000 | 32'h0001_0000, poweron, "RST_LEN 1");
    expect_settings(poweron, "after the refused settings");
    expect_results(outcome, 1'b0, "after the refused settings");

    // a session command during a RUN
    ids = '{40};
    u_h.predict_run(ids, ALG_MARCH_CM);
    u_h.apb_write(REG_ALGO, 32'(ALG_MARCH_CM));
    u_h.apb_write(REG_RANGE, 32'h0000_2828);
    clear_flags();
    rises = test_mode_rises;
    command(32'(1) << CTRL_RUN, cmd);
    command(32'(1) << CTRL_LBIST, cmd);
    expect_status(32'h1 << ST_BUSY | 32'h1 << ST_CMD_ERR, 32'h1 << ST_BUSY | 32'h1 << ST_CMD_ERR,
                  "session command during RUN");
    field_tests::wait_status(ST_RUN_DONE, "RUN with a session command");
    expect_results(outcome, 1'b0, "session command during RUN");
    if (test_mode_rises != rises) fail("session command during RUN: a session ran");
    u_h.check_arrays(ids, "RUN with a session command");

    // a session command during fuse programming: a stuck-at leaves a
    // candidate to program
    void'(cnm_fault_pkg::add_stuck_at(52, 77, 12, 1));
    ids = '{52};
    u_h.predict_run(ids, ALG_MARCH_CM);
    clear_flags();
    field_tests::run_command(1'b0, 52, 52, ALG_MARCH_CM, "one bad cell");
    u_h.check_arrays(ids, "one bad cell");
    clear_flags();
    rises = test_mode_rises;
    command(32'(1) << CTRL_FUSE_PROG, cmd);
    command(32'(1) << CTRL_LBIST, cmd);
    u_h.apb_read(REG_STATUS, data);
    if (!data[ST_FUSE_BUSY])
      fail($sformatf(
           "programming ended before the session command was read back, STATUS %08h", data));
    if (!data[ST_CMD_ERR]) fail($sformatf("session command during FUSE_PROG: STATUS %08h", data));
    field_tests::wait_status(ST_FUSE_DONE, "programming with a session command");
    expect_results(outcome, 1'b0, "session command during FUSE_PROG");
    if (test_mode_rises != rises) fail("session command during FUSE_PROG: a session ran");

    // commands during a session: another session, RUN, RELOAD and FUSE_PROG
    u_h.apb_read(REG_RANGE, range);
    clear_flags();
    requests = efuse_requests;
    @(negedge u_h.clk);
    cc_trace_start();
    command(32'(1) << CTRL_LBIST, cmd);
    command(32'(1) << CTRL_LBIST, txn);
    command(32'(1) << CTRL_RUN, txn);
    command(32'(1) << CTRL_RELOAD, txn);
    command(32'(1) << CTRL_FUSE_PROG, txn);
    u_h.apb_read(REG_STATUS, data);
    if (!data[ST_BUSY] || !data[ST_CMD_ERR] || data[ST_FUSE_BUSY] || u_h.func_ready !== 1'b0)
      fail($sformatf("commands during a session: STATUS %08h, func_ready %b", data, u_h.func_ready
           ));
    wait_session_end(0, 100_000, "commands during a session");
    cc_tracing = 1'b0;
    c0 = session_start(0, 1'b0);
    check_session(poweron, outcome.runs, c0, 1'b0, 1'b0, "commands during a session");
    if (c0 >= 0 && txn.end_cycle >= cc_trace[c0].cycle + outcome.runs * lbist_ref::run_cycles(
            poweron
        ))
      fail("the commands did not all fall inside the session");
    expect_results(outcome, 1'b0, "commands during a session");
    expect_status(32'h1 << ST_FUNC_READY | 32'h1 << ST_CMD_ERR,
                  32'hFFFF_FFFF & ~(32'h1 << ST_POWERON_DONE), "commands during a session");
    expect_irq_status(32'h1 << IRQ_CMD_ERR | 32'h1 << IRQ_LBIST_DONE,
                      "commands during a session");
    if (efuse_requests != requests)
      fail($sformatf("%0d eFuse requests during the session", efuse_requests - requests));
    u_h.apb_read(REG_RANGE, data);
    if (data !== range) fail($sformatf("RANGE %08h after the session, %08h before", data, range));

    // LBIST with RUN in one write: the RUN runs, the session is refused
    ids = '{40};
    u_h.predict_run(ids, ALG_MARCH_CM);
    clear_flags();
    rises = test_mode_rises;
    command(32'(1) << CTRL_LBIST | 32'(1) << CTRL_RUN, cmd);
    expect_status(32'h1 << ST_BUSY | 32'h1 << ST_CMD_ERR, 32'h1 << ST_BUSY | 32'h1 << ST_CMD_ERR,
                  "LBIST with RUN");
    field_tests::wait_status(ST_RUN_DONE, "LBIST with RUN");
    if (test_mode_rises != rises) fail("LBIST with RUN: a session ran");
    expect_results(outcome, 1'b0, "LBIST with RUN");
    u_h.check_arrays(ids, "LBIST with RUN");

    // LBIST with FUSE_PROG in one write: the session runs, programming is refused
    clear_flags();
    requests = efuse_requests;
    @(negedge u_h.clk);
    cc_trace_start();
    command(32'(1) << CTRL_LBIST | 32'(1) << CTRL_FUSE_PROG, cmd);
    wait_session_end(0, 100_000, "LBIST with FUSE_PROG");
    cc_tracing = 1'b0;
    check_session(poweron, outcome.runs, session_start(0, 1'b0), 1'b0, 1'b0,
                  "LBIST with FUSE_PROG");
    expect_results(outcome, 1'b0, "LBIST with FUSE_PROG");
    expect_status(32'h1 << ST_FUNC_READY | 32'h1 << ST_CMD_ERR,
                  32'hFFFF_FFFF & ~(32'h1 << ST_POWERON_DONE), "LBIST with FUSE_PROG");
    if (efuse_requests != requests)
      fail($sformatf("LBIST with FUSE_PROG: %0d eFuse requests", efuse_requests - requests));
    u_h.u_cache.random_traffic(seed, 800, '1, 64);
  endtask

  // Power-on with the strap: the session after the fuse load, before the
  // sweep. With stuck_hit the controller model's hit net is held at 1 during
  // the flow, and released before any traffic, because it makes the model
  // read bank 0 whenever the port is free.
  static task poweron_case(input bit strap, input bit stuck_hit, input string label);
    lbist_settings_t poweron;
    lbist_outcome_t outcome;
    int release_index;
    int c0;
    int unsigned rises;
    int unsigned checked;

    poweron = poweron_settings();
    outcome = stuck_hit ? predict(poweron, "hit", 1'b1) : predict(poweron);
    if (stuck_hit && !outcome.fail)
      fail($sformatf("%s: the reference passes the controller with hit stuck at 1", label));
    u_h.lbist_on_reset = strap;
    rises = test_mode_rises;
    @(negedge u_h.clk);
    cc_trace_start();
    if (stuck_hit) force u_h.u_cc_hookup.u_cc.hit = 1'b1;
    u_h.power_on(1'b0, label);
    if (stuck_hit) release u_h.u_cc_hookup.u_cc.hit;
    cc_tracing = 1'b0;

    // o_cc_rst from the first reset edge to RST_LEN cycles after the release
    release_index = -1;
    foreach (cc_trace[i]) begin
      if (i > 0 && cc_trace[i].rst_n === 1'b0 && cc_trace[i-1].rst_n === 1'b0 &&
      (cc_trace[i].rst !== 1'b1 || cc_trace[i].clk_en !== 1'b1 ||
       cc_trace[i].test_mode !== 1'b0 || cc_trace[i].scan_en !== 1'b0 ||
       cc_trace[i].tp_en !== 1'b0)) begin
        fail($sformatf(
             "%s: controller ports %b%b%b%b%b in reset",
             label,
             cc_trace[i].rst,
             cc_trace[i].clk_en,
             cc_trace[i].test_mode,
             cc_trace[i].scan_en,
             cc_trace[i].tp_en
             ));
        break;
      end
    end
    foreach (cc_trace[i])
      if (release_index < 0 && i > 0 && cc_trace[i].rst_n === 1'b1 && cc_trace[i-1].rst_n === 1'b0)
        release_index = i;
    if (release_index < 0 || release_index + poweron.rst_len >= cc_trace.size()) begin
      fail($sformatf("%s: no reset release in the trace", label));
      return;
    end
    for (int j = 0; j <= poweron.rst_len; j++)
      if (cc_trace[release_index+j].rst !== (j < poweron.rst_len))
        fail($sformatf(
             "%s: o_cc_rst %b in cycle %0d after the reset",
             label,
             cc_trace[release_index+j].rst,
             j
             ));
    if (cc_trace[release_index].scan_in !== '0)
      fail($sformatf(
           "%s: o_cc_scan_in %08h after the reset", label, cc_trace[release_index].scan_in));

    if (!strap) begin
      if (test_mode_rises != rises) fail($sformatf("%s: a session ran", label));
      for (int k = int'(LBIST_SIG1); k <= int'(LBIST_STATUS); k++) begin
        logic [31:0] data;
        lb_read(UNIT_REG_W'(k), data);
        if (data !== 32'h0)
          fail($sformatf("%s: LBIST register %0d reads %08h without a session", label, k, data));
      end
      expect_irq_status(32'h1 << IRQ_POWERON_DONE, label);
    end else begin
      c0 = session_start(release_index, 1'b1);
      check_session(poweron, outcome.runs, c0, 1'b1, 1'b0, label);
      if (c0 >= 0 && c0 <= release_index + poweron.rst_len)
        fail($sformatf(
             "%s: the session started %0d cycles after the reset", label, c0 - release_index));
      if (c0 >= 0)
        note($sformatf(
             "%s: cycle 0 of the session %0d cycles after the reset", label, c0 - release_index));
      expect_results(outcome, 1'b1, label);
      expect_irq_status(32'h1 << IRQ_POWERON_DONE | 32'h1 << IRQ_LBIST_DONE, label);
    end
    check_scan_in(label);
    expect_settings(poweron, label);
    expect_status(32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE, 32'hFFFF_FFFF, label);

    // every word reads 0 after the sweep
    checked = u_h.reads_checked;
    u_h.u_cache.random_traffic(seed, 600, '1, 64);
    if (u_h.reads_checked < checked + 100)
      fail($sformatf("%s: only %0d reads judged", label, u_h.reads_checked - checked));
  endtask

  static task test_poweron();
    poweron_case(1'b1, 1'b0, "power-on with the session");
    poweron_case(1'b1, 1'b1, "power-on with a stuck-at in the controller");
    poweron_case(1'b0, 1'b0, "power-on without the strap");
  endtask

endclass
