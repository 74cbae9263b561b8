// Integrated clock gate, synthesis view on the ASAP7 cell
module cnm_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    output logic o_gclk
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (1'b0),
      .GCLK(o_gclk)
  );

endmodule
