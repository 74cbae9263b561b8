// Recorder FIFO proof at 2 banks and 4 slots: every numbered event leaves the
// head once, with its own content, or inside exactly one loss record
module cnm_fml_rec_queue
  import cnm_pkg::*;
  import cnm_rec_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input coh_evt_t [1:0]             evt,
    input logic                       enable,
    input logic [REC_KINDS-1:0]       kind_mask,
    input logic [1:0]                 bank_mask,
    input logic [NUM_WAYS-1:0]        way_mask,
    input logic [SET_W-1:0]           set_value,
    input logic [SET_W-1:0]           set_mask,
    input logic                       trig_en,
    input rec_evt_t                   trig_value,
    input rec_evt_t                   trig_mask,
    input logic                       frozen,
    input logic                       pop,
    input logic [REC_SEQ_W-1:0]       pick_seq
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned DEPTH = 4;

  logic head_valid;
  rec_entry_t head;
  logic [REC_SEQ_W-1:0] head_seq;
  logic [REC_SEQ_W-1:0] next_seq;
  logic [REC_LOSS_W-1:0] loss_count;
  logic loss_seen;
  logic [REC_MISR_W-1:0] misr;

  cnm_rec_queue #(
      .EVT_BANKS (BANKS),
      .FIFO_DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_evt       (evt),
      .i_enable    (enable),
      .i_kind_mask (kind_mask),
      .i_bank_mask (bank_mask),
      .i_way_mask  (way_mask),
      .i_set_value (set_value),
      .i_set_mask  (set_mask),
      .i_trig_en   (trig_en),
      .i_trig_value(trig_value),
      .i_trig_mask (trig_mask),
      .i_frozen    (frozen),
      .i_pop       (pop),
      .o_head_valid(head_valid),
      .o_head      (head),
      .o_head_seq  (head_seq),
      .o_next_seq  (next_seq),
      .o_loss_count(loss_count),
      .o_loss_seen (loss_seen),
      .o_misr      (misr)
  );

  // The recorder around the queue: the trace starts in reset, the head pops
  // in every cycle it holds an entry until the recorder freezes, which it
  // does in the cycle after it first holds the head back, and only a reset
  // or a clear ends the freeze
  logic started = 1'b0;
  logic held_q;
  logic frozen_q;
  logic restart_q;

  always @(posedge clk) begin
    started <= 1'b1;
    held_q <= rst_n && !clear && head_valid && !frozen && !pop;
    frozen_q <= frozen;
    restart_q <= !rst_n || clear;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (pop) assume (head_valid && !frozen);
    if (started && held_q) assume (frozen);
    if (started && restart_q) assume (!frozen);
    if (started && frozen_q && !restart_q) assume (frozen);
  end

  // One event, picked by its sequence number, is followed from its numbering
  // to the head. Until a reset or clear we follow the first event to get the
  // number, and stop once it has left.
  logic [REC_SEQ_W-1:0] watch_seq;
  logic tracking;
  logic fitted;
  logic left;
  rec_evt_t watch_evt;
  logic [BANKS-1:0] numbered;

  always @(posedge clk) begin
    if (!started) watch_seq <= pick_seq;
  end

  always @(*) begin
    for (int b = 0; b < BANKS; b++) begin
      numbered[b] = u_dut.captured[b] &&
          (u_dut.next_seq_r + REC_SEQ_W'(u_dut.rank_r[b]) == watch_seq);
    end
  end

  // Head of this cycle: the range of numbers it covers
  logic [REC_SEQ_W-1:0] span;
  logic head_covers;

  assign span = head.loss ? REC_SEQ_W'(head.evt[REC_RUN_W-1:0]) : REC_SEQ_W'(1);
  assign head_covers = REC_SEQ_W'(watch_seq - head_seq) < span;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking <= 1'b0;
      left <= 1'b0;
    end else begin
      if (!tracking && !left && numbered != '0) begin
        tracking <= 1'b1;
        for (int b = 0; b < BANKS; b++) begin
          if (numbered[b]) begin
            watch_evt <= u_dut.evt_r[b];
            fitted <= u_dut.fits[b];
          end
        end
      end
      if (tracking && pop && head_covers) begin
        tracking <= 1'b0;
        left <= 1'b1;
      end
    end
  end

  // Check: the event leaves as its own record, or inside a loss record if
  // it did not fit
  always @(posedge clk) begin
    if (started && rst_n && !clear && tracking && pop && head_covers) begin
      if (fitted) assert (!head.loss && head_seq == watch_seq && head.evt == watch_evt);
      else assert (head.loss);
    end
  end

  // Invariants that carry the induction: the followed event is still in
  // flight, queued at its number or inside a loss run, and nothing else
  // claims its number
  logic [REC_SEQ_W-1:0] start;
  logic queued;
  logic queued_ok;
  logic in_run;
  logic [2:0] claims;
  logic spans_ok;

  always @(*) begin
    start = head_seq;
    queued = 1'b0;
    queued_ok = 1'b0;
    claims = '0;
    spans_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      rec_entry_t entry;
      logic [REC_SEQ_W-1:0] entry_span;
      entry = u_dut.fifo_r[(int'(u_dut.rd_slot_r) + i) % DEPTH];
      entry_span = entry.loss ? REC_SEQ_W'(entry.evt[REC_RUN_W-1:0]) : REC_SEQ_W'(1);
      if (i < int'(u_dut.occ_r) && REC_SEQ_W'(watch_seq - start) < entry_span) begin
        claims = claims + 3'd1;
        queued = 1'b1;
        queued_ok = fitted ? (!entry.loss && entry.evt == watch_evt) : entry.loss;
      end
      if (i < int'(u_dut.occ_r)) begin
        start = start + entry_span;
        if (entry.loss && (entry_span == '0 || entry_span > REC_SEQ_W'(BANKS))) spans_ok = 1'b0;
      end
    end
    in_run = u_dut.run_open_r &&
        REC_SEQ_W'(u_dut.next_seq_r - watch_seq) <= REC_SEQ_W'(u_dut.run_count_r) &&
        u_dut.next_seq_r != watch_seq;
    if (in_run) claims = claims + 3'd1;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (u_dut.occ_r <= 3'(DEPTH));
      assert (2'(u_dut.wr_slot_r - u_dut.rd_slot_r) == 2'(u_dut.occ_r));
      assert (next_seq == start + (u_dut.run_open_r ? REC_SEQ_W'(u_dut.run_count_r) : '0));
      assert (!u_dut.run_open_r || (u_dut.run_count_r != '0 &&
                                    u_dut.run_count_r <= REC_RUN_W'(BANKS)));
      assert (!u_dut.run_open_r || frozen || u_dut.occ_r != 3'(DEPTH));
      assert (spans_ok);
    end
    if (started && rst_n && tracking) begin
      assert (REC_SEQ_W'(watch_seq - head_seq) < REC_SEQ_W'(next_seq - head_seq));
      assert (claims == 3'd1);
      if (queued) assert (queued_ok);
      if (in_run) assert (!fitted);
    end
    if (started && rst_n && !tracking && !left) begin
      assert (REC_SEQ_W'(watch_seq - head_seq) >= REC_SEQ_W'(next_seq - head_seq));
    end
  end

endmodule
