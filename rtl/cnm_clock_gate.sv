// Integrated clock gate, behavioural view for simulation
module cnm_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    output logic o_gclk
);

  // Enable latch, transparent while the clock is low
  logic en_latched;

  always_latch begin
    if (!i_clk) begin
      en_latched = i_en;
    end
  end

  assign o_gclk = i_clk & en_latched;

endmodule
