// Cover points of the recorder
module cnm_cover_recorder (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wrap_write,
    input logic i_freeze,
    input logic i_trigger,
    input logic i_loss_head
);

  c_wrap_on_freeze :
  cover property (@(posedge i_clk) i_rst_n && i_wrap_write && i_freeze);

  c_loss_at_trigger :
  cover property (@(posedge i_clk) i_rst_n && i_trigger && i_loss_head);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_recorder cnm_cover_recorder u_cover_recorder (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wrap_write(write && wr_ptr_r == PTR_LAST),
    .i_freeze    (freeze_now),
    .i_trigger   (trig_now),
    .i_loss_head (can_write && head.loss)
);

`default_nettype wire
