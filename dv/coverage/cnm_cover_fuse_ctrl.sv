// Cover points of the fuse controller
module cnm_cover_fuse_ctrl (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_programming,
    input logic i_map_record
);

  c_reset_in_program :
  cover property (@(posedge i_clk) !i_rst_n && i_programming);

  c_reset_in_map_program :
  cover property (@(posedge i_clk) !i_rst_n && i_programming && i_map_record);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_fuse_ctrl cnm_cover_fuse_ctrl u_cover_fuse_ctrl (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_programming(state_r inside {ST_PROG_CRC, ST_PROG_SLOT, ST_PROG_BIT,
                                   ST_VERIFY, ST_SEAL, ST_SEAL_VERIFY}),
    .i_map_record (scan_map)
);

`default_nettype wire
