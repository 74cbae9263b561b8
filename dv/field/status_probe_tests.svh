// STATUS and the results of a command, read in every cycle around its end

// o_irq and o_func_ready in every cycle of a probe
typedef struct packed {
  longint unsigned cycle;
  logic irq;
  logic func_ready;
} probe_sample_t;

bit probe_tracing = 1'b0;
probe_sample_t probe_trace[$];

function automatic void probe_trace_start();
  probe_trace.delete();
  probe_tracing = 1'b1;
endfunction

function automatic void probe_trace_push(input probe_sample_t sample);
  probe_trace.push_back(sample);
endfunction

always @(posedge u_h.clk) if (probe_tracing) probe_trace_push('{u_h.cycle, u_h.irq, u_h.func_ready});

// A chain net stuck at 1 between the data and tag segments of bank 3, so
// that the chain check at the end of a RUN fails
task automatic chain_stick(input bit stuck);
`ifndef CNM_NETLIST
  if (stuck) force u_h.u_dut.u_core.chain_tag_in[3] = 1'b1;
  else release u_h.u_dut.u_core.chain_tag_in[3];
`endif
endtask

class probe_tests;

  localparam int OFFSETS = 5;
  localparam int LBIST_OFFSETS = 12;
  localparam longint unsigned POLL_LIMIT = 400_000;
  localparam longint unsigned READY_LIMIT = 100_000;
  localparam int SETTLE = 200;

  // Tag arrays 0 and 1 of bank 0 share one session. The first cannot be
  // repaired and the second needs one spare row, which becomes the only fuse
  // candidate. Tag array 0 of bank 6 sits behind the stuck chain net.
  localparam int UNREP_ID = 128;
  localparam int REPAIR_ID = 129;
  localparam int CHAIN_ID = 152;

  // Slots 0 to 117 hold bad records and the ten free slots cannot take a
  // seal, so each programming fails its record twice until none is left
  localparam int FIRST_FREE = 118;

  localparam logic [REG_ADDR_W-1:0] LBIST_STATUS_ADDR = REG_LBIST_BASE + REG_ADDR_W'(LBIST_STATUS);

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  static function logic [31:0] bit_of(input int index);
    return 32'(1) << index;
  endfunction

  static task read_txn(input logic [REG_ADDR_W-1:0] addr, output apb_txn_t txn);
    u_h.u_apb.transfer(1'b0, {addr, 2'b00}, 32'h0, 4'h0, 3'b001, txn);
    if (txn.err !== 1'b0 || $isunknown(txn.rdata))
      fail($sformatf("read of 0x%03h: pslverr %b data %h", addr, txn.err, txn.rdata));
  endtask

  static task write_txn(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                        output apb_txn_t txn);
    u_h.u_apb.transfer(1'b1, {addr, 2'b00}, data, 4'hF, 3'b001, txn);
    if (txn.err !== 1'b0) fail($sformatf("write of 0x%03h: pslverr %b", addr, txn.err));
  endtask

  static function string window(input apb_txn_t txn, input longint unsigned origin);
    return $sformatf("cycles %0d to %0d", longint'(txn.start_cycle) - longint'(origin),
                     longint'(txn.end_cycle) - longint'(origin));
  endfunction

  // Trace
  static function int trace_index(input longint unsigned cycle);
    if (probe_trace.size() == 0 || cycle < probe_trace[0].cycle) return -1;
    if (cycle - probe_trace[0].cycle >= probe_trace.size()) return -1;
    return int'(cycle - probe_trace[0].cycle);
  endfunction

  // FUNC_READY rises one cycle before o_func_ready and falls with it, and a
  // read samples STATUS before its last cycle, so the bit a read returns must
  // be the port's value in some cycle of its transfer
  static function bit ready_seen(input apb_txn_t txn, input logic value);
    int i;
    for (longint unsigned c = txn.start_cycle; c <= txn.end_cycle; c++) begin
      i = trace_index(c);
      if (i >= 0 && probe_trace[i].func_ready === value) return 1;
    end
    return 0;
  endfunction

  // First traced cycle from `from` on with the line at `value`, -1 if none
  static function longint first_cycle(input longint unsigned from, input bit irq,
                                      input logic value);
    for (int i = 0; i < probe_trace.size(); i++) begin
      if (probe_trace[i].cycle < from) continue;
      if (irq && probe_trace[i].irq === value) return longint'(probe_trace[i].cycle);
      if (!irq && probe_trace[i].func_ready === value) return longint'(probe_trace[i].cycle);
    end
    return -1;
  endfunction

  // Back-to-back STATUS reads, the first `offset` cycles after the call,
  // until `busy_bit` reads 0
  static task poll(input int busy_bit, input int offset, input longint unsigned limit,
                   output apb_txn_t reads[$]);
    apb_txn_t txn;
    longint unsigned start;
    reads.delete();
    cycles(offset);
    start = u_h.cycle;
    do begin
      read_txn(REG_STATUS, txn);
      reads.push_back(txn);
    end while (txn.rdata[busy_bit] !== 1'b0 && u_h.cycle - start < limit);
  endtask

  // Every read before the last shows the work in progress (`want_busy` under
  // `care_busy`) and the last shows it ended (`want_end` under `care_end`).
  // With the end's interrupt alone enabled, o_irq is high by the cycle after
  // the last read, and no read that starts once it is high shows the work
  // in progress. FUNC_READY matches the port in some cycle of every read.
  static function void check_reads(input apb_txn_t reads[$], input longint unsigned origin,
                                   input int busy_bit, input logic [31:0] want_busy,
                                   input logic [31:0] care_busy, input logic [31:0] want_end,
                                   input logic [31:0] care_end, input string label);
    apb_txn_t last;
    longint rise;
    int wrong;
    if (reads.size() == 0) return;
    last = reads[reads.size()-1];
    if (last.rdata[busy_bit] !== 1'b0) begin
      fail($sformatf("%s: bit %0d still set after %0d STATUS reads", label, busy_bit, reads.size()));
      return;
    end
    wrong = 0;
    for (int i = 0; i + 1 < reads.size(); i++)
      if (((reads[i].rdata ^ want_busy) & care_busy) != '0) begin
        wrong++;
        if (wrong <= 3)
          fail($sformatf("%s: STATUS %08h in %s while in progress, expected %08h under %08h", label,
                         reads[i].rdata, window(reads[i], origin), want_busy, care_busy));
      end
    if (((last.rdata ^ want_end) & care_end) != '0)
      fail($sformatf("%s: first STATUS read with bit %0d clear is %08h (%s), expected %08h under %08h",
                     label, busy_bit, last.rdata, window(last, origin), want_end, care_end));
    foreach (reads[i])
      if (!ready_seen(reads[i], reads[i].rdata[ST_FUNC_READY])) begin
        fail($sformatf("%s: STATUS %08h in %s, o_func_ready never %b there", label, reads[i].rdata,
                       window(reads[i], origin), reads[i].rdata[ST_FUNC_READY]));
        break;
      end

    rise = first_cycle(reads[0].start_cycle, 1'b1, 1'b1);
    if (rise < 0 || rise > longint'(last.end_cycle) + 1)
      fail($sformatf("%s: o_irq not high by cycle %0d, the cycle after the first read that shows the end",
                     label, longint'(last.end_cycle) + 1 - longint'(origin)));
    for (int i = 0; i + 1 < reads.size(); i++)
      if (rise >= 0 && longint'(reads[i].start_cycle) >= rise) begin
        fail($sformatf("%s: STATUS %08h in %s, after o_irq rose in cycle %0d", label,
                       reads[i].rdata, window(reads[i], origin), rise - longint'(origin)));
        break;
      end
    note($sformatf("%s: %0d STATUS reads, the last in %s, o_irq from cycle %0d", label,
                   reads.size(), window(last, origin), rise - longint'(origin)));
  endfunction

  static task clear_flags(input int enable);
    u_h.apb_write(REG_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_IRQ_ENABLE, bit_of(enable));
  endtask

  static task expect_read(input apb_txn_t txn, input logic [31:0] want, input string what,
                          input string label);
    if (txn.rdata !== want)
      fail($sformatf("%s: %s reads %08h right after the end, expected %08h", label, what,
                     txn.rdata, want));
  endtask

  // Power-on flow without BIST
  static task poweron_probe(input int offset, input string label);
    apb_txn_t reads[$];
    apb_txn_t txn;
    apb_txn_t poweron_txn;
    apb_txn_t irq_txn;
    apb_txn_t later;
    longint unsigned release_at;
    longint rise;
    logic [31:0] want;

    @(negedge u_h.clk);
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = 1'b0;
    cycles(u_h.RESET_CYCLES);
    u_h.srv_bist = 1'b0;
    u_h.serve(u_h.SRV_PREDICT);
    @(negedge u_h.clk);
    probe_trace_start();
    u_h.rst_n = 1'b1;
    release_at = u_h.cycle;
    u_h.release_cycle = release_at;

    write_txn(REG_IRQ_ENABLE, bit_of(IRQ_POWERON_DONE), txn);
    poll(ST_BUSY, offset, POLL_LIMIT, reads);
    read_txn(REG_POWERON, poweron_txn);
    read_txn(REG_IRQ_STATUS, irq_txn);
    u_h.wait_ready(label);
    cycles(4);
    probe_tracing = 1'b0;

    check_reads(reads, release_at, ST_BUSY, bit_of(ST_BUSY), ~bit_of(ST_FUNC_READY),
                bit_of(ST_POWERON_DONE), ~bit_of(ST_FUNC_READY), label);
    expect_read(irq_txn, bit_of(IRQ_POWERON_DONE), "IRQ_STATUS", label);

    // POWERON is c - 1, with c the cycle in which o_func_ready rises
    rise = first_cycle(release_at, 1'b0, 1'b1);
    if (rise < 0) begin
      fail($sformatf("%s: o_func_ready never rose", label));
      return;
    end
    want = 32'(rise - longint'(release_at) - 1);
    expect_read(poweron_txn, want, "POWERON", label);
    read_txn(REG_POWERON, later);
    if (later.rdata !== want) fail($sformatf("%s: POWERON %0d later, expected %0d", label, later.rdata, want));
    read_txn(REG_STATUS, later);
    if (later.rdata !== (bit_of(ST_POWERON_DONE) | bit_of(ST_FUNC_READY)))
      fail($sformatf("%s: STATUS %08h after o_func_ready rose", label, later.rdata));
  endtask

  // Logic BIST session by register write, STATUS and LBIST_STATUS read in
  // turn. Both BUSY bits fall and the results are set in cycle
  // R x T_run + RST_LEN + 1 of the session, and LBIST_DONE in the same cycle.
  static task lbist_probe(input lbist_settings_t s, input lbist_outcome_t outcome,
                          input int offset, input string label);
    apb_txn_t cmd;
    apb_txn_t txn;
    apb_txn_t reads[$];
    apb_txn_t sig1;
    apb_txn_t sig2;
    apb_txn_t irq_txn;
    logic [31:0] final_word;
    logic [31:0] busy_word;
    longint c0;
    longint done_at;
    longint rise;
    bit status_done;
    bit lbist_done;
    bit done;
    bit seen_done;
    int n;

    lbist_tests::write_settings(s);
    clear_flags(IRQ_LBIST_DONE);
    probe_trace_start();
    write_txn(REG_CTRL, bit_of(CTRL_LBIST), cmd);
    cycles(offset);
    status_done = 1'b0;
    lbist_done = 1'b0;
    n = 0;
    do begin
      read_txn((n % 2 == 0) ? REG_STATUS : LBIST_STATUS_ADDR, txn);
      reads.push_back(txn);
      if (n % 2 == 0 && txn.rdata[ST_BUSY] === 1'b0) status_done = 1'b1;
      if (n % 2 == 1 && txn.rdata[LBIST_ST_BUSY] === 1'b0) lbist_done = 1'b1;
      n++;
    end while (!(status_done && lbist_done) && n < 100_000);
    read_txn(REG_LBIST_BASE + REG_ADDR_W'(LBIST_SIG1), sig1);
    read_txn(REG_LBIST_BASE + REG_ADDR_W'(LBIST_SIG2), sig2);
    read_txn(REG_IRQ_STATUS, irq_txn);
    while (u_h.func_ready !== 1'b1 && u_h.cycle - cmd.end_cycle < READY_LIMIT) @(posedge u_h.clk);
    cycles(4);
    probe_tracing = 1'b0;

    c0 = first_cycle(cmd.start_cycle, 1'b0, 1'b0);
    if (c0 < 0) begin
      fail($sformatf("%s: o_func_ready never fell", label));
      return;
    end
    done_at = c0 + longint'(outcome.runs * lbist_ref::run_cycles(s)) + longint'(s.rst_len) + 1;

    // the ports, cycle by cycle
    for (int i = trace_index(cmd.end_cycle); i >= 0 && i < probe_trace.size(); i++) begin
      longint cycle;
      cycle = longint'(probe_trace[i].cycle);
      if (probe_trace[i].irq !== (cycle >= done_at)) begin
        fail($sformatf("%s: o_irq %b in session cycle %0d, results set in cycle %0d", label,
                       probe_trace[i].irq, cycle - c0, done_at - c0));
        break;
      end
      if (cycle >= c0 && probe_trace[i].func_ready !== (cycle > done_at)) begin
        fail($sformatf("%s: o_func_ready %b in session cycle %0d, expected to rise in cycle %0d",
                       label, probe_trace[i].func_ready, cycle - c0, done_at + 1 - c0));
        break;
      end
    end

    // Each read against the cycles of its transfer. One that spans the end
    // may show either side, but never a mix, and no read shows the session
    // running after one has shown it ended.
    final_word = cnm_ref_lbist_pkg::status_word(outcome, 1'b0);
    busy_word = bit_of(LBIST_ST_BUSY);
    seen_done = 1'b0;
    foreach (reads[i]) begin
      bit early;
      bit late;
      logic [31:0] status_want;
      early = longint'(reads[i].end_cycle) < done_at;
      late = longint'(reads[i].start_cycle) >= done_at;
      if (i % 2 == 0) begin
        done = reads[i].rdata[ST_BUSY] === 1'b0;
        status_want = bit_of(ST_POWERON_DONE) | (done ? 32'h0 : bit_of(ST_BUSY));
        if ((early && done) || (late && !done) ||
            (reads[i].rdata & ~bit_of(ST_FUNC_READY)) !== status_want)
          fail($sformatf("%s: STATUS %08h in session %s, results set in cycle %0d", label,
                         reads[i].rdata, window(reads[i], c0), done_at - c0));
        if (!ready_seen(reads[i], reads[i].rdata[ST_FUNC_READY]))
          fail($sformatf("%s: STATUS %08h in session %s, o_func_ready never %b there", label,
                         reads[i].rdata, window(reads[i], c0), reads[i].rdata[ST_FUNC_READY]));
      end else begin
        done = reads[i].rdata !== busy_word;
        if ((early && reads[i].rdata !== busy_word) || (late && reads[i].rdata !== final_word) ||
            (reads[i].rdata !== busy_word && reads[i].rdata !== final_word))
          fail($sformatf("%s: LBIST_STATUS %08h in session %s, expected %08h before cycle %0d and %08h from it",
                         label, reads[i].rdata, window(reads[i], c0), busy_word, done_at - c0,
                         final_word));
      end
      if (seen_done && !done)
        fail($sformatf("%s: read %0d in session %s shows the session running after an earlier read showed it ended",
                       label, i, window(reads[i], c0)));
      seen_done |= done;
    end
    expect_read(sig1, outcome.sig1, "SIG1", label);
    expect_read(sig2, outcome.sig2, "SIG2", label);
    expect_read(irq_txn, bit_of(IRQ_LBIST_DONE), "IRQ_STATUS", label);
    foreach (reads[i])
      if (longint'(reads[i].start_cycle) < done_at && longint'(reads[i].end_cycle) >= done_at) begin
        string name;
        name = (i % 2 == 0) ? "STATUS" : "LBIST_STATUS";
        note($sformatf("%s: %s read in session %s spans the end in cycle %0d", label, name,
                       window(reads[i], c0), done_at - c0));
      end
  endtask

  // RUN over RANGE first to last, with the chain check failing when the net
  // is stuck. RESULT of `sel` is read right after BUSY reads 0.
  static task run_probe(input int first, input int last, input int alg, input int sel,
                        input bit stuck, input int offset, input string label);
    int ids[$];
    apb_txn_t cmd;
    apb_txn_t reads[$];
    apb_txn_t result_txn;
    apb_txn_t irq_txn;
    apb_txn_t later;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    logic [31:0] want;
    logic [31:0] care_busy;
    logic [31:0] irq_want;
    bit unrepairable;

    for (int id = first; id <= last; id++) ids.push_back(id);
    u_h.apb_write(REG_ALGO, 32'(alg));
    u_h.apb_write(REG_BGSEL, 32'h1);
    u_h.apb_write(REG_RANGE, 32'(last << 8 | first));
    u_h.apb_write(REG_SEL, 32'(sel));
    u_h.predict_run(ids, alg);
    unrepairable = 1'b0;
    foreach (ids[i]) unrepairable |= kept_unrepairable(ids[i]);
    if (sel == UNREP_ID && !kept_unrepairable(UNREP_ID))
      fail("model: the unrepairable array has a repair");

    clear_flags(IRQ_RUN_DONE);
    chain_stick(stuck);
    probe_trace_start();
    write_txn(REG_CTRL, bit_of(CTRL_RUN), cmd);
    poll(ST_BUSY, offset, POLL_LIMIT, reads);
    read_txn(REG_RESULT, result_txn);
    read_txn(REG_IRQ_STATUS, irq_txn);
    cycles(SETTLE);
    if (!stuck)
      while (u_h.func_ready !== 1'b1 && u_h.cycle - cmd.end_cycle < POLL_LIMIT) @(posedge u_h.clk);
    cycles(4);
    probe_tracing = 1'b0;

    // Sticky bits other than RUN_DONE may rise before the end, because the
    // analysis finds an unrepairable array and the chain check fails before
    // the RUN has ended
    want = bit_of(ST_RUN_DONE) | bit_of(ST_POWERON_DONE);
    if (unrepairable) want |= bit_of(ST_UNREPAIRABLE);
    if (in_use_unrepairable()) want |= bit_of(ST_IN_USE_UNREP);
    if (stuck) want |= bit_of(ST_CHAIN_ERR);
    care_busy = bit_of(ST_BUSY) | bit_of(ST_RUN_DONE) | bit_of(ST_POWERON_DONE) |
        bit_of(ST_FUSE_BUSY) | bit_of(ST_FUSE_DONE) | bit_of(ST_CMD_ERR);
    check_reads(reads, cmd.start_cycle, ST_BUSY, bit_of(ST_BUSY) | bit_of(ST_POWERON_DONE),
                care_busy, want, ~(bit_of(ST_FUNC_READY) | bit_of(ST_TRANSIENT)), label);
    irq_want = bit_of(IRQ_RUN_DONE);
    if (unrepairable) irq_want |= bit_of(IRQ_UNREPAIRABLE);
    if (stuck) irq_want |= bit_of(IRQ_CHAIN_ERR);
    expect_read(irq_txn, irq_want, "IRQ_STATUS", label);

    // A failed chain check keeps the ports down
    if (stuck) begin
      if (reads[reads.size()-1].rdata[ST_FUNC_READY] !== 1'b0 ||
          first_cycle(reads[reads.size()-1].start_cycle, 1'b0, 1'b1) >= 0)
        fail($sformatf("%s: o_func_ready rose after a failed chain check", label));
    end

    // The entries as they stay, judged by the model, and the read right
    // after the end against them. STATUS keeps every bit it showed then.
    read_txn(REG_STATUS, later);
    if (((later.rdata ^ reads[reads.size()-1].rdata) & ~bit_of(ST_FUNC_READY)) != '0)
      fail($sformatf("%s: STATUS %08h later, %08h right after the end", label, later.rdata,
                     reads[reads.size()-1].rdata));
    u_h.check_arrays(ids, label);
    u_h.read_entries(ids, results, images);
    if (results[sel] !== result_t'(result_txn.rdata))
      fail($sformatf("%s: RESULT of array %0d reads %08h right after the end and %08h later",
                     label, sel, result_txn.rdata, results[sel]));
  endtask

  // RUN whose chain check fails, then a RELOAD with the net mended
  static task chain_probe(input int offset, input string label);
    logic [31:0] data;
    longint unsigned start;
    run_probe(CHAIN_ID, CHAIN_ID, ALG_INIT, CHAIN_ID, 1'b1, offset, label);
    chain_stick(1'b0);
    u_h.apb_write(REG_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_CTRL, bit_of(CTRL_RELOAD));
    start = u_h.cycle;
    do begin
      cycles(200);
      u_h.apb_read(REG_STATUS, data);
    end while (!data[ST_RUN_DONE] && u_h.cycle - start < POLL_LIMIT);
    cycles(SETTLE);
    u_h.apb_read(REG_STATUS, data);
    if (!data[ST_RUN_DONE] || data[ST_CHAIN_ERR] || !data[ST_FUNC_READY] || u_h.func_ready !== 1'b1)
      fail($sformatf("%s: STATUS %08h after the RELOAD with the net mended", label, data));
  endtask

  // FUSE_PROG with one candidate record: two failed slots while two are
  // free, FUSE_FULL once none is. The image entry keeps its candidate.
  static task fuse_probe(input int offset, input img_entry_t image, inout int used, inout int bad,
                         input string label);
    apb_txn_t cmd;
    apb_txn_t reads[$];
    apb_txn_t fuse_txn;
    apb_txn_t irq_txn;
    apb_txn_t image_lo;
    apb_txn_t image_hi;
    apb_txn_t later;
    logic [31:0] want;
    logic [31:0] care_busy;
    logic [31:0] slot;
    bit full;

    full = used + 2 > NUM_FUSE_RECORDS;
    u_h.apb_write(REG_SEL, 32'(REPAIR_ID));
    clear_flags(IRQ_FUSE_DONE);
    probe_trace_start();
    write_txn(REG_CTRL, bit_of(CTRL_FUSE_PROG), cmd);
    poll(ST_FUSE_BUSY, offset, POLL_LIMIT, reads);
    read_txn(REG_FUSE, fuse_txn);
    read_txn(REG_IRQ_STATUS, irq_txn);
    read_txn(REG_IMAGE_LO, image_lo);
    read_txn(REG_IMAGE_HI, image_hi);
    cycles(4);
    probe_tracing = 1'b0;

    if (!full) begin
      used += 2;
      bad += 2;
    end
    want = bit_of(ST_FUSE_DONE) | bit_of(ST_POWERON_DONE) |
        (full ? bit_of(ST_FUSE_FULL) : bit_of(ST_FUSE_ERR));
    care_busy = bit_of(ST_BUSY) | bit_of(ST_RUN_DONE) | bit_of(ST_POWERON_DONE) |
        bit_of(ST_FUSE_BUSY) | bit_of(ST_FUSE_DONE) | bit_of(ST_CMD_ERR);
    check_reads(reads, cmd.start_cycle, ST_FUSE_BUSY, bit_of(ST_FUSE_BUSY) | bit_of(ST_POWERON_DONE),
                care_busy, want, ~bit_of(ST_FUNC_READY), label);
    expect_read(fuse_txn, 32'(bad << 8 | used), "FUSE", label);
    expect_read(irq_txn, bit_of(IRQ_FUSE_DONE) | (full ? 32'h0 : bit_of(IRQ_FUSE_ERR)),
                "IRQ_STATUS", label);
    if ({image_hi.rdata, image_lo.rdata} !== 64'(image))
      fail($sformatf("%s: image of array %0d reads %08h%08h right after the end, expected %016h",
                     label, REPAIR_ID, image_hi.rdata, image_lo.rdata, image));

    read_txn(REG_STATUS, later);
    if (((later.rdata ^ reads[reads.size()-1].rdata) & ~bit_of(ST_FUNC_READY)) != '0)
      fail($sformatf("%s: STATUS %08h later, %08h right after the end", label, later.rdata,
                     reads[reads.size()-1].rdata));
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) begin
      slot = u_h.u_efuse.peek(7'(s));
      if ((s < used) != (slot != '0) || (s >= FIRST_FREE && slot[31]))
        fail($sformatf("%s: fuse slot %0d holds %08h with %0d slots used", label, s, slot, used));
    end
  endtask

  static task test(input bit full);
    lbist_settings_t pass;
    lbist_settings_t hard;
    lbist_outcome_t pass_outcome;
    lbist_outcome_t hard_outcome;
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    logic [31:0] recs[NUM_FUSE_RECORDS];
    logic [31:0] data;
    int ids[$];
    int used;
    int bad;

    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    for (int s = 0; s < FIRST_FREE; s++) u_h.u_efuse.preset(7'(s), 32'h0000_0100 | 32'(s));
    for (int s = FIRST_FREE; s < NUM_FUSE_RECORDS; s++) u_h.u_efuse.set_stuck_low_bit(7'(s), 5'd31);
    used = FIRST_FREE;
    bad = FIRST_FREE;

    // power-on flow
    if (full) for (int k = 0; k < OFFSETS; k++) poweron_probe(k, $sformatf("power-on, offset %0d", k));
    else poweron_probe(int'(seed % OFFSETS), $sformatf("power-on, offset %0d", seed % OFFSETS));
    u_h.apb_read(REG_FUSE, data);
    if (data !== 32'(bad << 8 | used)) fail($sformatf("FUSE %08h after the power-on", data));

    // logic BIST, passing and a hard fail with its second run
    pass.seed = 32'h6A09_E667 ^ seed;
    pass.shift = 38;
    pass.patterns = 2;
    pass.div = 1;
    pass.dead = 1;
    pass.captures = 1;
    pass.rst_len = 2;
    pass.tp_en = 1'b1;
    pass.repeat_run = 1'b1;
    pass.mask = 32'hC000_0000;
    pass.expect_sig = '0;
    pass.expect_sig = lbist_tests::signature(pass);
    pass_outcome = lbist_tests::predict(pass);
    hard = pass;
    hard.captures = 2;
    hard.rst_len = 3;
    hard.expect_sig = lbist_tests::signature(hard) ^ 32'h0000_0100;
    hard_outcome = lbist_tests::predict(hard);
    if (!pass_outcome.pass || !hard_outcome.hard || hard_outcome.runs != 2)
      fail("model: the sessions are not a pass and a hard fail with two runs");
    for (int k = 0; k < LBIST_OFFSETS; k++) begin
      lbist_probe(pass, pass_outcome, k, $sformatf("passing session, offset %0d", k));
      lbist_probe(hard, hard_outcome, k, $sformatf("hard fail, offset %0d", k));
    end

    // six rows with two bad cells each, and one bad cell
    for (int r = 0; r < 6; r++) begin
      void'(cnm_fault_pkg::add_stuck_at(UNREP_ID, 10 + 20 * r, 3 + 7 * r, 1'b1));
      void'(cnm_fault_pkg::add_stuck_at(UNREP_ID, 10 + 20 * r, 60 + 5 * r, 1'b0));
    end
    void'(cnm_fault_pkg::add_stuck_at(REPAIR_ID, 20, 7, 1'b1));

    // RUN with an unrepairable array. CI breaks the chain in the same RUN.
    if (full) begin
      for (int k = 0; k < OFFSETS; k++)
        run_probe(UNREP_ID, REPAIR_ID, ALG_MATS_PLUS, UNREP_ID, 1'b0, k,
                  $sformatf("unrepairable RUN, offset %0d", k));
      for (int k = 0; k < OFFSETS; k++) chain_probe(k, $sformatf("chain check RUN, offset %0d", k));
    end else begin
      run_probe(UNREP_ID, REPAIR_ID, ALG_MATS_PLUS, UNREP_ID, 1'b1, int'((seed + 1) % OFFSETS),
                $sformatf("unrepairable RUN with the chain check failing, offset %0d",
                          (seed + 1) % OFFSETS));
    end

    // fuse programming: the candidate fails in two slots at a time, then
    // finds none
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) images[id] = img_start[id];
    ids = '{UNREP_ID, REPAIR_ID};
    u_h.read_entries(ids, results, images);
    if (program_records(images, recs) != 1)
      fail($sformatf("model: %0d fuse records expected, not one", program_records(images, recs)));
    for (int k = 0; k < 2 * OFFSETS; k++) begin
      string name;
      name = (used + 2 > NUM_FUSE_RECORDS) ? "FUSE_FULL" : "FUSE_ERR";
      fuse_probe(k % OFFSETS, images[REPAIR_ID], used, bad,
                 $sformatf("%s, offset %0d", name, k % OFFSETS));
    end
    chain_stick(1'b0);
  endtask

endclass
