// Four-phase request/acknowledge crossing from the TAP on tck to the register
// bus on clk. The tck side holds the access in flops while req is high, the
// clk side issues it once on the register bus and raises ack with the read
// data and error, and each side drops its handshake signal after seeing the
// other's. A reset of either domain is seen by the other through a synchronized
// flag, so an access is never issued into or out of logic that is in reset.
module cnm_tck_cdc
  import cnm_pkg::*;
(
  // tck domain
  input  logic                    i_tck,
  // TRST* resets the request flop asynchronously and the rest synchronously
  // verilator lint_off SYNCASYNCNET
  input  logic                    i_trst_n,
  input  logic                    i_tap_reset,
  // verilator lint_on SYNCASYNCNET
  input  logic                    i_acc_valid,
  input  logic                    i_acc_write,
  input  logic [  REG_ADDR_W-1:0] i_acc_addr,
  input  logic [            31:0] i_acc_wdata,
  output logic [TAP_STATUS_W-1:0] o_acc_status,
  output logic [            31:0] o_acc_rdata,

  // clk domain
  input  logic     i_clk,
  input  logic     i_rst_n,
  output reg_req_t o_reg_req,
  input  reg_rsp_t i_reg_rsp
);

  typedef enum logic [1:0] {
    CLK_IDLE  = 2'd0,
    CLK_ISSUE = 2'd1,
    CLK_ACK   = 2'd2,
    CLK_DRAIN = 2'd3
  } clk_state_e;

  // Cycles of tck with the clk side seen in reset before a request is
  // abandoned. It covers the flag's own delay after rst_n rises, so an access
  // started just after the reset ends is carried out and not refused.
  localparam int unsigned DOWN_LIMIT = 8;
  localparam int unsigned DOWN_W = $clog2(DOWN_LIMIT + 1);

  // tck side
  logic req_r;
  logic [DOWN_W-1:0] down_count_r;
  logic write_r;
  logic [REG_ADDR_W-1:0] addr_r;
  logic [31:0] wdata_r;
  logic done_r;
  logic err_r;
  logic [31:0] rdata_tck_r;
  logic ack_tck;
  logic clk_up_tck;
  logic busy;
  logic accept;
  logic refuse;
  logic complete;
  logic abort;

  // clk side
  clk_state_e state_r;
  logic [1:0] up_r;
  logic armed_r;
  logic ack_r;
  reg_req_t reg_req_r;
  logic [31:0] rdata_clk_r;
  logic err_clk_r;
  logic req_clk;
  logic tck_up_clk;
  logic settled;
  logic new_req;

  // Test-Logic-Reset clears the tck side like TRST*, so a TAP that powered up
  // without TRST* is clean once TMS has been held high
  logic tck_rst_n;

  assign tck_rst_n = i_trst_n && !i_tap_reset;

  // Synchronizers into tck
  cnm_sync u_sync_ack (
    .i_clk  (i_tck),
    .i_rst_n(tck_rst_n),
    .i_d    (ack_r),
    .o_q    (ack_tck)
  );

  cnm_sync u_sync_clk_up (
    .i_clk  (i_tck),
    .i_rst_n(tck_rst_n),
    .i_d    (up_r[1]),
    .o_q    (clk_up_tck)
  );

  // tck handshake
  assign busy     = req_r || ack_tck;
  assign accept   = i_acc_valid && !busy;
  assign refuse   = i_acc_valid && busy;
  assign complete = req_r && ack_tck;
  assign abort    = req_r && !ack_tck && !clk_up_tck && (down_count_r == DOWN_W'(DOWN_LIMIT));

  // TRST* must clear a pending request without TCK, so req resets asynchronously
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      req_r <= 1'b0;
    end else if (i_tap_reset) begin
      req_r <= 1'b0;
    end else if (accept) begin
      req_r <= 1'b1;
    end else if (complete || abort) begin
      req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_tck) begin
    if (!tck_rst_n || !req_r || clk_up_tck) begin
      down_count_r <= '0;
    end else if (down_count_r != DOWN_W'(DOWN_LIMIT)) begin
      down_count_r <= down_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_tck) begin
    if (accept) begin
      write_r <= i_acc_write;
      addr_r  <= i_acc_addr;
      wdata_r <= i_acc_wdata;
    end
  end

  // Status of the last access
  always_ff @(posedge i_tck) begin
    if (!tck_rst_n) begin
      done_r <= 1'b0;
      err_r  <= 1'b0;
    end else if (accept) begin
      done_r <= 1'b0;
      err_r  <= 1'b0;
    end else if (refuse || abort) begin
      done_r <= 1'b1;
      err_r  <= 1'b1;
    end else if (complete) begin
      done_r <= 1'b1;
      err_r  <= err_clk_r;
    end
  end

  // rdata_clk_r is stable while ack is high, so it is sampled without a synchronizer
  always_ff @(posedge i_tck) begin
    if (complete) begin
      rdata_tck_r <= rdata_clk_r;
    end
  end

  always_comb begin
    o_acc_status              = '0;
    o_acc_status[TAP_ST_BUSY] = busy;
    o_acc_status[TAP_ST_DONE] = done_r && !busy;
    o_acc_status[TAP_ST_ERR]  = err_r && !busy;
  end

  assign o_acc_rdata = rdata_tck_r;

  // Synchronizers into clk
  cnm_sync u_sync_req (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (req_r),
    .o_q    (req_clk)
  );

  cnm_sync u_sync_tck_up (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_trst_n),
    .o_q    (tck_up_clk)
  );

  // clk side up flag
  // The request synchronizer holds reset values for two cycles after rst_n,
  // so req_clk is trusted only once up_r[1] is set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= '0;
    end else begin
      up_r <= {up_r[0], 1'b1};
    end
  end

  assign settled = up_r[1];
  assign new_req = settled && req_clk && tck_up_clk;

  // clk handshake
  // A request already high when the clk side comes out of reset was raised
  // before or during the reset. It is answered with an error and never issued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= CLK_IDLE;
      armed_r         <= 1'b0;
      ack_r           <= 1'b0;
      reg_req_r.valid <= 1'b0;
    end else begin
      unique case (state_r)
        CLK_IDLE: begin
          if (settled && !req_clk) begin
            armed_r <= 1'b1;
          end
          if (new_req && armed_r) begin
            reg_req_r.valid <= 1'b1;
            state_r         <= CLK_ISSUE;
          end else if (new_req) begin
            ack_r   <= 1'b1;
            state_r <= CLK_ACK;
          end
        end
        CLK_ISSUE: begin
          if (i_reg_rsp.ack) begin
            reg_req_r.valid <= 1'b0;
            if (req_clk && tck_up_clk) begin
              ack_r   <= 1'b1;
              state_r <= CLK_ACK;
            end else begin
              state_r <= CLK_DRAIN;
            end
          end
        end
        CLK_ACK: begin
          if (!req_clk) begin
            ack_r   <= 1'b0;
            state_r <= CLK_IDLE;
          end
        end
        CLK_DRAIN: begin
          if (!req_clk) begin
            state_r <= CLK_IDLE;
          end
        end
      endcase
    end
  end

  // Access payload and result
  always_ff @(posedge i_clk) begin
    if (state_r == CLK_IDLE && new_req) begin
      reg_req_r.write <= write_r;
      reg_req_r.addr  <= addr_r;
      reg_req_r.wdata <= wdata_r;
      err_clk_r       <= !armed_r;
    end else if (state_r == CLK_ISSUE && i_reg_rsp.ack) begin
      rdata_clk_r <= i_reg_rsp.rdata;
      err_clk_r   <= i_reg_rsp.err;
    end
  end

  assign o_reg_req = reg_req_r;

  // tck assertions
`ifndef SYNTHESIS
  // TRST* pulsed between two TCK edges is invisible to clocked properties, so
  // this flop marks the first edge after one
  logic trst_mark;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      trst_mark <= 1'b1;
    end else begin
      trst_mark <= 1'b0;
    end
  end

  property p_payload_stable;
    @(posedge i_tck) disable iff (!i_trst_n) req_r |=> !req_r || $stable(
      {write_r, addr_r, wdata_r}
    );
  endproperty
  a_payload_stable :
  assert property (p_payload_stable);

  property p_req_rise;
    @(posedge i_tck) disable iff (!i_trst_n) $rose(
      req_r
    ) |-> $past(
      !ack_tck
    );
  endproperty
  a_req_rise :
  assert property (p_req_rise);

  property p_req_fall;
    @(posedge i_tck) disable iff (!i_trst_n) $fell(
      req_r
    ) |-> $past(
      ack_tck || !clk_up_tck || i_tap_reset
    ) || trst_mark;
  endproperty
  a_req_fall :
  assert property (p_req_fall);
`endif

  // clk assertions
  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_req.valid && !i_reg_rsp.ack |=> o_reg_req.valid && $stable(
      o_reg_req
    );
  endproperty
  a_valid_held :
  assert property (p_valid_held);

  property p_rsp_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg_rsp.ack |-> o_reg_req.valid;
  endproperty
  a_rsp_in_access :
  assert property (p_rsp_in_access);

  property p_ack_rise;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
      ack_r
    ) |-> $past(
      req_clk
    );
  endproperty
  a_ack_rise :
  assert property (p_ack_rise);

  property p_ack_fall;
    @(posedge i_clk) disable iff (!i_rst_n) $fell(
      ack_r
    ) |-> $past(
      !req_clk || !i_rst_n
    );
  endproperty
  a_ack_fall :
  assert property (p_ack_fall);

  property p_one_in_flight;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_reg_req.valid && ack_r);
  endproperty
  a_one_in_flight :
  assert property (p_one_in_flight);

  property p_issue_when_armed;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_reg_req.valid
    ) |-> $past(
      armed_r && tck_up_clk
    );
  endproperty
  a_issue_when_armed :
  assert property (p_issue_when_armed);

endmodule
