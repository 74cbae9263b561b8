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
