// Fail capture for the 32 lanes of a session. Compare slot k of bank b drives
// lane b*4 + k for every array type, the reports are registered, and the
// engine's row is delayed to meet them. Each lane filters its reports
// (excluded column, unrepairable, repeats at one address), finds a
// must-repair column on its own, and keeps a two-entry queue. A round-robin
// picker chooses the next lane one cycle ahead, from the entries that
// outlast the current pop, and that lane pops in the following cycle. The
// queues drain into the analysis at one event per cycle.
module cnm_fail_lanes
  import cnm_pkg::*;
  import cnm_ra_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  arr_type_e                                     i_type,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the row and the kind of operation are needed
    input  test_op_t                                      i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          i_elem_start,
    input  logic                                          i_run_start,
    input  fail_rpt_t [NUM_BANKS-1:0][SLOTS_PER_BANK-1:0] i_bank_rpt,
    output logic                                          o_hold,
    output logic                                          o_idle,
    output logic      [NUM_LANES-1:0]                     o_overflow,
    output logic      [NUM_LANES-1:0][               7:0] o_fail_count,
    output logic      [NUM_LANES-1:0]                     o_spio_seen,
    output lane_evt_t                                     o_evt,
    input  lane_ctl_t                                     i_ctl
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned OCC_W = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned DELAY = LANE_LATENCY;
  localparam logic [7:0] FAIL_COUNT_MAX = 8'hFF;

  typedef struct packed {
    logic [PHYS_ADDR_W-1:0] row;
    fail_rpt_t rpt;
  } entry_t;

  // Spare I/O column and first spare row of the session type. They are
  // decoded before the register, because the decode fanned out to every lane
  // ahead of the filters and the queue count. The type is set long before
  // the first report.
  logic [COL_W-1:0] spio_r;
  logic [PHYS_ADDR_W-1:0] base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spio_r <= spio_col(ARR_DAT);
      base_r <= spare_base(ARR_DAT);
    end else begin
      spio_r <= spio_col(i_type);
      base_r <= spare_base(i_type);
    end
  end

  // Slot to lane mapping
  fail_rpt_t [NUM_LANES-1:0] rpt_nxt;
  fail_rpt_t [NUM_LANES-1:0] rpt_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < SLOTS_PER_BANK; k++) begin
        rpt_nxt[b*SLOTS_PER_BANK+k] = i_bank_rpt[b][k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_r <= '0;
    end else begin
      rpt_r <= rpt_nxt;
    end
  end

  // Row delay line, aligned with rpt_r at its last stage
  logic [DELAY-1:0] dly_valid_r;
  logic [DELAY-1:0] dly_start_r;
  logic [DELAY-1:0][PHYS_ADDR_W-1:0] dly_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_valid_r <= '0;
      dly_start_r <= '0;
    end else begin
      dly_valid_r <= {dly_valid_r[DELAY-2:0], i_op.valid & ~i_op.write & i_op.cmp};
      dly_start_r <= {dly_start_r[DELAY-2:0], i_elem_start};
    end
  end

  always_ff @(posedge i_clk) begin
    dly_row_r <= {dly_row_r[DELAY-2:0], i_op.addr};
  end

  logic [PHYS_ADDR_W-1:0] rpt_row;
  logic rpt_elem_start;
  logic [COL_W-1:0] spio;
  logic [PHYS_ADDR_W-1:0] base;

  assign rpt_row = dly_row_r[DELAY-1];
  assign rpt_elem_start = dly_start_r[DELAY-1];
  assign spio = spio_r;
  assign base = base_r;

  // Address of the previous compared read. An element visits each address
  // once, with all its operations in a row, so the lanes keep one bit each
  // for what they did at the current address instead of its row.
  logic [PHYS_ADDR_W-1:0] prev_row_r;
  logic rpt_read;
  logic same_addr;

  assign rpt_read  = dly_valid_r[DELAY-1];
  assign same_addr = rpt_row == prev_row_r;

  always_ff @(posedge i_clk) begin
    if (rpt_read) prev_row_r <= rpt_row;
  end

  // Lane state
  logic [NUM_LANES-1:0][OCC_W-1:0] occ_r, occ_nxt;
  entry_t [NUM_LANES-1:0][QUEUE_DEPTH-1:0] queue_r, queue_nxt;
  logic [NUM_LANES-1:0] pushed_here_r, pushed_here_nxt;
  logic [NUM_LANES-1:0] excl_valid_r, excl_valid_nxt;
  logic [NUM_LANES-1:0][COL_W-1:0] excl_col_r, excl_col_nxt;
  logic [NUM_LANES-1:0] unrep_r, unrep_nxt;
  logic [NUM_LANES-1:0][COUNT_W-1:0] count_r, count_nxt;
  logic [NUM_LANES-1:0][COL_W-1:0] count_col_r, count_col_nxt;
  logic [NUM_LANES-1:0] counted_here_r, counted_here_nxt;
  logic [NUM_LANES-1:0] col_pend_r, col_pend_nxt;
  logic [NUM_LANES-1:0] col_conflict_r, col_conflict_nxt;
  logic [NUM_LANES-1:0][COL_W-1:0] col_pend_col_r, col_pend_col_nxt;
  logic [NUM_LANES-1:0] drop_valid_r, drop_valid_nxt;
  logic [NUM_LANES-1:0][COL_W-1:0] drop_col_r, drop_col_nxt;
  logic [NUM_LANES-1:0] overflow_r, overflow_nxt;
  logic [NUM_LANES-1:0][7:0] fail_count_r, fail_count_nxt;
  logic [NUM_LANES-1:0] spio_seen_r, spio_seen_nxt;

  // Picker
  logic [NUM_LANES-1:0] request;
  logic [NUM_LANES-1:0] pending;
  logic [NUM_LANES-1:0] pick;
  logic pick_any;
  logic [NUM_LANES-1:0] rr_mask_r, rr_mask_nxt;
  logic [NUM_LANES-1:0] grant_r;
  logic [LANE_W-1:0] grant_lane;
  logic grant_any;
  lane_evt_t evt_nxt;
  lane_evt_t evt_r;

  // Entries left after this cycle's pop, not counting this cycle's arrivals.
  // A lane whose only entry pops now is left out, so the next pick goes to
  // another lane and no cycle is lost.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      request[l] = (occ_r[l] != '0) | col_pend_r[l];
      if (grant_r[l]) begin
        pending[l] = col_pend_r[l] ? (occ_r[l] != '0) : (occ_r[l] > OCC_W'(1));
      end else begin
        pending[l] = request[l];
      end
    end
  end

  // Round-robin: lowest pending lane above the last pick, else the lowest.
  // The lowest set bit is isolated with x & ~(x - 1), and the same
  // difference gives the mask for the next pick. Both candidates are built
  // side by side and chosen at the end, so the wide OR that decides between
  // them is off the borrow chains. The mask holds only lanes above the
  // granted one, so the masked candidate can use the requests, which do not
  // wait for the grant.
  always_comb begin
    logic [NUM_LANES-1:0] masked;
    logic [NUM_LANES-1:0] masked_below;
    logic [NUM_LANES-1:0] wrap_below;
    masked = request & rr_mask_r;
    masked_below = masked - 1'b1;
    wrap_below = pending - 1'b1;
    if (masked != '0) begin
      pick = masked & ~masked_below;
      rr_mask_nxt = ~(masked ^ masked_below);
    end else begin
      pick = pending & ~wrap_below;
      rr_mask_nxt = ~(pending ^ wrap_below);
    end
    pick_any = |pending;
  end

  // The picked lane pops in the next cycle
  always_comb begin
    grant_any  = |grant_r;
    grant_lane = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (grant_r[l]) grant_lane = grant_lane | LANE_W'(l);
    end
  end

  always_comb begin
    // One-hot AND-OR selection keeps the grant off a binary decode
    evt_nxt = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_evt_t candidate;
      candidate = '0;
      if (col_pend_r[l]) begin
        candidate.col_mr = 1'b1;
        candidate.rpt.multi = col_conflict_r[l];
        if (col_pend_col_r[l] == spio) begin
          candidate.rpt.spio = 1'b1;
        end else begin
          candidate.rpt.fail = 1'b1;
          candidate.rpt.idx  = col_pend_col_r[l][BIT_IDX_W-1:0];
        end
      end else begin
        candidate.row = queue_r[l][0].row;
        candidate.rpt = queue_r[l][0].rpt;
      end
      evt_nxt = evt_nxt | (grant_r[l] ? candidate : '0);
    end
    evt_nxt.valid = grant_any;
    evt_nxt.lane  = grant_lane;
  end

  logic [NUM_LANES-1:0] arriving;

  // Per-lane filters and queue
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      fail_rpt_t rpt;
      logic failing;
      logic single;
      logic is_main;
      logic [COL_W-1:0] col;
      logic excluded;
      logic kept;
      logic dup;
      logic counted;
      logic [COUNT_W-1:0] count_base;
      logic fire;
      logic pop;
      logic push;
      logic room;
      entry_t incoming;

      rpt = rpt_r[l];
      failing = dly_valid_r[DELAY-1] & (rpt.fail | rpt.spio);
      single = failing & ~rpt.multi & ~(rpt.fail & rpt.spio);
      is_main = rpt_row < base;
      col = rpt_col(rpt.fail, rpt.idx, spio);
      incoming.row = rpt_row;
      incoming.rpt = rpt;

      occ_nxt[l] = occ_r[l];
      queue_nxt[l] = queue_r[l];
      pushed_here_nxt[l] = rpt_read ? pushed_here_r[l] & same_addr : pushed_here_r[l];
      excl_valid_nxt[l] = excl_valid_r[l];
      excl_col_nxt[l] = excl_col_r[l];
      unrep_nxt[l] = unrep_r[l];
      count_nxt[l] = count_r[l];
      count_col_nxt[l] = count_col_r[l];
      counted_here_nxt[l] = rpt_read ? counted_here_r[l] & same_addr : counted_here_r[l];
      col_pend_nxt[l] = col_pend_r[l];
      col_conflict_nxt[l] = col_conflict_r[l];
      col_pend_col_nxt[l] = col_pend_col_r[l];
      drop_valid_nxt[l] = drop_valid_r[l];
      drop_col_nxt[l] = drop_col_r[l];
      overflow_nxt[l] = overflow_r[l];
      fail_count_nxt[l] = fail_count_r[l];
      spio_seen_nxt[l] = spio_seen_r[l] | (dly_valid_r[DELAY-1] & rpt.spio);

      // Raw count, before any filter
      if (failing && fail_count_r[l] != FAIL_COUNT_MAX) begin
        fail_count_nxt[l] = fail_count_r[l] + 8'd1;
      end

      // Settings from the analysis
      if (i_ctl.valid && i_ctl.lane == LANE_W'(l)) begin
        if (i_ctl.excl_valid) begin
          excl_valid_nxt[l] = 1'b1;
          excl_col_nxt[l]   = i_ctl.excl_col;
        end
        unrep_nxt[l] = unrep_r[l] | i_ctl.unrep;
      end

      excluded = single & excl_valid_r[l] & (col == excl_col_r[l]);
      kept = failing & ~unrep_r[l] & ~excluded;
      dup = pushed_here_r[l] & same_addr & (queue_r[l][1].rpt == rpt);

      // Must-repair column: more distinct main rows in one element with a
      // single fail in the column than there are spare rows
      count_base = rpt_elem_start ? '0 : count_r[l];
      if (rpt_elem_start) begin
        count_nxt[l] = '0;
      end
      counted = kept & single & is_main;
      fire = 1'b0;
      if (counted) begin
        if (count_base != '0 && count_col_r[l] == col) begin
          if (!(counted_here_r[l] && same_addr)) begin
            count_nxt[l] = count_base + 1'b1;
            counted_here_nxt[l] = 1'b1;
            fire = (count_base + 1'b1) > COUNT_W'(NUM_SPARE_ROWS);
          end
        end else begin
          count_nxt[l] = COUNT_W'(1);
          count_col_nxt[l] = col;
          counted_here_nxt[l] = 1'b1;
        end
      end

      if (fire) begin
        count_nxt[l] = '0;
        excl_valid_nxt[l] = 1'b1;
        excl_col_nxt[l] = col;
        // A second column while the first is still pending makes the lane
        // unrepairable, and the analysis learns it from the conflict flag.
        if (col_pend_r[l] && !grant_r[l]) begin
          col_conflict_nxt[l] = 1'b1;
          unrep_nxt[l] = 1'b1;
        end else begin
          col_pend_col_nxt[l] = col;
          col_conflict_nxt[l] = 1'b0;
        end
        col_pend_nxt[l] = 1'b1;
        if (drop_valid_r[l] && drop_col_r[l] == col) begin
          drop_valid_nxt[l] = 1'b0;
        end
      end else if (grant_r[l] && col_pend_r[l]) begin
        col_pend_nxt[l] = 1'b0;
        col_conflict_nxt[l] = 1'b0;
      end

      // Queue, oldest entry at index 0. Every push also writes entry 1, and
      // nothing else does, so entry 1 always holds the report queued last,
      // even once it has been popped, and the repeat filter compares with it.
      // Entry 0 takes the incoming report whenever it is free, kept or not,
      // so that its select does not wait for the push decision.
      pop = grant_r[l] & ~col_pend_r[l];
      room = (occ_r[l] < OCC_W'(QUEUE_DEPTH)) | pop;
      push = kept & ~dup & ~fire & room;
      arriving[l] = (kept & ~dup) | fire;
      if (pop) begin
        queue_nxt[l][0] = (occ_r[l] == OCC_W'(QUEUE_DEPTH)) ? queue_r[l][1] : incoming;
      end else if (occ_r[l] == '0) begin
        queue_nxt[l][0] = incoming;
      end
      if (push) begin
        queue_nxt[l][1] = incoming;
        pushed_here_nxt[l] = 1'b1;
      end
      occ_nxt[l] = occ_r[l] + OCC_W'(push) - OCC_W'(pop);

      // A report that finds the queue full is dropped. A one-cell report
      // (main or spare row) is forgiven if its column proves must-repair
      // before the run ends, because the excluded column covers it, so we
      // remember one such column. A multi-bit report, or a one-cell report in
      // a second column, sets the overflow flag at once.
      if (kept && !dup && !fire && !room) begin
        if (single && (!drop_valid_r[l] || drop_col_r[l] == col)) begin
          drop_valid_nxt[l] = 1'b1;
          drop_col_nxt[l]   = col;
        end else begin
          overflow_nxt[l] = 1'b1;
        end
      end

      // Per-run clear
      if (i_run_start) begin
        occ_nxt[l] = '0;
        pushed_here_nxt[l] = 1'b0;
        counted_here_nxt[l] = 1'b0;
        excl_valid_nxt[l] = 1'b0;
        unrep_nxt[l] = 1'b0;
        count_nxt[l] = '0;
        col_pend_nxt[l] = 1'b0;
        col_conflict_nxt[l] = 1'b0;
        drop_valid_nxt[l] = 1'b0;
        overflow_nxt[l] = 1'b0;
        fail_count_nxt[l] = '0;
        spio_seen_nxt[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
      pushed_here_r <= '0;
      counted_here_r <= '0;
      excl_valid_r <= '0;
      unrep_r <= '0;
      count_r <= '0;
      col_pend_r <= '0;
      col_conflict_r <= '0;
      drop_valid_r <= '0;
      overflow_r <= '0;
      fail_count_r <= '0;
      spio_seen_r <= '0;
      rr_mask_r <= '0;
      grant_r <= '0;
      evt_r <= '0;
    end else begin
      occ_r <= occ_nxt;
      pushed_here_r <= pushed_here_nxt;
      counted_here_r <= counted_here_nxt;
      excl_valid_r <= excl_valid_nxt;
      unrep_r <= unrep_nxt;
      count_r <= count_nxt;
      col_pend_r <= col_pend_nxt;
      col_conflict_r <= col_conflict_nxt;
      drop_valid_r <= drop_valid_nxt;
      overflow_r <= overflow_nxt;
      fail_count_r <= fail_count_nxt;
      spio_seen_r <= spio_seen_nxt;
      if (pick_any) begin
        rr_mask_r <= rr_mask_nxt;
      end
      grant_r <= i_run_start ? '0 : pick;
      evt_r   <= evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    excl_col_r <= excl_col_nxt;
    count_col_r <= count_col_nxt;
    col_pend_col_r <= col_pend_col_nxt;
    drop_col_r <= drop_col_nxt;
  end

  // Hold and idle. The hold rises in the cycle after a report reaches any
  // queue and stays while any queue holds an entry, which leaves at most
  // LANE_LATENCY + 1 reads per lane in flight. It ignores this cycle's pop,
  // so it lasts one cycle longer than needed.
  // A lone lane drains one event per cycle, so its queue never fills, and
  // lanes with column faults in lockstep drop only reports that their own
  // must-repair column covers later.
  logic hold_nxt;
  logic hold_r;

  always_comb begin
    hold_nxt = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      hold_nxt = hold_nxt | (occ_r[l] != '0) | col_pend_r[l] | arriving[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  assign o_hold = hold_r;
  assign o_idle = ~(i_op.valid & ~i_op.write & i_op.cmp) & ~|dly_valid_r & ~|request & ~evt_r.valid;
  assign o_evt = evt_r;
  assign o_fail_count = fail_count_r;
  assign o_spio_seen = spio_seen_r;

  // A column drop still open at the end of the run is an overflow
  assign o_overflow = overflow_r | drop_valid_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_assert
    a_occ_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r[l] <= OCC_W'(QUEUE_DEPTH));
    a_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r[l] |-> request[l]);
    a_pick_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick[l] |-> pending[l]);
  end

  a_grant_below_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_r & rr_mask_r) == '0);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_r));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_idle_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle && !i_run_start && !(i_op.valid & ~i_op.write & i_op.cmp) |=> $stable(
      o_overflow
  ));
  a_evt_lane_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_nxt.valid |-> request[evt_nxt.lane]);

  // Queue contents: every queued report is sent once, in order, unchanged
  entry_t sent_q[NUM_LANES][$];
  logic [NUM_LANES-1:0] queue_ok;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic pop;
      logic push;
      pop  = grant_r[l] && !col_pend_r[l];
      push = !i_run_start && (occ_nxt[l] != occ_r[l] - OCC_W'(pop));
      if (!i_rst_n || i_run_start) begin
        sent_q[l].delete();
      end else begin
        if (pop && sent_q[l].size() != 0) void'(sent_q[l].pop_front());
        if (push) sent_q[l].push_back('{row: rpt_row, rpt: rpt_r[l]});
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      queue_ok[l] = !(grant_r[l] && !col_pend_r[l]) ||
          (sent_q[l].size() != 0 && sent_q[l][0] == queue_r[l][0]);
    end
  end

  a_queue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &queue_ok)
  else $error("fail lanes: a queued report was lost, repeated or changed");
`endif

endmodule
