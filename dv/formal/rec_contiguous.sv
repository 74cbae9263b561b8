// Recorder numbering proof at 2 banks, 4 FIFO slots and 16 records
module cnm_rec_formal
  import cnm_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input coh_evt_t [1:0] evt,
    input reg_req_t       req
);

  reg_rsp_t rsp;
  logic irq_trigger;
  logic irq_frozen;

  cnm_recorder #(
      .EVT_BANKS (2),
      .FIFO_DEPTH(4),
      .RAM_DEPTH (16)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_evt        (evt),
      .i_reg_req    (req),
      .o_reg_rsp    (rsp),
      .o_irq_trigger(irq_trigger),
      .o_irq_frozen (irq_frozen)
  );

  // The trace starts in reset, and everything else is free
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

endmodule

// Invariants of the queue, as immediate assertions for the solver. The same
// properties run as concurrent assertions in the simulator.
module cnm_rec_queue_props
  import cnm_pkg::*;
  import cnm_rec_pkg::*;
#(
    parameter int unsigned EVT_BANKS  = 2,
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned SLOT_IDX_W = 2,
    parameter int unsigned OCC_W      = 3
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_frozen,
    input logic       [ REC_SEQ_W-1:0] next_seq_r,
    input logic       [ REC_SEQ_W-1:0] head_seq_r,
    input logic                        run_open_r,
    input logic       [ REC_RUN_W-1:0] run_count_r,
    input logic       [     OCC_W-1:0] occ_r,
    input logic       [SLOT_IDX_W-1:0] rd_slot_r,
    input logic       [SLOT_IDX_W-1:0] wr_slot_r,
    input rec_entry_t                  fifo_r     [FIFO_DEPTH]
);

  logic [REC_SEQ_W-1:0] in_flight;
  logic counts_ok;

  always @(*) begin
    in_flight = run_open_r ? REC_SEQ_W'(run_count_r) : '0;
    counts_ok = 1'b1;
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      if ((k + FIFO_DEPTH - int'(rd_slot_r)) % FIFO_DEPTH < int'(occ_r)) begin
        if (fifo_r[k].loss) begin
          in_flight = in_flight + REC_SEQ_W'(fifo_r[k].evt[REC_RUN_W-1:0]);
          if (fifo_r[k].evt[REC_RUN_W-1:0] == '0 ||
              fifo_r[k].evt[REC_RUN_W-1:0] > REC_RUN_W'(EVT_BANKS)) begin
            counts_ok = 1'b0;
          end
        end else begin
          in_flight = in_flight + REC_SEQ_W'(1);
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Contiguous numbering, nothing lost without a count
      assert (next_seq_r == head_seq_r + in_flight);
      assert (counts_ok);
      assert (!run_open_r || (run_count_r != '0 && run_count_r <= REC_RUN_W'(EVT_BANKS)));
      assert (!run_open_r || i_frozen || occ_r != OCC_W'(FIFO_DEPTH));

      // Occupancy and pointers
      assert (occ_r <= OCC_W'(FIFO_DEPTH));
      assert (SLOT_IDX_W'(wr_slot_r - rd_slot_r) == SLOT_IDX_W'(occ_r));
    end
  end

endmodule

bind cnm_rec_queue cnm_rec_queue_props #(
    .EVT_BANKS (EVT_BANKS),
    .FIFO_DEPTH(FIFO_DEPTH),
    .SLOT_IDX_W(SLOT_IDX_W),
    .OCC_W     (OCC_W)
) u_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_frozen   (i_frozen),
    .next_seq_r (next_seq_r),
    .head_seq_r (head_seq_r),
    .run_open_r (run_open_r),
    .run_count_r(run_count_r),
    .occ_r      (occ_r),
    .rd_slot_r  (rd_slot_r),
    .wr_slot_r  (wr_slot_r),
    .fifo_r     (fifo_r)
);
