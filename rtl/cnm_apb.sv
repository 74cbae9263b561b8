// APB4 slave of the field build. A transfer is checked in its setup phase and
// then issued as one access on the register bus, with PREADY held low until
// the register file answers. Partial strobes, unprivileged writes and
// unaligned addresses are refused with PSLVERR and never reach the bus.
module cnm_apb
  import cnm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  apb_req_t i_apb,
    output apb_rsp_t o_apb,

    output reg_req_t o_reg_req,
    input  reg_rsp_t i_reg_rsp
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_BUS  = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  localparam int unsigned PPROT_PRIV = 0;
  localparam logic [3:0] STRB_FULL = 4'hF;

  apb_state_e state_r;
  logic pready_r;
  logic pslverr_r;
  logic [31:0] prdata_r;
  reg_req_t req_r;

  logic setup;
  logic stale;
  logic refuse;

  assign setup = i_apb.psel && !i_apb.penable;

  // An access phase with no setup phase seen began while we were in reset
  assign stale = i_apb.psel && i_apb.penable;

  assign refuse = (i_apb.paddr[1:0] != 2'b00) ||
                  (i_apb.pwrite && i_apb.pstrb != STRB_FULL) ||
                  (i_apb.pwrite && !i_apb.pprot[PPROT_PRIV]);

  // Transfer sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= APB_IDLE;
      req_r.valid <= 1'b0;
      pready_r    <= 1'b0;
      pslverr_r   <= 1'b0;
    end else begin
      unique case (state_r)
        APB_IDLE: begin
          if (stale || (setup && refuse)) begin
            pready_r  <= 1'b1;
            pslverr_r <= 1'b1;
            state_r   <= APB_DONE;
          end else if (setup) begin
            req_r.valid <= 1'b1;
            state_r     <= APB_BUS;
          end
        end
        APB_BUS: begin
          if (i_reg_rsp.ack) begin
            req_r.valid <= 1'b0;
            pready_r    <= 1'b1;
            pslverr_r   <= i_reg_rsp.err;
            state_r     <= APB_DONE;
          end
        end
        default: begin
          pready_r  <= 1'b0;
          pslverr_r <= 1'b0;
          state_r   <= APB_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == APB_IDLE && setup) begin
      req_r.write <= i_apb.pwrite;
      req_r.addr  <= i_apb.paddr[APB_ADDR_W-1:2];
      req_r.wdata <= i_apb.pwdata;
    end
  end

  // Read data only for a read that completed without error
  always_ff @(posedge i_clk) begin
    if (state_r == APB_BUS && i_reg_rsp.ack && !req_r.write && !i_reg_rsp.err) begin
      prdata_r <= i_reg_rsp.rdata;
    end else if (state_r == APB_IDLE) begin
      prdata_r <= '0;
    end
  end

  assign o_reg_req     = req_r;
  // A completion registered at the last edge before reset is withdrawn in the
  // first reset cycle, so no transfer ends while the logic behind it is reset
  assign o_apb.pready  = pready_r & i_rst_n;
  assign o_apb.pslverr = pslverr_r & i_rst_n;
  assign o_apb.prdata  = prdata_r;

  // Assertions
  property p_ready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb.pready |-> i_apb.psel && i_apb.penable;
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access);

  property p_ready_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb.pready |=> !o_apb.pready;
  endproperty
  a_ready_one_cycle :
  assert property (p_ready_one_cycle);

  property p_master_holds;
    @(posedge i_clk) disable iff (!i_rst_n) i_apb.psel && !o_apb.pready && state_r != APB_IDLE |=> i_apb.psel && i_apb.penable && $stable(
        {i_apb.pwrite, i_apb.paddr, i_apb.pwdata, i_apb.pstrb, i_apb.pprot}
    );
  endproperty
  a_master_holds :
  assert property (p_master_holds);

  property p_bus_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_req.valid && !i_reg_rsp.ack |=> o_reg_req.valid && $stable(
        o_reg_req
    );
  endproperty
  a_bus_held :
  assert property (p_bus_held);

  property p_ack_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg_rsp.ack |-> o_reg_req.valid;
  endproperty
  a_ack_in_access :
  assert property (p_ack_in_access);

  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_apb.pready;
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);

  property p_slverr_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb.pslverr |-> o_apb.pready;
  endproperty
  a_slverr_with_ready :
  assert property (p_slverr_with_ready);

endmodule
