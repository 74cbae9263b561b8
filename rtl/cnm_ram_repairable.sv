// Physical array of one collar, with its spare rows and spare I/O, built from
// the ASAP7 fakeram macros. A data array splits its main rows over two
// 256-row macros, keeps the spare I/O of the main rows in a 512 x 8 macro and
// puts the four spare rows in three 32 x 46 macros side by side. Read data is
// selected by the macro group of the previous cycle's row, which the bank
// registers once for all its data arrays, and is zero for a cycle without a
// read, so a bank can OR the words of its data arrays. A shared spare array
// has a second read word for the other bank of its pair, and each word is
// nonzero only after a read taken for its own bank.
module cnm_ram_repairable
  import cnm_pkg::*;
#(
    parameter  arr_type_e   TYPE      = ARR_DAT,
    parameter  int unsigned DEPTH     = (TYPE == ARR_DAT) ? DAT_ROWS : TAG_ROWS,
    parameter  bit          PAIR_READ = 1'b0,
    localparam int unsigned ROWS      = DEPTH + NUM_SPARE_ROWS,
    localparam int unsigned BITS      = phys_bits(TYPE),
    localparam int unsigned ROW_AW    = $clog2(ROWS)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ROW_AW-1:0] i_row,
    input  logic              i_group_lo,
    input  logic              i_group_hi,
    input  logic              i_group_spare,
    input  logic [  BITS-1:0] i_wdata,
    input  logic              i_read_pair,
    output logic [  BITS-1:0] o_rdata,
    output logic [  BITS-1:0] o_rdata_pair
);

  if (TYPE == ARR_DAT) begin : g_split
    localparam int unsigned SPARE_BITS = 46;
    localparam int unsigned NUM_SPARE_MACROS = (BITS + SPARE_BITS - 1) / SPARE_BITS;
    localparam int unsigned SPARE_PAD_W = NUM_SPARE_MACROS * SPARE_BITS;
    localparam int unsigned TOP_BITS = 8;

    logic spare_row;
    logic hi_row;
    logic lo_ce;
    logic hi_ce;
    logic top_ce;
    logic spare_ce;

    logic [DAT_BITS-1:0] lo_rdata;
    logic [DAT_BITS-1:0] hi_rdata;
    logic [TOP_BITS-1:0] top_rdata;
    logic [SPARE_PAD_W-1:0] spare_wdata;
    logic [SPARE_PAD_W-1:0] spare_rdata;


    // Macro select
    assign spare_row = i_row >= ROW_AW'(DEPTH);
    assign hi_row = i_row[ROW_AW-2];
    assign top_ce = i_ce & ~spare_row;
    assign lo_ce = top_ce & ~hi_row;
    assign hi_ce = top_ce & hi_row;
    assign spare_ce = i_ce & spare_row;

    fakeram_256x128 u_main_lo (
        .clk    (i_clk),
        .ce_in  (lo_ce),
        .we_in  (i_we),
        .addr_in(8'(i_row[ROW_AW-3:0])),
        .wd_in  (i_wdata[DAT_BITS-1:0]),
        .rd_out (lo_rdata)
    );

    fakeram_256x128 u_main_hi (
        .clk    (i_clk),
        .ce_in  (hi_ce),
        .we_in  (i_we),
        .addr_in(8'(i_row[ROW_AW-3:0])),
        .wd_in  (i_wdata[DAT_BITS-1:0]),
        .rd_out (hi_rdata)
    );

    fakeram_512x8 u_main_top (
        .clk    (i_clk),
        .ce_in  (top_ce),
        .we_in  (i_we),
        .addr_in(9'(i_row[ROW_AW-2:0])),
        .wd_in  (TOP_BITS'(i_wdata[BITS-1])),
        .rd_out (top_rdata)
    );

    // Spare rows, bits 46k to 46k+45 in macro k
    assign spare_wdata = SPARE_PAD_W'(i_wdata);

    for (genvar k = 0; k < NUM_SPARE_MACROS; k++) begin : g_spare
      fakeram_32x46 u_spare (
          .clk    (i_clk),
          .ce_in  (spare_ce),
          .we_in  (i_we),
          .addr_in(5'(i_row[SPARE_W-1:0])),
          .wd_in  (spare_wdata[k*SPARE_BITS+:SPARE_BITS]),
          .rd_out (spare_rdata[k*SPARE_BITS+:SPARE_BITS])
      );
    end

    // Read select, loaded every cycle. A spare array keeps one per bank of
    // its pair, so that each bank sees only its own reads.
    if (PAIR_READ) begin : g_pair_read
      logic [1:0] read_q;
      logic [1:0][BITS-1:0] word;

      always_ff @(posedge i_clk) begin
        read_q[0] <= i_ce & ~i_we & ~i_read_pair;
        read_q[1] <= i_ce & ~i_we & i_read_pair;
      end

      for (genvar r = 0; r < 2; r++) begin : g_reader
        assign word[r] = ({top_rdata[0], lo_rdata} & {BITS{read_q[r] & i_group_lo}})
                       | ({top_rdata[0], hi_rdata} & {BITS{read_q[r] & i_group_hi}})
                       | (spare_rdata[BITS-1:0] & {BITS{read_q[r] & i_group_spare}});
      end

      assign o_rdata = word[0];
      assign o_rdata_pair = word[1];

    end else begin : g_read
      logic read_q;
      logic sel_lo;
      logic sel_hi;
      logic sel_spare;

      always_ff @(posedge i_clk) begin
        read_q <= i_ce & ~i_we;
      end

      assign sel_lo = read_q & i_group_lo;
      assign sel_hi = read_q & i_group_hi;
      assign sel_spare = read_q & i_group_spare;

      assign o_rdata = ({top_rdata[0], lo_rdata} & {BITS{sel_lo}})
                     | ({top_rdata[0], hi_rdata} & {BITS{sel_hi}})
                     | (spare_rdata[BITS-1:0] & {BITS{sel_spare}});
      assign o_rdata_pair = '0;

      // verilator lint_off UNUSEDSIGNAL
      logic unused_pair;
      assign unused_pair = i_read_pair;
      // verilator lint_on UNUSEDSIGNAL
    end

    // verilator lint_off UNUSEDSIGNAL
    // Bits 1 to 7 of the top macro and the pad bits of the last spare macro
    // are written 0 and never read.
    logic unused_rdata;
    assign unused_rdata = ^{top_rdata[TOP_BITS-1:1], spare_rdata[SPARE_PAD_W-1:BITS]};
    // verilator lint_on UNUSEDSIGNAL

  end else if (TYPE == ARR_TAG) begin : g_tag_macro
    localparam int unsigned MACRO_BITS = 128;

    logic [MACRO_BITS-1:0] macro_rdata;

    // verilator lint_off UNUSEDSIGNAL
    // A tag array is a single macro
    logic unused_group;
    assign unused_group = ^{i_group_lo, i_group_hi, i_group_spare, i_read_pair};
    // verilator lint_on UNUSEDSIGNAL

    assign o_rdata_pair = '0;

    fakeram_256x128 u_main (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_row),
        .wd_in  (MACRO_BITS'(i_wdata)),
        .rd_out (macro_rdata)
    );

    assign o_rdata = macro_rdata[BITS-1:0];

    // verilator lint_off UNUSEDSIGNAL
    // Macro columns above the physical word are written 0 and never read.
    logic unused_rdata;
    assign unused_rdata = ^macro_rdata[MACRO_BITS-1:BITS];
    // verilator lint_on UNUSEDSIGNAL

  end else begin : g_sf_macro
    localparam int unsigned MACRO_BITS = 64;

    logic [MACRO_BITS-1:0] macro_rdata;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_group;
    assign unused_group = ^{i_group_lo, i_group_hi, i_group_spare, i_read_pair};
    // verilator lint_on UNUSEDSIGNAL

    assign o_rdata_pair = '0;

    fakeram_256x64 u_main (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_row),
        .wd_in  (MACRO_BITS'(i_wdata)),
        .rd_out (macro_rdata)
    );

    assign o_rdata = macro_rdata[BITS-1:0];

    // verilator lint_off UNUSEDSIGNAL
    logic unused_rdata;
    assign unused_rdata = ^macro_rdata[MACRO_BITS-1:BITS];
    // verilator lint_on UNUSEDSIGNAL
  end

endmodule
