// Multiple-input signature register of any width and polynomial
module cnm_misr #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] POLY = 32'h8020_0003,
    parameter logic [WIDTH-1:0] SEED = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_seed,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_state
);

  logic [WIDTH-1:0] state_r;
  logic [WIDTH-1:0] state_nxt;
  logic feedback;

  // Stage 1 takes the tapped stages and y0, stage i takes q(i-1) and y(i-1)
  assign feedback  = ^(state_r & POLY);
  assign state_nxt = {state_r[WIDTH-2:0], feedback} ^ i_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEED;
    end else if (i_load) begin
      state_r <= i_seed;
    end else if (i_en) begin
      state_r <= state_nxt;
    end
  end

  assign o_state = state_r;

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= 2 && POLY[WIDTH-1])
    else $fatal(1, "cnm_misr: the polynomial needs its x^WIDTH term");
  end

  a_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && !i_load |-> !$isunknown(i_data));
`endif

endmodule
