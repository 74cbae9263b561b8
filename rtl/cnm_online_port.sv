// Online state of one bank, on the data request path ahead of the bank port.
// While the bank holds the array under online test, the port knows the
// polarity of every word from the element pointer, the two side polarities
// and the current-word register, and corrects functional reads and writes of
// that array with it. Engine operations go into idle cycles, or into one
// stolen cycle once they have waited the starvation interval. A migration's
// operations on the pair's spare array go out flagged for the spare and leave
// the way's polarity state alone.
module cnm_online_port
  import cnm_pkg::*;
  import cnm_online_pkg::*;
#(
    parameter int unsigned BANK  = 0,
    parameter int unsigned DEPTH = DAT_ROWS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Data port of the bank, controller side
    input  dat_req_t   i_dat_req,
    output logic       o_dat_ready,
    output dat_rdata_t o_dat_rdata,

    // Data port of the bank port
    output dat_req_t   o_bp_req,
    output logic       o_bp_spare,
    input  logic       i_bp_ready,
    input  logic       i_bp_test_mode,
    input  dat_rdata_t i_bp_rdata,

    // Online engine
    input  onl_cmd_t i_cmd,
    output onl_rsp_t o_rsp
);

  localparam logic [ROW_W-1:0] LAST_WORD = ROW_W'(DEPTH - 1);
  localparam bit FULL_DEPTH = (DEPTH >= DAT_ROWS);

  // Slice state of the bank
  logic active_r;
  logic [WAY_W-1:0] way_r;
  logic [ROW_W-1:0] ptr_r;
  logic low_pol_r;
  logic high_pol_r;
  logic cur_pol_r;
  logic restoring_r;
  logic [ROW_W-1:0] rptr_r;
  logic rcur_pol_r;
  logic abort_r;
  logic cancel_r;
  logic [7:0] wait_ahead_r;
  logic steal_r;

  logic for_us;
  logic eng_pending;
  logic eng_go;
  logic eng_sel;
  logic func_cancel;
  logic eng_blocked;
  logic func_go;
  logic func_target;
  logic func_pol;
  logic hit;
  logic hit_current;
  logic eng_flip;
  logic eng_rflip;

  // Polarity of the addressed word. During a restore, words below the
  // restore pointer are back in true polarity and the rest keep the
  // element's polarity.
  logic addr_pol;

  always_comb begin
    if (!FULL_DEPTH && i_dat_req.addr > LAST_WORD) begin
      addr_pol = 1'b0;
    end else if (i_dat_req.addr == ptr_r) begin
      addr_pol = cur_pol_r;
    end else if (i_dat_req.addr < ptr_r) begin
      addr_pol = low_pol_r;
    end else begin
      addr_pol = high_pol_r;
    end
    if (restoring_r) begin
      if (i_dat_req.addr < rptr_r) begin
        addr_pol = 1'b0;
      end else if (i_dat_req.addr == rptr_r) begin
        addr_pol = rcur_pol_r;
      end
    end
  end

  assign for_us = (i_cmd.bank == BANK_W'(BANK));
  assign eng_pending = for_us && active_r && i_cmd.op_valid;

  // Arbitration: functional requests first, the engine in idle cycles or in
  // a stolen one. Ready drops only in a stolen cycle.
  assign o_dat_ready = i_bp_ready && !steal_r;
  assign func_go = i_dat_req.valid && o_dat_ready;
  assign eng_sel = eng_pending && (steal_r || !i_dat_req.valid);
  assign eng_go = eng_sel && i_bp_ready;

  // A write hit blocks every engine write until the next slice start, so
  // a write already on its way from the engine can never land on the
  // functional data. In a restore only the word the device wrote is blocked.
  assign eng_blocked = i_cmd.op_write && !i_cmd.op_spare &&
      (restoring_r ? (cancel_r && i_cmd.op_addr == rptr_r) : abort_r);

  assign func_target = active_r && (i_dat_req.way == way_r);
  assign func_pol = func_target && addr_pol;
  assign hit = func_go && i_dat_req.write && func_target;
  assign eng_flip = eng_go && !eng_blocked && i_cmd.op_write && !i_cmd.op_spare && !restoring_r &&
      (i_cmd.op_addr == ptr_r);
  assign eng_rflip = eng_go && !eng_blocked && i_cmd.op_write && !i_cmd.op_spare && restoring_r &&
      (i_cmd.op_addr == rptr_r);

  // Request to the bank port. The bank port gates it with its own ready, so
  // the selects here leave ready out and keep the reset input off the
  // address and write data paths.
  assign func_cancel = restoring_r && func_target && (i_dat_req.addr == rptr_r);
  assign hit_current = hit && func_cancel;

  always_comb begin
    o_bp_req = i_dat_req;
    o_bp_req.valid = i_dat_req.valid && !steal_r;
    o_bp_spare = 1'b0;
    if (i_dat_req.write) begin
      o_bp_req.wdata = i_dat_req.wdata ^ {DAT_BITS{func_pol && !func_cancel}};
    end
    if (eng_sel) begin
      o_bp_req.valid = !eng_blocked;
      o_bp_req.write = i_cmd.op_write;
      o_bp_req.way   = way_r;
      o_bp_req.addr  = i_cmd.op_addr;
      o_bp_req.wdata = i_cmd.op_wdata;
      o_bp_spare     = i_cmd.op_spare;
    end
  end

  // Slice state, dropped when an offline operation takes the bank port. The
  // bank port is also down while the supply is not nominal and under a hold,
  // outside test mode, and the slice must then stay, because the way keeps
  // its inverted words until the engine goes on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_bp_test_mode) begin
      active_r    <= 1'b0;
      restoring_r <= 1'b0;
      abort_r     <= 1'b0;
      cancel_r    <= 1'b0;
      ptr_r       <= '0;
      low_pol_r   <= 1'b0;
      high_pol_r  <= 1'b0;
      cur_pol_r   <= 1'b0;
      rptr_r      <= '0;
      rcur_pol_r  <= 1'b0;
      way_r       <= '0;
    end else begin
      if (hit && !restoring_r) begin
        abort_r <= 1'b1;
      end
      if (hit_current) begin
        rcur_pol_r <= 1'b0;
        cancel_r   <= 1'b1;
      end
      if (eng_flip) begin
        cur_pol_r <= ~cur_pol_r;
      end
      if (eng_rflip) begin
        rcur_pol_r <= ~rcur_pol_r;
      end

      if (for_us) begin
        case (i_cmd.cmd)
          PCMD_BEGIN: begin
            active_r    <= 1'b1;
            way_r       <= i_cmd.way;
            restoring_r <= 1'b0;
            abort_r     <= 1'b0;
            cancel_r    <= 1'b0;
            ptr_r       <= '0;
            low_pol_r   <= 1'b0;
            high_pol_r  <= 1'b0;
            cur_pol_r   <= 1'b0;
          end
          PCMD_ELEM: begin
            ptr_r      <= i_cmd.ptr;
            low_pol_r  <= i_cmd.low_pol;
            high_pol_r <= i_cmd.high_pol;
            cur_pol_r  <= i_cmd.cur_pol;
          end
          PCMD_STEP: begin
            ptr_r     <= i_cmd.ptr;
            cur_pol_r <= i_cmd.cur_pol;
          end
          PCMD_RESTORE: begin
            restoring_r <= 1'b1;
            rptr_r      <= i_cmd.ptr;
            rcur_pol_r  <= i_cmd.cur_pol;
            cancel_r    <= 1'b0;
          end
          PCMD_RSTEP: begin
            rptr_r     <= i_cmd.ptr;
            rcur_pol_r <= i_cmd.cur_pol;
            cancel_r   <= 1'b0;
          end
          PCMD_END: begin
            active_r    <= 1'b0;
            restoring_r <= 1'b0;
            abort_r     <= 1'b0;
            cancel_r    <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // Starvation count: after waiting the interval the engine takes the next
  // ready cycle, and never two in a row. The counter runs one ahead of the
  // cycles waited, so that the compare with the interval takes no adder. A
  // steal that meets a cycle in which the bank port is not ready is kept
  // for its next ready cycle, because the wait would otherwise pass the
  // interval once the supply is back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_ahead_r <= 8'd1;
      steal_r <= 1'b0;
    end else begin
      steal_r <= 1'b0;
      if (!eng_pending || eng_go) begin
        wait_ahead_r <= 8'd1;
      end else if (i_bp_ready) begin
        wait_ahead_r <= wait_ahead_r + 1'b1;
        if (!steal_r && (wait_ahead_r >= i_cmd.starve)) begin
          steal_r <= 1'b1;
        end
      end else begin
        steal_r <= steal_r;
      end
    end
  end

  // Read return: functional reads of the target way are corrected with the
  // polarity at the time of the read, and a pinned word is served from the
  // engine's copy of its true value
  logic rd_pol_q;
  logic rd_pin_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pol_q <= 1'b0;
      rd_pin_q <= 1'b0;
    end else begin
      rd_pol_q <= func_go && !i_dat_req.write && func_pol;
      rd_pin_q <= func_go && !i_dat_req.write && func_target && i_cmd.pin_valid && for_us &&
          (i_dat_req.addr == i_cmd.pin_addr);
    end
  end

  assign o_dat_rdata = rd_pin_q ? i_cmd.pin_data : (i_bp_rdata ^ {DAT_BITS{rd_pol_q}});

  // Engine side
  always_comb begin
    o_rsp.done    = eng_go;
    o_rsp.dropped = eng_go && eng_blocked;
    o_rsp.wr_hit  = hit;
    o_rsp.wr_current = hit_current;
    o_rsp.wr_addr = i_dat_req.addr;
    o_rsp.wr_data = i_dat_req.wdata;
    o_rsp.rdata   = i_bp_rdata;
  end

`ifndef SYNTHESIS
  // Assertions
  a_steal_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steal_r && i_bp_ready |=> !steal_r)
  else $error("online port %0d: two stolen cycles in a row", BANK);

  a_steal_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    steal_r && !i_bp_ready && eng_pending |=> steal_r)
  else $error("online port %0d: steal dropped in a cycle the bank port was not ready", BANK);

  a_ready_only_when_stolen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bp_ready && !o_dat_ready |-> steal_r)
  else $error("online port %0d: ready low outside a stolen cycle", BANK);

  // An interval lowered below the wait already counted steals the next
  // cycle, so the wait may stand above it in the cycle of the change and one more.
  a_engine_waits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eng_pending && i_bp_ready && i_cmd.starve != 0 |->
      wait_ahead_r - 8'd1 <= i_cmd.starve || $changed(
      i_cmd.starve
  ) || $past(
      $changed(i_cmd.starve)
  ))
  else $error("online port %0d: engine operation starved past the interval", BANK);

  a_test_mode_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bp_test_mode |-> !i_bp_ready)
  else $error("online port %0d: bank port ready in test mode", BANK);

  a_spare_only_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bp_spare |-> eng_sel && active_r)
  else $error("online port %0d: spare request outside an engine operation", BANK);

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(func_go && eng_go))
  else $error("online port %0d: functional and engine request in one cycle", BANK);

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eng_pending && !eng_go |=> !for_us || !i_cmd.op_valid || $stable(
      i_cmd.op_addr
  ) && $stable(
      i_cmd.op_write
  ))
  else $error("online port %0d: engine operation changed before it was taken", BANK);

  a_no_engine_write_after_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hit && !restoring_r && !(for_us && i_cmd.cmd == PCMD_BEGIN) |=>
        !(o_bp_req.valid && o_bp_req.write && eng_go && !o_bp_spare))
  else $error("online port %0d: engine write landed after a write hit", BANK);

  // Functional reads return the last functional write, whatever the online
  // engine is doing. Words are tracked from their first functional write and
  // forgotten in test mode and reset, but kept through a time that the
  // supply is not nominal or a hold.
  logic [DAT_BITS-1:0] shadow[NUM_WAYS][DEPTH];
  logic [NUM_WAYS-1:0][DEPTH-1:0] shadow_known;
  logic check_q;
  logic [DAT_BITS-1:0] expect_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_bp_test_mode) begin
      shadow_known <= '0;
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b0;
      if (func_go && (FULL_DEPTH || i_dat_req.addr <= LAST_WORD)) begin
        if (i_dat_req.write) begin
          shadow[i_dat_req.way][i_dat_req.addr] <= i_dat_req.wdata;
          shadow_known[i_dat_req.way][i_dat_req.addr] <= 1'b1;
        end else begin
          check_q  <= shadow_known[i_dat_req.way][i_dat_req.addr];
          expect_q <= shadow[i_dat_req.way][i_dat_req.addr];
        end
      end
    end
  end

  a_func_read_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_q |-> o_dat_rdata == expect_q)
  else $error("online port %0d: functional read does not return the last functional write", BANK);
`endif

endmodule
