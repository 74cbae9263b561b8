// Scan-loaded control point, OR or AND type
module cnm_tp_ctrl #(
    parameter bit OR_TYPE = 1'b1
) (
    input  logic i_clk,
    input  logic i_scan_en,
    input  logic i_scan_in,
    output logic o_scan_out,
    input  logic i_tp_en,
    input  logic i_net,
    output logic o_net
);

  logic point_q;
  logic force_net;

  // The flop holds outside scan, so only a load changes it
  always_ff @(posedge i_clk) begin
    point_q <= i_scan_en ? i_scan_in : point_q;
  end

  assign force_net = i_tp_en & point_q;

  if (OR_TYPE) begin : g_or
    assign o_net = i_net | force_net;
  end else begin : g_and
    assign o_net = i_net & ~force_net;
  end

  assign o_scan_out = point_q;

endmodule
