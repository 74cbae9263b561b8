// Fail lane queue proof with all 32 lanes: every report a lane queues reaches
// the analysis once, in order, with its row and report
module cnm_fml_fail_lanes
  import cnm_pkg::*;
  import cnm_ra_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input arr_type_e                                     type_in,
    input test_op_t                                      op,
    input logic                                          elem_start,
    input logic                                          run_start,
    input fail_rpt_t [NUM_BANKS-1:0][SLOTS_PER_BANK-1:0] bank_rpt,
    input lane_ctl_t                                     ctl,
    input logic      [LANE_W-1:0]                        pick_lane,
    input logic                                          pick
);

  logic hold;
  logic idle;
  logic [NUM_LANES-1:0] overflow;
  logic [NUM_LANES-1:0][7:0] fail_count;
  logic [NUM_LANES-1:0] spio_seen;
  lane_evt_t evt;

  cnm_fail_lanes u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_type      (type_in),
      .i_op        (op),
      .i_elem_start(elem_start),
      .i_run_start (run_start),
      .i_bank_rpt  (bank_rpt),
      .o_hold      (hold),
      .o_idle      (idle),
      .o_overflow  (overflow),
      .o_fail_count(fail_count),
      .o_spio_seen (spio_seen),
      .o_evt       (evt),
      .i_ctl       (ctl)
  );

  // The trace starts in reset, and everything else is free
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // One lane, chosen freely at the start, and one report queued there,
  // chosen freely when it is queued, are followed to the lane output
  logic [LANE_W-1:0] lane;
  logic [1:0] occ;
  logic [1:0] occ_next;
  logic pop;
  logic push;
  logic [PHYS_ADDR_W-1:0] in_row;
  fail_rpt_t in_rpt;

  always @(posedge clk) begin
    if (!started) lane <= pick_lane;
  end

  assign occ = u_dut.occ_r[lane];
  assign occ_next = u_dut.occ_nxt[lane];
  assign pop = u_dut.grant_r[lane] && !u_dut.col_pend_r[lane];
  assign push = !run_start && (occ_next != occ - 2'(pop));
  assign in_row = u_dut.rpt_row;
  assign in_rpt = u_dut.rpt_r[lane];

  logic tracking;
  logic out_next;
  logic [1:0] ahead;
  logic [PHYS_ADDR_W-1:0] watch_row;
  fail_rpt_t watch_rpt;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      out_next <= 1'b0;
    end else begin
      out_next <= tracking && pop && ahead == '0 && !run_start;
      if (run_start) begin
        tracking <= 1'b0;
      end else if (tracking) begin
        if (pop) begin
          tracking <= ahead != '0;
          ahead <= ahead - 2'd1;
        end
      end else if (push && pick) begin
        tracking <= 1'b1;
        ahead <= occ - 2'(pop);
        watch_row <= in_row;
        watch_rpt <= in_rpt;
      end
    end
  end

  // Check: the followed report leaves as it came in, and the lane sends
  // an entry only while it holds one
  always @(*) begin
    if (started && rst_n && out_next) begin
      assert (evt.valid && evt.lane == lane && !evt.col_mr);
      assert (evt.row == watch_row && evt.rpt == watch_rpt);
    end
    if (started && rst_n && pop) assert (occ != '0);
  end

  // Invariants that carry the induction: occupancy in range, one grant at
  // a time and never inside the round-robin mask, and the followed report
  // in its queue place
  always @(*) begin
    if (started && rst_n) begin
      assert (occ <= 2'd2);
      assert ((u_dut.grant_r & (u_dut.grant_r - 1'b1)) == '0);
      assert ((u_dut.grant_r & u_dut.rr_mask_r) == '0);
      if (tracking) begin
        assert (ahead < occ);
        assert (u_dut.queue_r[lane][ahead[0]].row == watch_row);
        assert (u_dut.queue_r[lane][ahead[0]].rpt == watch_rpt);
      end
    end
  end

endmodule
