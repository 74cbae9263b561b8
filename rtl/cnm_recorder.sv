// Coherence-event recorder of the field build.
// The queue captures up to one event per bank and cycle and hands its oldest
// entry to the write stage, which writes one 64-bit record per cycle into a
// ring of RAM_DEPTH records. A trigger (event match or command) starts the
// post-trigger count and the recorder freezes when it runs out, or on a
// command. While frozen, software reads the window of records through the
// register block at REG_REC_BASE.
module cnm_recorder
  import cnm_pkg::*;
  import cnm_rec_pkg::*;
#(
    parameter int unsigned EVT_BANKS  = NUM_BANKS,
    parameter int unsigned FIFO_DEPTH = 16,
    parameter int unsigned RAM_DEPTH  = 1024
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  coh_evt_t [EVT_BANKS-1:0] i_evt,
    input  reg_req_t                 i_reg_req,
    output reg_rsp_t                 o_reg_rsp,
    output logic                     o_irq_trigger,
    output logic                     o_irq_frozen
);

  localparam int unsigned PTR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WIN_W = (PTR_W + 1 > REC_LIMIT_W + 1) ? PTR_W + 1 : REC_LIMIT_W + 1;
  localparam logic [WIN_W-1:0] WIN_FULL = WIN_W'(RAM_DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(RAM_DEPTH - 1);

  // Configuration registers
  logic enable_r;
  logic trig_en_r;
  logic [REC_KINDS-1:0] kind_mask_r;
  logic [EVT_BANKS-1:0] bank_mask_r;
  logic [NUM_WAYS-1:0] way_mask_r;
  logic [SET_W-1:0] set_value_r;
  logic [SET_W-1:0] set_mask_r;
  rec_evt_t trig_value_r;
  rec_evt_t trig_mask_r;
  logic [REC_LIMIT_W-1:0] pre_r;
  logic [REC_LIMIT_W-1:0] post_r;
  logic [REC_LIMIT_W-1:0] rd_index_r;

  // Commands, each for the one cycle of its acknowledge
  logic cmd_trigger_r;
  logic cmd_freeze_r;
  logic cmd_restart_r;

  // Write stage state
  logic frozen_r;
  logic triggered_r;
  logic wrapped_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [WIN_W-1:0] window_r;
  logic [REC_LIMIT_W-1:0] post_left_r;
  logic irq_trigger_r;
  logic irq_frozen_r;

  // Queue
  logic head_valid;
  rec_entry_t head;
  logic [REC_SEQ_W-1:0] head_seq;
  logic [REC_SEQ_W-1:0] next_seq;
  logic [REC_LOSS_W-1:0] loss_count;
  logic loss_seen;
  logic [REC_MISR_W-1:0] misr;
  logic write;

  cnm_rec_queue #(
      .EVT_BANKS (EVT_BANKS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (cmd_restart_r),
      .i_evt       (i_evt),
      .i_enable    (enable_r),
      .i_kind_mask (kind_mask_r),
      .i_bank_mask (bank_mask_r),
      .i_way_mask  (way_mask_r),
      .i_set_value (set_value_r),
      .i_set_mask  (set_mask_r),
      .i_trig_en   (trig_en_r),
      .i_trig_value(trig_value_r),
      .i_trig_mask (trig_mask_r),
      .i_frozen    (frozen_r),
      .i_pop       (write),
      .o_head_valid(head_valid),
      .o_head      (head),
      .o_head_seq  (head_seq),
      .o_next_seq  (next_seq),
      .o_loss_count(loss_count),
      .o_loss_seen (loss_seen),
      .o_misr      (misr)
  );

  // Trigger, post-trigger count and freeze
  logic can_write;
  logic trig_now;
  logic post_active;
  logic [REC_LIMIT_W-1:0] remaining;
  logic [REC_LIMIT_W-1:0] remaining_after;
  logic freeze_now;
  logic [WIN_W-1:0] records;
  logic [WIN_W-1:0] pre_kept;
  logic [WIN_W-1:0] window;

  assign can_write = head_valid && !frozen_r && !cmd_freeze_r;
  assign trig_now = !triggered_r && !frozen_r && (cmd_trigger_r || (can_write && head.trig));
  assign post_active = triggered_r || trig_now;
  assign remaining = trig_now ? post_r : post_left_r;
  assign write = can_write && !(post_active && remaining == '0);
  assign remaining_after = remaining - REC_LIMIT_W'(write);
  assign freeze_now = !frozen_r && (cmd_freeze_r || (post_active && remaining_after == '0));

  assign records = wrapped_r ? WIN_FULL : WIN_W'(wr_ptr_r);
  assign pre_kept = (WIN_W'(pre_r) < records) ? WIN_W'(pre_r) : records;
  assign window = triggered_r ? window_r : records;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_restart_r) begin
      frozen_r    <= 1'b0;
      triggered_r <= 1'b0;
      wrapped_r   <= 1'b0;
      wr_ptr_r    <= '0;
      window_r    <= '0;
      post_left_r <= '0;
    end else begin
      frozen_r    <= frozen_r || freeze_now;
      triggered_r <= triggered_r || trig_now;
      if (write) begin
        wr_ptr_r  <= wr_ptr_r + 1'b1;
        wrapped_r <= wrapped_r || (wr_ptr_r == PTR_LAST);
      end
      if (post_active) post_left_r <= remaining_after;
      if (trig_now) begin
        window_r <= (pre_kept + WIN_W'(write) > WIN_FULL) ? WIN_FULL : pre_kept + WIN_W'(write);
      end else if (triggered_r && write && window_r != WIN_FULL) begin
        window_r <= window_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_trigger_r <= 1'b0;
      irq_frozen_r  <= 1'b0;
    end else begin
      irq_trigger_r <= trig_now && !cmd_restart_r;
      irq_frozen_r  <= freeze_now && !cmd_restart_r;
    end
  end

  assign o_irq_trigger = irq_trigger_r;
  assign o_irq_frozen  = irq_frozen_r;

  // Record of the head entry
  rec_record_t record;

  always_comb begin
    record       = '0;
    record.seq   = head_seq;
    record.delta = head.delta;
    record.loss  = head.loss;
    if (head.loss) begin
      record.count = head.evt[REC_RUN_W-1:0];
    end else begin
      record.evt = head.evt;
    end
  end

  // Register access
  reg_rsp_t rsp_r;
  logic rd_wait_r;
  logic rd_ok_r;
  logic rd_high_r;
  logic [UNIT_REG_W-1:0] offset;
  logic accept;
  logic known;
  logic readout;
  logic readout_ok;
  logic [31:0] read_value;
  logic [REC_RECORD_W-1:0] ram_rdata;
  logic [PTR_W-1:0] ram_addr;
  logic [PTR_W-1:0] readout_addr;

  assign offset = i_reg_req.addr[UNIT_REG_W-1:0];
  assign accept = i_reg_req.valid && !rsp_r.ack && !rd_wait_r;
  assign known = offset <= REC_RD_HI;
  assign readout = accept && !i_reg_req.write && (offset == REC_RD_LO || offset == REC_RD_HI);
  assign readout_ok = frozen_r && (WIN_W'(rd_index_r) < window);
  assign readout_addr = PTR_W'(WIN_W'(wr_ptr_r) - window + WIN_W'(rd_index_r));

  always_comb begin
    read_value = '0;
    case (offset)
      REC_CTRL: begin
        read_value[REC_CTRL_ENABLE]  = enable_r;
        read_value[REC_CTRL_TRIG_EN] = trig_en_r;
      end
      REC_STATUS: begin
        read_value[REC_ST_FROZEN]              = frozen_r;
        read_value[REC_ST_TRIGGERED]           = triggered_r;
        read_value[REC_ST_WRAPPED]             = wrapped_r;
        read_value[REC_ST_LOSS]                = loss_seen;
        read_value[REC_ST_WR_PTR+:REC_LIMIT_W] = REC_LIMIT_W'(wr_ptr_r);
      end
      REC_FILTER: read_value = {way_mask_r, 8'(bank_mask_r), 8'(kind_mask_r)};
      REC_SET: read_value = {17'd0, set_mask_r, 1'b0, set_value_r};
      REC_TRIG_VAL: read_value = 32'(trig_value_r);
      REC_TRIG_MSK: read_value = 32'(trig_mask_r);
      REC_PRE: read_value = 32'(pre_r);
      REC_POST: read_value = 32'(post_r);
      REC_COUNT: read_value = {5'd0, 11'(window), 5'd0, 11'(records)};
      REC_LOSS: read_value = 32'(loss_count);
      REC_SEQ: read_value = 32'(next_seq);
      REC_MISR: read_value = misr;
      REC_RD_INDEX: read_value = 32'(rd_index_r);
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r     <= '0;
      rd_wait_r <= 1'b0;
      rd_ok_r   <= 1'b0;
      rd_high_r <= 1'b0;
    end else begin
      rsp_r <= '0;
      if (rd_wait_r) begin
        rd_wait_r <= 1'b0;
        rsp_r.ack <= 1'b1;
        rsp_r.err <= !rd_ok_r;
        if (rd_ok_r) rsp_r.rdata <= rd_high_r ? ram_rdata[63:32] : ram_rdata[31:0];
      end else if (readout) begin
        rd_wait_r <= 1'b1;
        rd_ok_r   <= readout_ok;
        rd_high_r <= offset == REC_RD_HI;
      end else if (accept) begin
        rsp_r.ack <= 1'b1;
        rsp_r.err <= !known;
        if (!i_reg_req.write && known) rsp_r.rdata <= read_value;
      end
    end
  end

  assign o_reg_rsp = rsp_r;

  // Register writes
  logic write_access;

  assign write_access = accept && i_reg_req.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      trig_en_r    <= 1'b0;
      kind_mask_r  <= '1;
      bank_mask_r  <= '1;
      way_mask_r   <= '1;
      set_value_r  <= '0;
      set_mask_r   <= '0;
      trig_value_r <= '0;
      trig_mask_r  <= '0;
      pre_r        <= '0;
      post_r       <= '0;
      rd_index_r   <= '0;
    end else if (write_access) begin
      case (offset)
        REC_CTRL: begin
          enable_r  <= i_reg_req.wdata[REC_CTRL_ENABLE];
          trig_en_r <= i_reg_req.wdata[REC_CTRL_TRIG_EN];
        end
        REC_FILTER: begin
          kind_mask_r <= i_reg_req.wdata[REC_KINDS-1:0];
          bank_mask_r <= i_reg_req.wdata[8+:EVT_BANKS];
          way_mask_r  <= i_reg_req.wdata[16+:NUM_WAYS];
        end
        REC_SET: begin
          set_value_r <= i_reg_req.wdata[SET_W-1:0];
          set_mask_r  <= i_reg_req.wdata[8+:SET_W];
        end
        REC_TRIG_VAL: trig_value_r <= i_reg_req.wdata[REC_EVT_W-1:0];
        REC_TRIG_MSK: trig_mask_r <= i_reg_req.wdata[REC_EVT_W-1:0];
        REC_PRE: pre_r <= i_reg_req.wdata[REC_LIMIT_W-1:0];
        REC_POST: post_r <= i_reg_req.wdata[REC_LIMIT_W-1:0];
        REC_RD_INDEX: rd_index_r <= i_reg_req.wdata[REC_LIMIT_W-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_trigger_r <= 1'b0;
      cmd_freeze_r  <= 1'b0;
      cmd_restart_r <= 1'b0;
    end else begin
      cmd_restart_r <= write_access && offset == REC_CTRL && i_reg_req.wdata[REC_CTRL_RESTART];
      cmd_trigger_r <= write_access && offset == REC_CTRL && i_reg_req.wdata[REC_CTRL_TRIGGER] &&
          !i_reg_req.wdata[REC_CTRL_RESTART];
      cmd_freeze_r <= write_access && offset == REC_CTRL && i_reg_req.wdata[REC_CTRL_FREEZE] &&
          !i_reg_req.wdata[REC_CTRL_RESTART];
    end
  end

  // Record RAM, written by the queue and read out while frozen
  assign ram_addr = write ? wr_ptr_r : readout_addr;

  cnm_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(REC_RECORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (write || (readout && readout_ok)),
      .i_we   (write),
      .i_addr (ram_addr),
      .i_wdata(record),
      .o_rdata(ram_rdata)
  );

`ifndef SYNTHESIS
  // Sequence numbers of written records, from 0 after each restart
  logic [REC_SEQ_W-1:0] expected_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_restart_r) begin
      expected_seq <= '0;
    end else if (write) begin
      expected_seq <= record.seq + (record.loss ? REC_SEQ_W'(record.count) : REC_SEQ_W'(1));
    end
  end

  initial begin
    assert ((RAM_DEPTH & (RAM_DEPTH - 1)) == 0 && RAM_DEPTH <= 2 ** REC_LIMIT_W)
    else $fatal(1, "cnm_recorder: RAM_DEPTH must be a power of two up to 1024");
  end

  a_records_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> record.seq == expected_seq && (!record.loss || record.count != '0));

  a_no_write_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen_r |-> !write);

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && readout && readout_ok));

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window <= WIN_FULL);

  a_post_freeze :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      triggered_r && !frozen_r && !cmd_restart_r |-> post_left_r != '0);

  // Register handshake: one-cycle acknowledge, only for a held request
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |=> !o_reg_rsp.ack);

  a_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |-> i_reg_req.valid);

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg_req.valid && !o_reg_rsp.ack |=> i_reg_req.valid && $stable(
      i_reg_req
  ));

  a_irq_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_frozen |-> frozen_r);
`endif

endmodule
