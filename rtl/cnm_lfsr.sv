// Fibonacci LFSR of any width and polynomial, feedback into q1
module cnm_lfsr #(
    parameter int unsigned WIDTH = 4,
    parameter logic [WIDTH-1:0] POLY = 4'b1100,
    parameter logic [WIDTH-1:0] SEED = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_seed,
    input  logic             i_en,
    output logic [WIDTH-1:0] o_state
);

  logic [WIDTH-1:0] state_r;
  logic [WIDTH-1:0] state_nxt;
  logic feedback;

  // q1 takes the XOR of the tapped stages, q(i) takes q(i-1)
  assign feedback  = ^(state_r & POLY);
  assign state_nxt = {state_r[WIDTH-2:0], feedback};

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
    else $fatal(1, "cnm_lfsr: the polynomial needs its x^WIDTH term");
  end

  // A nonzero state never steps to zero
  a_no_lockup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && !i_load && (state_r != '0) |=> (state_r != '0));
`endif

endmodule
