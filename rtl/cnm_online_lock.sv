// Way lock handshake of the online engine with the cache controller. The
// request rises only while the grant is low, so a grant always answers this
// request. After a release or a timeout the request stays low for two cycles
// at least, and until the grant has been seen low.
module cnm_online_lock
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_en,

    // Slice control
    input  logic [BANK_W-1:0] i_bank,
    input  logic [ WAY_W-1:0] i_way,
    input  logic              i_wait,
    input  logic              i_release,
    input  logic [      23:0] i_timeout,
    output logic              o_req,
    output logic              o_locked,
    output logic              o_gnt,
    output logic              o_timeout,

    // Lock ports of the banks
    output lock_req_t [NUM_BANKS-1:0] o_lock_req,
    input  logic      [NUM_BANKS-1:0] i_lock_gnt
);

  logic req_r;
  logic locked_r;
  logic [23:0] cnt_r;
  logic [1:0] quiet_r;
  logic gnt_low_seen_r;
  logic may_rise;

  assign o_gnt = i_lock_gnt[i_bank];
  assign o_req = req_r;
  assign o_locked = locked_r;
  assign o_timeout = req_r && !locked_r && (cnt_r + 24'd1 >= i_timeout);
  assign may_rise = !req_r && (quiet_r != '0) && (gnt_low_seen_r || !o_gnt);

  // Request and grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_func_en) begin
      req_r <= 1'b0;
      locked_r <= 1'b0;
    end else if (i_wait) begin
      if (!req_r) begin
        req_r <= may_rise;
      end else if (o_gnt) begin
        locked_r <= 1'b1;
      end else if (o_timeout) begin
        req_r <= 1'b0;
      end
    end else if (i_release) begin
      req_r <= 1'b0;
      locked_r <= 1'b0;
    end
  end

  // Timer, counted from the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !req_r) begin
      cnt_r <= '0;
    end else if (cnt_r != '1) begin
      cnt_r <= cnt_r + 1'b1;
    end
  end

  // Quiet time after a release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 2'd2;
      gnt_low_seen_r <= 1'b1;
    end else if (req_r) begin
      quiet_r <= '0;
      gnt_low_seen_r <= 1'b0;
    end else begin
      if (quiet_r != 2'd2) begin
        quiet_r <= quiet_r + 2'd1;
      end
      if (quiet_r != '0 && !o_gnt) begin
        gnt_low_seen_r <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_lock_req[b].req = req_r && (i_bank == BANK_W'(b));
      o_lock_req[b].way = i_way;
    end
  end

`ifndef SYNTHESIS
  // Assertions. A timeout lowered below the time already waited drops the
  // request one cycle later, so the count may pass it in the cycle of the change.
  a_lock_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    req_r && !locked_r |-> cnt_r < i_timeout || $changed(
      i_timeout
  ))
  else $error("online: lock request held past the timeout");

  a_lock_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(req_r) |=> !req_r)
  else $error("online: lock request low for less than two cycles");

  a_lock_way_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r |=> !req_r || $stable(
      i_bank
  ) && $stable(
      i_way
  ))
  else $error("online: locked way changed while requested");

  a_locked_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |-> req_r)
  else $error("online: lock held without a request");
`endif

endmodule
