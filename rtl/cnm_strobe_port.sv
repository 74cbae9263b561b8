// Functional path of a strobed port (tag or snoop filter): strobe decode,
// column select and write shift of the written array, read shifts of every
// array, and the multiple-strobe error
module cnm_strobe_port
  import cnm_pkg::*;
#(
    parameter int unsigned NUM_STROBES = TAGS_PER_BANK,
    parameter int unsigned BITS = TAG_BITS,
    localparam int unsigned PBITS = BITS + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,
    input logic i_test_mode,

    // Request
    input  logic                   i_valid,
    input  logic [NUM_STROBES-1:0] i_wstrb,
    input  logic [       BITS-1:0] i_wdata,
    output logic                   o_err,

    // Collar controls and physical words
    input  logic       [      PBITS-1:0]            i_pattern,
    output logic       [NUM_STROBES-1:0]            o_func_ce,
    output logic       [NUM_STROBES-1:0]            o_func_we,
    output logic       [      PBITS-1:0]            o_wdata,
    input  col_entry_t [NUM_STROBES-1:0]            i_col,
    input  logic       [NUM_STROBES-1:0][PBITS-1:0] i_rdata,
    output logic       [NUM_STROBES-1:0][ BITS-1:0] o_rdata
);

  // Strobe decode
  logic take;
  logic multi_strobe;
  logic fire;

  always_comb begin
    logic any;
    any = 1'b0;
    multi_strobe = 1'b0;
    for (int a = 0; a < NUM_STROBES; a++) begin
      multi_strobe |= any & i_wstrb[a];
      any |= i_wstrb[a];
    end
  end

  assign take = i_valid & i_ready;
  assign fire = take & ~multi_strobe;

  for (genvar a = 0; a < NUM_STROBES; a++) begin : g_ctl
    assign o_func_we[a] = fire & i_wstrb[a];
    assign o_func_ce[a] = fire & (i_wstrb[a] | ~|i_wstrb);
  end

  // Write side
  col_entry_t wr_col;
  logic [PBITS-1:0] wr_phys;

  always_comb begin
    wr_col = '0;
    for (int a = 0; a < NUM_STROBES; a++) begin
      wr_col |= i_wstrb[a] ? i_col[a] : '0;
    end
  end

  cnm_io_shift #(
      .BITS (BITS),
      .WRITE(1'b1)
  ) u_wr_shift (
      .i_col (wr_col),
      .i_data(i_wdata),
      .o_data(wr_phys)
  );

  assign o_wdata = i_test_mode ? i_pattern : wr_phys;

  // Read side, one shifter per array
  for (genvar a = 0; a < NUM_STROBES; a++) begin : g_rd
    cnm_io_shift #(
        .BITS (BITS),
        .WRITE(1'b0)
    ) u_rd_shift (
        .i_col (i_col[a]),
        .i_data(i_rdata[a]),
        .o_data(o_rdata[a])
    );
  end

  // Multiple-strobe error, one cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= 1'b0;
    end else begin
      o_err <= take & multi_strobe;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_func_we))
  else $error("cnm_strobe_port: more than one array written");

  a_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_func_ce |-> i_ready && !i_test_mode)
  else $error("cnm_strobe_port: access while not ready");

  a_err_no_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && multi_strobe |-> o_func_ce == '0)
  else $error("cnm_strobe_port: access with several strobes");
`endif

endmodule
