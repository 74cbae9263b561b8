// Cover point of the online port
module cnm_cover_online_port (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_snoop_rmw
);

  c_snoop_rmw :
  cover property (@(posedge i_clk) i_rst_n && i_snoop_rmw);

endmodule
