// Cover point of the online port
module cnm_cover_online_port (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_snoop_rmw
);

  c_snoop_rmw :
  cover property (@(posedge i_clk) i_rst_n && i_snoop_rmw);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

// A functional read of the word whose engine write is waiting
bind cnm_online_port cnm_cover_online_port u_cover_online_port (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_snoop_rmw(active_r && !restoring_r && eng_pending && i_cmd.op_write &&
                 i_cmd.op_addr == ptr_r && func_go && !i_dat_req.write && func_target &&
                 i_dat_req.addr == ptr_r)
);

`default_nettype wire
