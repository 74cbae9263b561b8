// Supply handshakes with the power controller. The screen request follows the
// March engine's low-voltage request, and the hold acknowledge answers the
// power controller's hold request once the scheduler has the arrays idle. One
// counter times whichever wait for the synchronized acknowledge is open, and
// every state in which the array supply may be away from nominal sets the
// registered not-nominal flag. The factory build has no supply pins and only
// answers the engine one cycle after its request.
module cnm_ret_ctrl
  import cnm_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_FIELD
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Power controller pins
    output logic                     o_ret_req,
    output logic [  RET_LEVEL_W-1:0] o_ret_level,
    input  logic                     i_ret_ack,
    input  logic                     i_pm_hold_req,
    output logic                     o_pm_hold_ack,
    // Engine's low-voltage pause
    input  logic                     i_lv_req,
    input  logic [  RET_LEVEL_W-1:0] i_lv_level,
    output logic                     o_lv_ack,
    input  logic [RET_TIMEOUT_W-1:0] i_timeout,
    // Errors
    output logic                     o_err,
    output ret_cause_e               o_err_cause,
    // Hold
    output logic                     o_hold_req,
    input  logic                     i_hold_ready,
    // State
    output logic                     o_not_nominal,
    output logic                     o_ack_sync
);

  if (BUILD == BUILD_FIELD) begin : g_field
    // Synchronizers
    logic ack_sync;
    logic hold_sync;

    cnm_sync u_sync_ack (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_ret_ack),
        .o_q    (ack_sync)
    );

    cnm_sync u_sync_hold (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_pm_hold_req),
        .o_q    (hold_sync)
    );

    logic                     req_q;
    logic [  RET_LEVEL_W-1:0] level_q;
    logic                     hold_ack_q;
    logic                     ack_prev_q;
    logic                     settling_q;
    logic                     fall_q;
    logic                     block_q;
    logic                     not_nominal_q;
    logic [RET_TIMEOUT_W-1:0] wait_q;

    logic                     req_nxt;
    logic                     hold_ack_nxt;
    logic                     settling_nxt;
    logic                     fall_nxt;
    logic                     block_nxt;
    logic                     not_nominal_nxt;
    logic [RET_TIMEOUT_W-1:0] wait_nxt;

    // Open waits. The fall flag is armed by a request that falls
    // acknowledged and, while the hold is acknowledged, by the hold request,
    // so a fall timeout after a hold release shares it.
    logic rise_wait;
    logic fall_wait;
    logic settle_wait;
    logic expired;
    logic settle_done;

    assign rise_wait = req_q && !ack_sync;
    assign fall_wait = fall_q && ack_sync && !(hold_ack_q && hold_sync);
    assign settle_wait = settling_q && !ack_sync;
    assign expired = (wait_q >= i_timeout);
    assign settle_done = settle_wait && (wait_q[5:0] == 6'(RET_ACK_MAX - 1));

    // Errors
    logic err_rise;
    logic err_fall;
    logic err_withdraw;
    logic err_spurious;
    logic err_any;

    assign err_rise = rise_wait && expired;
    assign err_fall = fall_wait && expired;
    assign err_withdraw = req_q && ack_prev_q && !ack_sync;
    assign err_spurious = ack_sync && !ack_prev_q && !req_q && !hold_ack_q && !settling_q;
    assign err_any = err_rise || err_fall || err_withdraw || err_spurious;

    always_comb begin
      o_err_cause = RET_CAUSE_NONE;
      if (err_withdraw) o_err_cause = RET_CAUSE_WITHDRAW;
      else if (err_rise) o_err_cause = RET_CAUSE_RISE;
      else if (err_fall) o_err_cause = RET_CAUSE_FALL;
      else if (err_spurious) o_err_cause = RET_CAUSE_SPURIOUS;
    end

    // Screen request. After an error it stays low until the engine has
    // dropped its request and the supply is nominal again, because the
    // engine is stopped a little later than the error. It also stays low
    // while the subsystem is settling or the hold is acknowledged, because
    // an acknowledge seen then may answer an older request or the hold, and
    // the one wait counter is timing that.
    assign req_nxt = i_lv_req && !block_q && !err_any && !settling_q && !hold_ack_q;
    assign block_nxt = (block_q || err_any) && (i_lv_req || not_nominal_q);

    // Settling, from a request that falls while the acknowledge is low
    assign settling_nxt = (req_q && !req_nxt && !ack_sync) || (settling_q && !settle_done);

    assign fall_nxt = (req_q && !req_nxt && ack_sync) || (hold_ack_q && hold_sync) ||
        (fall_q && ack_sync && !err_fall);

    // Hold acknowledge
    always_comb begin
      if (hold_ack_q) begin
        hold_ack_nxt = hold_sync || ack_sync;
      end else begin
        hold_ack_nxt = hold_sync && i_hold_ready && !i_lv_req && !req_q && !settling_q && !ack_sync;
      end
    end

    // Wait counter, cleared in every cycle without an open wait and when the
    // request changes
    assign wait_nxt = ((rise_wait || fall_wait || settle_wait) && (req_q == req_nxt)) ?
        wait_q + RET_TIMEOUT_W'(1) : '0;

    assign not_nominal_nxt = req_nxt || hold_ack_nxt || settling_nxt || ack_sync;

    // The reset leaves the subsystem settling, because a request may have
    // been pending
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_q <= 1'b0;
        level_q <= '0;
        hold_ack_q <= 1'b0;
        ack_prev_q <= 1'b0;
        settling_q <= 1'b1;
        fall_q <= 1'b0;
        block_q <= 1'b0;
        not_nominal_q <= 1'b1;
        wait_q <= '0;
      end else begin
        req_q <= req_nxt;
        if (req_nxt && !req_q) level_q <= i_lv_level;
        hold_ack_q <= hold_ack_nxt;
        ack_prev_q <= ack_sync;
        settling_q <= settling_nxt;
        fall_q <= fall_nxt;
        block_q <= block_nxt;
        not_nominal_q <= not_nominal_nxt;
        wait_q <= wait_nxt;
      end
    end

    assign o_ret_req = req_q;
    assign o_ret_level = level_q;
    assign o_pm_hold_ack = hold_ack_q;
    assign o_lv_ack = ack_sync;
    assign o_err = err_any;
    assign o_hold_req = hold_sync;
    assign o_not_nominal = not_nominal_q;
    assign o_ack_sync = ack_sync;

    // Assertions
`ifndef SYNTHESIS
    a_level_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_req && $past(o_ret_req) |-> $stable(o_ret_level))
      else $error("retention level changed under a high request");

    a_req_fall : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(o_ret_req) |-> !$past(i_lv_req) || $past(o_err))
      else $error("screen request fell with the engine's request and no error");

    a_req_rise : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(o_ret_req) |-> $past(i_lv_req))
      else $error("screen request rose without the engine's request");

    a_flag_req_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_req || o_pm_hold_ack || settling_q |-> o_not_nominal)
      else $error("not-nominal flag low under a request, a hold or settling");

    // A spurious acknowledge reaches the flag one cycle late
    a_flag_ack : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_sync && !err_spurious |-> o_not_nominal)
      else $error("not-nominal flag low under a high acknowledge");


    a_no_req_settling : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settling_q |-> !o_ret_req)
      else $error("screen request while settling");

    a_no_req_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pm_hold_ack |-> !i_lv_req && !o_ret_req)
      else $error("low-voltage request while the hold is acknowledged");

    a_hold_rise : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(o_pm_hold_ack) |-> $past(hold_sync && i_hold_ready))
      else $error("hold acknowledged without a ready hold request");

    a_hold_fall : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(o_pm_hold_ack) |-> $past(!hold_sync && !ack_sync))
      else $error("hold acknowledge dropped before the supply was back");

    a_one_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({rise_wait, fall_wait, settle_wait}))
      else $error("two acknowledge waits share the counter");

    a_settle_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settle_wait |-> wait_q < RET_TIMEOUT_W'(RET_ACK_MAX))
      else $error("settling count past its limit");

    a_err_cause : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err |-> o_err_cause != RET_CAUSE_NONE)
      else $error("error without a cause");
`endif

  end else begin : g_factory
    // The engine's pause becomes a plain pause: the acknowledge rises one
    // cycle after the request and falls one cycle after it
    logic lv_ack_q;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lv_ack_q <= 1'b0;
      end else begin
        lv_ack_q <= i_lv_req;
      end
    end

    assign o_ret_req = 1'b0;
    assign o_ret_level = '0;
    assign o_pm_hold_ack = 1'b0;
    assign o_lv_ack = lv_ack_q;
    assign o_err = 1'b0;
    assign o_err_cause = RET_CAUSE_NONE;
    assign o_hold_req = 1'b0;
    assign o_not_nominal = 1'b0;
    assign o_ack_sync = 1'b0;

    logic unused_pins;

    assign unused_pins = ^{i_ret_ack, i_pm_hold_req, i_lv_level, i_timeout, i_hold_ready};

`ifndef SYNTHESIS
    a_ack_follows : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lv_ack == $past(i_lv_req))
      else $error("factory acknowledge does not follow the request");
`endif
  end

endmodule
