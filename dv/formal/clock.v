// Clock of the formal harnesses with gated clocks: one edge per solver step
module cnm_fml_clock (
    output clk
);
  reg last_clk = 1'b0;

  always @($global_clock) last_clk <= clk;

  assign clk = ~last_clk;
endmodule
