// Cover point of the fuse controller
module cnm_cover_fuse_ctrl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_programming
);

  c_reset_in_program :
  cover property (@(posedge i_clk) !i_rst_n && i_programming);

endmodule
