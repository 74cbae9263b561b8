// Cover points of the redundancy analysis
module cnm_cover_ra (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_spare_row_fault,
    input logic i_unrepairable
);

  c_spare_row_fault :
  cover property (@(posedge i_clk) i_rst_n && i_spare_row_fault);

  c_unrepairable :
  cover property (@(posedge i_clk) i_rst_n && i_unrepairable);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_ra cnm_cover_ra u_cover_ra (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_spare_row_fault(i_evt.valid && !i_evt.col_mr &&
                       i_evt.row >= ((i_type == ARR_DAT) ? cnm_pkg::DAT_ROWS : cnm_pkg::TAG_ROWS)),
    .i_unrepairable   (o_unrep)
);

`default_nettype wire
