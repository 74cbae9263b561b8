// Cover points of the online March sequencer
module cnm_cover_online_seq (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_test_hit,
    input logic [1:0] i_alg,
    input logic [2:0] i_elem,
    input logic       i_past_half
);

  logic abort;

  assign abort = i_rst_n && i_test_hit;

  c_write_half :
  cover property (@(posedge i_clk) abort && i_elem == 3'd0 && i_past_half);

  // Aborts in every element of the transparent algorithms. Dropping the
  // initial write leaves March B with four elements, not five.
  c_abort_mats_e0 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd0 && i_elem == 3'd0);
  c_abort_mats_e1 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd0 && i_elem == 3'd1);
  c_abort_marchx_e0 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd1 && i_elem == 3'd0);
  c_abort_marchx_e1 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd1 && i_elem == 3'd1);
  c_abort_marchx_e2 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd1 && i_elem == 3'd2);
  c_abort_marchc_e0 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd2 && i_elem == 3'd0);
  c_abort_marchc_e1 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd2 && i_elem == 3'd1);
  c_abort_marchc_e2 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd2 && i_elem == 3'd2);
  c_abort_marchc_e3 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd2 && i_elem == 3'd3);
  c_abort_marchc_e4 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd2 && i_elem == 3'd4);
  c_abort_marchb_e0 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd3 && i_elem == 3'd0);
  c_abort_marchb_e1 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd3 && i_elem == 3'd1);
  c_abort_marchb_e2 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd3 && i_elem == 3'd2);
  c_abort_marchb_e3 :
  cover property (@(posedge i_clk) abort && i_alg == 2'd3 && i_elem == 3'd3);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_online_seq cnm_cover_online_seq u_cover_online_seq (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_test_hit (hit_q && i_state == ONL_TEST),
    .i_alg      (i_alg),
    .i_elem     (elem_r),
    .i_past_half(addr_r > (LAST_WORD >> 1))
);

`default_nettype wire
