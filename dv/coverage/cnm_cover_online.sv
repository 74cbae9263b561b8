// Cover point of the online engine
module cnm_cover_online (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_lock_timeout
);

  c_lock_timeout :
  cover property (@(posedge i_clk) i_rst_n && i_lock_timeout);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_online cnm_cover_online u_cover_online (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_lock_timeout(log_valid_r && log_r.kind == LOG_LOCK_TIMEOUT)
);

`default_nettype wire
