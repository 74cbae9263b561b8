// Proof harness of the recorder at 2 banks, 4 FIFO slots and 16 records
module cnm_rec_formal
  import cnm_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input coh_evt_t [1:0] evt,
    input reg_req_t       req
);

  reg_rsp_t rsp;
  logic irq_trigger;
  logic irq_frozen;

  cnm_recorder #(
      .EVT_BANKS (2),
      .FIFO_DEPTH(4),
      .RAM_DEPTH (16)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_evt        (evt),
      .i_reg_req    (req),
      .o_reg_rsp    (rsp),
      .o_irq_trigger(irq_trigger),
      .o_irq_frozen (irq_frozen)
  );

  // The trace starts in reset, and everything else is free
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

endmodule
