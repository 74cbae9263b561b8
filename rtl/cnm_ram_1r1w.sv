// Two-port register file wrapper (one read, one write port), built from
// fakeregfile_32x46 macros. A read of the address written in the same cycle
// returns the old word or garbage, so users forward around it.
module cnm_ram_1r1w #(
  parameter int unsigned DEPTH = 32,
  parameter int unsigned WIDTH = 46,
  localparam int unsigned AW = $clog2(DEPTH)
) (
  input  logic             i_clk,
  input  logic             i_re,
  input  logic [AW-1:0]    i_raddr,
  output logic [WIDTH-1:0] o_rdata,
  input  logic             i_we,
  input  logic [AW-1:0]    i_waddr,
  input  logic [WIDTH-1:0] i_wdata
);

  localparam int unsigned MACRO_BITS = 46;
  localparam int unsigned NUM_TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned PAD_W = NUM_TILES * MACRO_BITS;

  logic [PAD_W-1:0] wdata_pad;
  logic [PAD_W-1:0] rdata_pad;

  assign wdata_pad = PAD_W'(i_wdata);
  assign o_rdata = rdata_pad[WIDTH-1:0];

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    fakeregfile_32x46 u_macro (
      .rclk      (i_clk),
      .wclk      (i_clk),
      .ren_in    (i_re),
      .raddr_in  (5'(i_raddr)),
      .rdata_out (rdata_pad[t*MACRO_BITS+:MACRO_BITS]),
      .wen_in    (i_we),
      .waddr_in  (5'(i_waddr)),
      .wdata_in  (wdata_pad[t*MACRO_BITS+:MACRO_BITS]),
      .wmask_in  ({MACRO_BITS{1'b1}})
    );
  end

  initial begin
    assert (DEPTH <= 32)
    else $fatal(1, "cnm_ram_1r1w: no macro for depth %0d", DEPTH);
  end

endmodule
