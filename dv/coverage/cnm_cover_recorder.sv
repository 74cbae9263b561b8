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
