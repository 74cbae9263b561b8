// Fixed-priority arbiter of the register bus, requester 0 first
module cnm_reg_arb
  import cnm_pkg::*;
#(
    parameter int unsigned NUM_REQ = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t [NUM_REQ-1:0] i_req,
    output reg_rsp_t [NUM_REQ-1:0] o_rsp,

    output reg_req_t o_req,
    input  reg_rsp_t i_rsp
);

  localparam int unsigned OWNER_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1;

  logic busy_r;
  logic [OWNER_W-1:0] owner_r;

  logic any_valid;
  logic [OWNER_W-1:0] pick;

  // Lowest index wins
  always_comb begin
    any_valid = 1'b0;
    pick      = '0;
    for (int i = NUM_REQ - 1; i >= 0; i--) begin
      if (i_req[i].valid) begin
        any_valid = 1'b1;
        pick      = OWNER_W'(i);
      end
    end
  end

  // The winner keeps its access on the bus until the register file acks it,
  // so every access runs alone from take to ack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (!busy_r && any_valid) begin
      busy_r <= 1'b1;
    end else if (busy_r && i_rsp.ack) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!busy_r && any_valid) begin
      owner_r <= pick;
    end
  end

  always_comb begin
    o_req       = i_req[owner_r];
    o_req.valid = busy_r;
  end

  always_comb begin
    for (int i = 0; i < NUM_REQ; i++) begin
      o_rsp[i]     = i_rsp;
      o_rsp[i].ack = i_rsp.ack && busy_r && (owner_r == OWNER_W'(i));
    end
  end

  // Assertions
  property p_ack_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_rsp.ack |-> busy_r;
  endproperty
  a_ack_in_access :
  assert property (p_ack_in_access);

  property p_out_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_req.valid && !i_rsp.ack |=> o_req.valid && $stable(
        o_req
    );
  endproperty
  a_out_held :
  assert property (p_out_held);

  property p_owner_requests;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> i_req[owner_r].valid;
  endproperty
  a_owner_requests :
  assert property (p_owner_requests);

endmodule
