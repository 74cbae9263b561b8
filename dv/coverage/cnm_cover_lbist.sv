// Cover points of the logic BIST controller
module cnm_cover_lbist (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_entry,
    input logic       i_load,
    input logic       i_gap_capture,
    input logic       i_capture,
    input logic       i_gap_load,
    input logic       i_unload,
    input logic       i_end,
    input logic       i_check,
    input logic       i_second_run,
    input logic       i_reset_pulse,
    input logic       i_load_done,
    input logic [1:0] i_div,
    input logic       i_capture_done,
    input logic [1:0] i_captures,
    input logic       i_second,
    input logic       i_match,
    input logic       i_repeat
);

  // A random start state can look like any phase, so the reset points
  // count only after a first reset
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
  end

  // Reset in each phase
  c_lbist_reset_entry :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_entry);

  c_lbist_reset_load :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_load);

  c_lbist_reset_gap_capture :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_gap_capture);

  c_lbist_reset_capture :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_capture);

  c_lbist_reset_gap_load :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_gap_load);

  c_lbist_reset_unload :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_unload);

  c_lbist_reset_end :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_end);

  c_lbist_reset_check :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_check);

  c_lbist_reset_second_run :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_second_run);

  c_lbist_reset_pulse :
  cover property (@(posedge i_clk) reset_seen && !i_rst_n && i_reset_pulse);

  // Every shift divider, at the end of a load
  c_lbist_div_1 :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_load_done && i_div == 2'd0);

  c_lbist_div_2 :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_load_done && i_div == 2'd1);

  c_lbist_div_4 :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_load_done && i_div == 2'd2);

  c_lbist_div_8 :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_load_done && i_div == 2'd3);

  // One and two capture pulses, at the last one
  c_lbist_captures_1 :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_capture_done && i_captures == 2'd1);

  c_lbist_captures_2 :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_capture_done && i_captures == 2'd2);

  // Outcomes, in the check cycle that decides them
  c_lbist_pass :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_check && !i_second && i_match);

  c_lbist_fail :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_check && !i_second && !i_match &&
                  !i_repeat);

  c_lbist_hard :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_check && i_second && i_match);

  c_lbist_unstable :
  cover property (@(posedge i_clk) reset_seen && i_rst_n && i_check && i_second && !i_match);

endmodule

// Idle values of the controller outputs outside a session, the simulation
// form of the formal proof. A session runs from its start to its done, and a
// reset edge ends it.
module cnm_assert_lbist_idle (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [ 7:0] i_rst_len,
    input logic        i_start,
    input logic        i_done,
    input logic        i_test_mode,
    input logic        i_clk_en,
    input logic        i_scan_en,
    input logic        i_tp_en,
    input logic [31:0] i_scan_in,
    input logic        i_cc_rst
);

  logic reset_seen;
  logic no_session;
  logic since_reset;
  logic [7:0] reset_age;

  initial reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen  <= 1'b1;
      no_session  <= 1'b1;
      since_reset <= 1'b1;
      reset_age   <= '0;
    end else begin
      if (i_start) begin
        no_session  <= 1'b0;
        since_reset <= 1'b0;
      end else if (i_done) begin
        no_session  <= 1'b1;
        since_reset <= 1'b0;
      end
      if (reset_age < i_rst_len) reset_age <= reset_age + 8'd1;
    end
  end

  a_lbist_idle_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
    no_session |-> i_clk_en && !i_test_mode && !i_scan_en && !i_tp_en)
  else $error("lbist: controller outputs not idle outside a session");

  a_lbist_idle_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
    no_session |-> i_cc_rst == (since_reset && reset_age < i_rst_len))
  else $error("lbist: controller reset outside the reset hold or a session's pulse");

  a_lbist_idle_scan_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
    no_session && since_reset |-> i_scan_in == '0)
  else $error("lbist: scan input not 0 after reset");

  a_lbist_idle_scan_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) no_session && $past(
      no_session
  ) && $past(
      i_rst_n
  ) |-> $stable(
      i_scan_in
  ))
  else $error("lbist: scan input moved outside a session");

  a_lbist_reset_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
    i_cc_rst |-> i_clk_en && !i_test_mode && !i_scan_en && !i_tp_en)
  else $error("lbist: controller reset with test outputs active");

  a_lbist_done_in_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) i_done |-> i_cc_rst)
  else $error("lbist: done outside the controller reset pulse");

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_lbist cnm_cover_lbist u_cover_lbist (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_entry       (state_r == ST_ENTRY),
    .i_load        (state_r == ST_LOAD && patterns_left_r != '0),
    .i_gap_capture (state_r == ST_GAP_CAPTURE),
    .i_capture     (state_r == ST_CAPTURE),
    .i_gap_load    (state_r == ST_GAP_LOAD),
    .i_unload      (state_r == ST_LOAD && patterns_left_r == '0),
    .i_end         (state_r == ST_END),
    .i_check       (state_r == ST_CHECK),
    .i_second_run  (second_run_r && !(state_r inside {ST_RST_HOLD, ST_IDLE, ST_RESET})),
    .i_reset_pulse (state_r == ST_RESET),
    .i_load_done   (state_r == ST_LOAD && state_nxt != ST_LOAD),
    .i_div         (run_div_r),
    .i_capture_done(state_r == ST_CAPTURE && count_zero),
    .i_captures    (run_captures_r),
    .i_second      (second_run_r),
    .i_match       (match_r),
    .i_repeat      (run_repeat_r)
);

bind cnm_lbist cnm_assert_lbist_idle u_assert_lbist_idle (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rst_len  (RESET_CFG.ctrl.rst_len),
    .i_start    (i_start),
    .i_done     (o_done),
    .i_test_mode(o_cc_test_mode),
    .i_clk_en   (o_cc_clk_en),
    .i_scan_en  (o_cc_scan_en),
    .i_tp_en    (o_cc_tp_en),
    .i_scan_in  (o_cc_scan_in),
    .i_cc_rst   (o_cc_rst)
);

`default_nettype wire
