// Result file: one 32-bit entry per array in a single-port RAM. Writes take
// priority, the clear sweep writes zero to every entry one per cycle, and a
// held read request is served when neither is active, the spare allocation's
// ahead of the registers'.
module cnm_result_file
  import cnm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    output logic                   o_clear_done,
    input  res_wr_t                i_wr,
    input  res_rd_t                i_rd,
    input  res_rd_t                i_alloc_rd,
    output logic    [RESULT_W-1:0] o_rdata,
    output logic                   o_rvalid,
    output logic                   o_alloc_rvalid
);

  localparam int unsigned ADDR_W = $clog2(NUM_ALL_ARRAYS);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(NUM_ALL_ARRAYS - 1);

  logic clearing_r;
  logic [ADDR_W-1:0] clear_addr_r;
  logic clear_done_r;
  logic rd_pending_r;
  logic alloc_pending_r;

  logic clear_step;
  logic alloc_issue;
  logic rd_issue;
  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [RESULT_W-1:0] ram_wdata;

  // Port selection, nothing taken in reset
  assign clear_step = clearing_r && !i_wr.valid;
  assign alloc_issue = i_rst_n && i_alloc_rd.valid && !alloc_pending_r && !i_wr.valid &&
                       !clearing_r;
  assign rd_issue = i_rst_n && i_rd.valid && !rd_pending_r && !i_wr.valid && !clearing_r &&
                    !alloc_issue;

  always_comb begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = ADDR_W'(i_rd.id);
    ram_wdata = '0;
    if (!i_rst_n) begin
      ram_ce = 1'b0;
    end else if (i_wr.valid) begin
      ram_ce = 1'b1;
      ram_we = 1'b1;
      ram_addr = ADDR_W'(i_wr.id);
      ram_wdata = i_wr.data;
    end else if (clearing_r) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = clear_addr_r;
    end else if (alloc_issue) begin
      ram_ce   = 1'b1;
      ram_addr = ADDR_W'(i_alloc_rd.id);
    end else if (rd_issue) begin
      ram_ce = 1'b1;
    end
  end

  cnm_ram_sp #(
      .DEPTH(NUM_ALL_ARRAYS),
      .WIDTH(RESULT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rdata)
  );

  // Clear sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b0;
      clear_addr_r <= '0;
      clear_done_r <= 1'b0;
    end else begin
      clear_done_r <= 1'b0;
      if (i_clear && !clearing_r) begin
        clearing_r   <= 1'b1;
        clear_addr_r <= '0;
      end else if (clear_step) begin
        clear_addr_r <= clear_addr_r + 1'b1;
        if (clear_addr_r == LAST_ADDR) begin
          clearing_r   <= 1'b0;
          clear_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_clear_done = clear_done_r;

  // Read response one cycle after the macro access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      alloc_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_issue;
      alloc_pending_r <= alloc_issue;
    end
  end

  assign o_rvalid = rd_pending_r;
  assign o_alloc_rvalid = alloc_pending_r;

`ifndef SYNTHESIS
  a_wr_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr.valid |-> (int'(i_wr.id) < NUM_ALL_ARRAYS));

  a_rd_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd.valid |-> (int'(i_rd.id) < NUM_ALL_ARRAYS));

  a_alloc_rd_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rd.valid |-> (int'(i_alloc_rd.id) < NUM_ALL_ARRAYS));

  a_alloc_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_rd.valid && !alloc_issue && !alloc_pending_r |=> i_alloc_rd.valid && $stable(
      i_alloc_rd.id
  ));

  // A read request waiting behind writes or the clear is held
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd.valid && !rd_issue && !rd_pending_r |=> i_rd.valid && $stable(
      i_rd.id
  ));

  a_no_clear_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !i_clear);

  a_clear_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear_done |=> !o_clear_done);
`endif

endmodule
