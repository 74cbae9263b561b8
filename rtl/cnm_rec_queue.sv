// Event capture, numbering, stream signature and elastic FIFO of the recorder.
// The first stage filters the bank events and ranks the selected ones in bank
// order. The second stage puts a pending loss record and then the events into
// the free slots at the write pointer, and events beyond the room open or
// extend a loss run. Sequence numbers are counted here and regenerated at the
// FIFO head, so the entries do not carry them.
module cnm_rec_queue
  import cnm_pkg::*;
  import cnm_rec_pkg::*;
#(
    parameter int unsigned EVT_BANKS  = NUM_BANKS,
    parameter int unsigned FIFO_DEPTH = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  coh_evt_t   [ EVT_BANKS-1:0] i_evt,
    input  logic                        i_enable,
    input  logic       [ REC_KINDS-1:0] i_kind_mask,
    input  logic       [ EVT_BANKS-1:0] i_bank_mask,
    input  logic       [  NUM_WAYS-1:0] i_way_mask,
    input  logic       [     SET_W-1:0] i_set_value,
    input  logic       [     SET_W-1:0] i_set_mask,
    input  logic                        i_trig_en,
    input  rec_evt_t                    i_trig_value,
    input  rec_evt_t                    i_trig_mask,
    input  logic                        i_frozen,
    input  logic                        i_pop,
    output logic                        o_head_valid,
    output rec_entry_t                  o_head,
    output logic       [ REC_SEQ_W-1:0] o_head_seq,
    output logic       [ REC_SEQ_W-1:0] o_next_seq,
    output logic       [REC_LOSS_W-1:0] o_loss_count,
    output logic                        o_loss_seen,
    output logic       [REC_MISR_W-1:0] o_misr
);

  localparam int unsigned SLOT_IDX_W = $clog2(FIFO_DEPTH);
  localparam int unsigned OCC_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(EVT_BANKS + 1);
  localparam logic [REC_DELTA_W-1:0] DELTA_MAX = '1;
  localparam logic [REC_LOSS_W-1:0] LOSS_MAX = '1;
  localparam logic [REC_RUN_W-1:0] RUN_MAX = '1;

  // Stage 1: filter, trigger match and rank
  logic     [EVT_BANKS-1:0]             pass;
  logic     [EVT_BANKS-1:0]             hit;
  rec_evt_t [EVT_BANKS-1:0]             evt_in;
  logic     [EVT_BANKS-1:0][RANK_W-1:0] rank_in;
  logic     [   RANK_W-1:0]             count_in;

  logic     [EVT_BANKS-1:0]             sel_r;
  logic     [EVT_BANKS-1:0]             match_r;
  rec_evt_t [EVT_BANKS-1:0]             evt_r;
  logic     [EVT_BANKS-1:0][RANK_W-1:0] rank_r;
  logic     [   RANK_W-1:0]             count_r;

  always_comb begin
    for (int b = 0; b < EVT_BANKS; b++) begin
      evt_in[b].bank = REC_BANK_W'(b);
      evt_in[b].kind = i_evt[b].kind;
      evt_in[b].set = i_evt[b].set;
      evt_in[b].way = i_evt[b].way;
      evt_in[b].own = i_evt[b].own;
      pass[b] = i_evt[b].valid && i_enable && i_kind_mask[i_evt[b].kind] && i_bank_mask[b] &&
          i_way_mask[i_evt[b].way] && (((i_evt[b].set ^ i_set_value) & i_set_mask) == '0);
      hit[b] = pass[b] && i_trig_en && (((evt_in[b] ^ i_trig_value) & i_trig_mask) == '0);
    end
  end

  always_comb begin
    logic [RANK_W-1:0] running;
    running = '0;
    for (int b = 0; b < EVT_BANKS; b++) begin
      rank_in[b] = running;
      running = running + RANK_W'(pass[b]);
    end
    count_in = running;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sel_r   <= '0;
      match_r <= '0;
      count_r <= '0;
    end else begin
      sel_r   <= pass;
      match_r <= hit;
      count_r <= count_in;
    end
  end

  always_ff @(posedge i_clk) begin
    evt_r  <= evt_in;
    rank_r <= rank_in;
  end

  // Stage 2: room, loss run and slot choice
  rec_entry_t fifo_r[FIFO_DEPTH];
  logic [SLOT_IDX_W-1:0] wr_slot_r;
  logic [SLOT_IDX_W-1:0] rd_slot_r;
  logic [OCC_W-1:0] occ_r;
  logic run_open_r;
  logic [REC_RUN_W-1:0] run_count_r;
  logic run_trig_r;
  logic started_r;
  logic [REC_DELTA_W-1:0] gap_r;
  logic [REC_SEQ_W-1:0] next_seq_r;
  logic [REC_SEQ_W-1:0] head_seq_r;
  logic [REC_LOSS_W-1:0] loss_count_r;
  logic loss_seen_r;

  logic [EVT_BANKS-1:0] captured;
  logic [RANK_W-1:0] captured_count;
  logic [EVT_BANKS-1:0] marks;
  logic [OCC_W-1:0] room;
  logic loss_push;
  logic [OCC_W-1:0] event_room;
  logic [EVT_BANKS-1:0] fits;
  logic [RANK_W-1:0] fit_count;
  logic [RANK_W-1:0] lost_now;
  logic run_continues;
  logic mark_lost;
  logic queued_any;
  logic [OCC_W-1:0] pushed;

  assign captured = i_frozen ? '0 : sel_r;
  assign captured_count = i_frozen ? '0 : count_r;

  // Every matching entry is marked. Only the first mark to reach the write
  // stage triggers, and entries stay in order, so that is the first match.
  assign marks = captured & match_r;

  assign room = OCC_W'(FIFO_DEPTH) - occ_r;
  assign loss_push = run_open_r && (room != '0);
  assign event_room = room - OCC_W'(loss_push);
  assign run_continues = run_open_r && (room == '0);

  always_comb begin
    for (int b = 0; b < EVT_BANKS; b++) begin
      fits[b] = captured[b] && (OCC_W'(rank_r[b]) < event_room);
    end
  end

  assign fit_count = (OCC_W'(captured_count) <= event_room) ? captured_count : RANK_W'(event_room);
  assign lost_now = captured_count - fit_count;
  assign mark_lost = |(marks & ~fits);
  assign queued_any = loss_push || (fit_count != '0);
  assign pushed = OCC_W'(loss_push) + OCC_W'(fit_count);

  // Entries of this cycle, the first one carries the gap
  rec_entry_t loss_entry;
  rec_entry_t [EVT_BANKS-1:0] evt_entry;
  logic [EVT_BANKS-1:0][SLOT_IDX_W-1:0] evt_slot;

  always_comb begin
    loss_entry       = '0;
    loss_entry.loss  = 1'b1;
    loss_entry.trig  = run_trig_r;
    loss_entry.delta = gap_r;
    loss_entry.evt   = REC_EVT_W'(run_count_r);
    for (int b = 0; b < EVT_BANKS; b++) begin
      evt_entry[b].loss = 1'b0;
      evt_entry[b].trig = marks[b];
      evt_entry[b].delta = (!loss_push && rank_r[b] == '0) ? gap_r : '0;
      evt_entry[b].evt = evt_r[b];
      evt_slot[b] = wr_slot_r + SLOT_IDX_W'(loss_push) + SLOT_IDX_W'(rank_r[b]);
    end
  end

  // Slot writes, one-hot per slot
  logic [FIFO_DEPTH-1:0] slot_we;
  rec_entry_t [FIFO_DEPTH-1:0] slot_data;

  always_comb begin
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      logic loss_here;
      loss_here    = loss_push && (wr_slot_r == SLOT_IDX_W'(k));
      slot_we[k]   = loss_here;
      slot_data[k] = loss_here ? loss_entry : '0;
      for (int b = 0; b < EVT_BANKS; b++) begin
        if (fits[b] && evt_slot[b] == SLOT_IDX_W'(k)) begin
          slot_we[k]   = 1'b1;
          slot_data[k] = slot_data[k] | evt_entry[b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      if (slot_we[k]) fifo_r[k] <= slot_data[k];
    end
  end

  // Pointers, occupancy and loss run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_slot_r   <= '0;
      rd_slot_r   <= '0;
      occ_r       <= '0;
      run_open_r  <= 1'b0;
      run_count_r <= '0;
      run_trig_r  <= 1'b0;
    end else begin
      wr_slot_r <= wr_slot_r + SLOT_IDX_W'(pushed);
      rd_slot_r <= rd_slot_r + SLOT_IDX_W'(i_pop);
      occ_r     <= occ_r + pushed - OCC_W'(i_pop);
      if (run_continues) begin
        run_count_r <= (run_count_r > RUN_MAX - REC_RUN_W'(lost_now)) ?
            RUN_MAX : run_count_r + REC_RUN_W'(lost_now);
      end else begin
        run_open_r  <= lost_now != '0;
        run_count_r <= REC_RUN_W'(lost_now);
      end
      run_trig_r <= (run_continues && run_trig_r) || mark_lost;
    end
  end

  // Gap since the previous queued entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      started_r <= 1'b0;
      gap_r     <= '0;
    end else if (queued_any) begin
      started_r <= 1'b1;
      gap_r     <= REC_DELTA_W'(1);
    end else if (started_r && gap_r != DELTA_MAX) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // Sequence numbers and loss count
  logic [REC_SEQ_W-1:0] head_span;

  assign head_span = o_head.loss ? REC_SEQ_W'(o_head.evt[REC_RUN_W-1:0]) : REC_SEQ_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      next_seq_r   <= '0;
      head_seq_r   <= '0;
      loss_count_r <= '0;
      loss_seen_r  <= 1'b0;
    end else begin
      next_seq_r <= next_seq_r + REC_SEQ_W'(captured_count);
      if (i_pop) head_seq_r <= head_seq_r + head_span;
      if (loss_count_r > LOSS_MAX - REC_LOSS_W'(lost_now)) begin
        loss_count_r <= LOSS_MAX;
      end else begin
        loss_count_r <= loss_count_r + REC_LOSS_W'(lost_now);
      end
      loss_seen_r <= loss_seen_r || (lost_now != '0);
    end
  end

  // Stream signature over every captured event, lost ones included
  logic [REC_MISR_W-1:0] misr_word;

  always_comb begin
    misr_word = '0;
    for (int b = 0; b < EVT_BANKS; b++) begin
      if (captured[b]) misr_word = misr_word ^ rec_misr_word(evt_r[b]);
    end
  end

  cnm_misr #(
      .WIDTH(REC_MISR_W),
      .POLY (REC_MISR_POLY),
      .SEED (REC_MISR_SEED)
  ) u_misr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_clear),
      .i_seed (REC_MISR_SEED),
      .i_en   (captured != '0),
      .i_data (misr_word),
      .o_state(o_misr)
  );

  assign o_head_valid = occ_r != '0;
  assign o_head       = fifo_r[rd_slot_r];
  assign o_head_seq   = head_seq_r;
  assign o_next_seq   = next_seq_r;
  assign o_loss_count = loss_count_r;
  assign o_loss_seen  = loss_seen_r;

`ifndef SYNTHESIS
  // Events in flight between the head and the numbering: queued entries
  // expanded, plus the open run
  logic [REC_SEQ_W-1:0] in_flight;
  logic loss_counts_ok;

  always_comb begin
    in_flight = run_open_r ? REC_SEQ_W'(run_count_r) : '0;
    loss_counts_ok = 1'b1;
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      if ((k + FIFO_DEPTH - int'(rd_slot_r)) % FIFO_DEPTH < int'(occ_r)) begin
        in_flight += fifo_r[k].loss ? REC_SEQ_W'(fifo_r[k].evt[REC_RUN_W-1:0]) : REC_SEQ_W'(1);
        if (fifo_r[k].loss && (fifo_r[k].evt[REC_RUN_W-1:0] == '0 ||
                               fifo_r[k].evt[REC_RUN_W-1:0] > REC_RUN_W'(EVT_BANKS))) begin
          loss_counts_ok = 1'b0;
        end
      end
    end
  end

  initial begin
    assert (FIFO_DEPTH > EVT_BANKS && (FIFO_DEPTH & (FIFO_DEPTH - 1)) == 0)
    else $fatal(1, "cnm_rec_queue: FIFO_DEPTH must be a power of two above EVT_BANKS");
    assert (EVT_BANKS <= 2 ** REC_BANK_W)
    else $fatal(1, "cnm_rec_queue: too many banks for the record");
  end

  // Contiguous numbering: every number handed out is queued or in a loss run
  a_seq_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_seq_r == head_seq_r + in_flight);

  // A loss run only outlives its next cycle while frozen
  a_loss_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss_counts_ok);

  a_run_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_open_r && !i_frozen |-> room != '0);

  a_run_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_open_r && !i_frozen |-> run_count_r != '0 && run_count_r <= REC_RUN_W'(EVT_BANKS));

  // FIFO handshakes and occupancy
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> occ_r != '0);

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushed <= room);

  a_occ_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= OCC_W'(FIFO_DEPTH));

  a_occ_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> occ_r == $past(
      occ_r
  ) + $past(
      pushed
  ) - OCC_W'($past(
      i_pop
  )));

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SLOT_IDX_W'(wr_slot_r - rd_slot_r) == SLOT_IDX_W'(occ_r));

  // Loss goes first, and the losses of a cycle are its last events
  a_loss_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_open_r && room != '0 |-> slot_we[wr_slot_r] && slot_data[wr_slot_r].loss);

  logic tail_ok;

  always_comb begin
    tail_ok = 1'b1;
    for (int b = 0; b < EVT_BANKS; b++) begin
      if (fits[b] != (captured[b] && rank_r[b] < fit_count)) tail_ok = 1'b0;
    end
  end

  a_lost_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_ok && fit_count == RANK_W'($countones(
      fits
  )));

  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid |-> !$isunknown(o_head));

  // FIFO contents: every queued entry leaves the head once, in order,
  // unchanged
  rec_entry_t queued_q[$];
  logic head_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      queued_q.delete();
    end else begin
      if (i_pop && queued_q.size() != 0) void'(queued_q.pop_front());
      if (loss_push) queued_q.push_back(loss_entry);
      for (int r = 0; r < EVT_BANKS; r++) begin
        for (int b = 0; b < EVT_BANKS; b++) begin
          if (fits[b] && rank_r[b] == RANK_W'(r)) queued_q.push_back(evt_entry[b]);
        end
      end
    end
  end

  always_comb begin
    head_ok = queued_q.size() != 0 && queued_q[0] == o_head;
  end

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> head_ok)
  else $error("recorder queue: an entry was lost, repeated or changed");
`endif

endmodule
