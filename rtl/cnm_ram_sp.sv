// Single-port RAM wrapper, built from the ASAP7 fakeram macros
module cnm_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned AW = $clog2(DEPTH)
) (
  input  logic             i_clk,
  input  logic             i_ce,
  input  logic             i_we,
  input  logic [AW-1:0]    i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  // Up to 1,024 x 64 is stacked in depth from 256 x 64 macros
  localparam bit DEEP = (DEPTH > 256 && DEPTH <= 1024 && WIDTH <= 64) &&
                        !(DEPTH <= 512 && WIDTH <= 8);
  localparam int unsigned NUM_ROWS = DEEP ? (DEPTH + 255) / 256 : 1;

  // Macro choice by shape
  localparam int unsigned MACRO_BITS = DEEP ? 64 :
                                       (DEPTH <= 32) ? 46 :
                                       (DEPTH <= 256 && WIDTH <= 32) ? 32 :
                                       (DEPTH <= 256 && WIDTH <= 64) ? 64 :
                                       (DEPTH <= 256) ? 128 : 8;
  localparam int unsigned MACRO_AW = (DEPTH <= 32) ? 5 : (DEPTH <= 256 || DEEP) ? 8 : 9;
  localparam int unsigned NUM_TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned NUM_FLAT_TILES = DEEP ? 0 : NUM_TILES;
  localparam int unsigned PAD_W = NUM_TILES * MACRO_BITS;

  logic [PAD_W-1:0] wdata_pad;
  logic [PAD_W-1:0] rdata_pad;
  logic [MACRO_AW-1:0] macro_addr;

  assign wdata_pad = PAD_W'(i_wdata);
  assign macro_addr = MACRO_AW'(i_addr);
  assign o_rdata = rdata_pad[WIDTH-1:0];

  for (genvar t = 0; t < NUM_FLAT_TILES; t++) begin : g_tile
    if (DEPTH <= 32) begin : g_32x46
      fakeram_32x46 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (macro_addr),
        .wd_in   (wdata_pad[t*MACRO_BITS+:MACRO_BITS]),
        .rd_out  (rdata_pad[t*MACRO_BITS+:MACRO_BITS])
      );
    end else if (DEPTH <= 256 && WIDTH <= 32) begin : g_256x32
      fakeram7_256x32 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (macro_addr),
        .wd_in   (wdata_pad[t*MACRO_BITS+:MACRO_BITS]),
        .rd_out  (rdata_pad[t*MACRO_BITS+:MACRO_BITS])
      );
    end else if (DEPTH <= 256 && WIDTH <= 64) begin : g_256x64
      fakeram_256x64 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (macro_addr),
        .wd_in   (wdata_pad[t*MACRO_BITS+:MACRO_BITS]),
        .rd_out  (rdata_pad[t*MACRO_BITS+:MACRO_BITS])
      );
    end else if (DEPTH <= 256) begin : g_256x128
      fakeram_256x128 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (macro_addr),
        .wd_in   (wdata_pad[t*MACRO_BITS+:MACRO_BITS]),
        .rd_out  (rdata_pad[t*MACRO_BITS+:MACRO_BITS])
      );
    end else begin : g_512x8
      fakeram_512x8 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce),
        .we_in   (i_we),
        .addr_in (macro_addr),
        .wd_in   (wdata_pad[t*MACRO_BITS+:MACRO_BITS]),
        .rd_out  (rdata_pad[t*MACRO_BITS+:MACRO_BITS])
      );
    end
  end

  if (DEEP) begin : g_deep
    logic [NUM_ROWS-1:0][MACRO_BITS-1:0] rdata_row;
    logic [AW-MACRO_AW-1:0] row_q;

    // Read select, registered with the macros' read data
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) row_q <= i_addr[AW-1:MACRO_AW];
    end

    for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
      fakeram_256x64 u_macro (
        .clk     (i_clk),
        .ce_in   (i_ce && i_addr[AW-1:MACRO_AW] == (AW - MACRO_AW)'(r)),
        .we_in   (i_we),
        .addr_in (macro_addr),
        .wd_in   (wdata_pad),
        .rd_out  (rdata_row[r])
      );
    end

    assign rdata_pad = rdata_row[row_q];
  end

  initial begin
    assert (DEPTH <= 256 || DEEP || (DEPTH <= 512 && WIDTH <= 8))
    else $fatal(1, "cnm_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
