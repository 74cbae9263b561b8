// Cover points of the scheduler
module cnm_cover_sched (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_session_start,
    input logic [5:0] i_budget,
    input logic       i_lbist_accept,
    input logic       i_lbist_poweron,
    input logic       i_lbist_start,
    input logic       i_onl_stop
);

  c_budget_1 :
  cover property (@(posedge i_clk) i_rst_n && i_session_start && i_budget == 6'd1);

  c_budget_16 :
  cover property (@(posedge i_clk) i_rst_n && i_session_start && i_budget == 6'd16);

  c_budget_32 :
  cover property (@(posedge i_clk) i_rst_n && i_session_start && i_budget == 6'd32);

  c_lbist_command :
  cover property (@(posedge i_clk) i_rst_n && i_lbist_accept && !i_lbist_poweron);

  c_lbist_poweron :
  cover property (@(posedge i_clk) i_rst_n && i_lbist_accept && i_lbist_poweron);

  c_lbist_after_slice :
  cover property (@(posedge i_clk) i_rst_n && i_lbist_start && $past(i_onl_stop));

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_sched cnm_cover_sched u_cover_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_session_start(o_march_start),
    .i_budget       (6'(budget_q)),
    .i_lbist_accept (o_lbist_accept),
    .i_lbist_poweron(o_lbist_poweron),
    .i_lbist_start  (o_lbist_start),
    .i_onl_stop     (o_onl_stop)
);

`default_nettype wire
