// Scan observation point, the parity of up to eight nets
module cnm_tp_obs #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_scan_en,
    input  logic             i_scan_in,
    output logic             o_scan_out,
    input  logic [WIDTH-1:0] i_nets
);

  logic point_q;

  always_ff @(posedge i_clk) begin
    point_q <= i_scan_en ? i_scan_in : ^i_nets;
  end

  assign o_scan_out = point_q;

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= 1 && WIDTH <= 8)
    else $fatal(1, "cnm_tp_obs: WIDTH must be 1 to 8");
  end
`endif

endmodule
