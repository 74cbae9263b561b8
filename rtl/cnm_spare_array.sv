// Shared spare array of one bank pair with its collar. It takes the data
// request of its home bank (the even bank of the pair) in test mode and that
// of the bank named by its map in functional mode, through one two-input
// multiplexer, and returns one read word per bank. The map lives in the
// collar above the repair register. In the field build the collar's spare
// entries take the entry loads that the pair's bank ports decode, and the
// map takes the map loads of the pair, registered here.
module cnm_spare_array
  import cnm_pkg::*;
#(
    parameter int unsigned PAIR = 0,
    parameter bit ENTRY_LOAD = 1'b0,
    parameter int unsigned DAT_DEPTH = DAT_ROWS,
    localparam int unsigned PROW_W = $clog2(DAT_DEPTH + NUM_SPARE_ROWS),
    localparam int unsigned LROW_W = $clog2(DAT_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Data requests of the two banks, index 0 the home bank
    input logic [1:0]                    i_func_ce,
    input logic [1:0]                    i_func_we,
    input logic [1:0][       PROW_W-1:0] i_row,
    input logic [1:0][DAT_PHYS_BITS-1:0] i_wdata,

    // Test path of the home bank
    input  logic i_test_mode,
    input  logic i_test_ce,
    input  logic i_test_we,
    input  logic i_act_clear,
    input  logic i_act_set,
    output logic o_act,

    // Read word of each bank, zero unless that bank read the spare
    output logic [1:0][DAT_PHYS_BITS-1:0] o_rdata,

    // Chip enable of the array in this cycle
    output logic o_ce,

    // Repair register and map
    output spare_entry_t [NUM_SPARE_ROWS-1:0] o_spare,
    output col_entry_t                        o_col,
    output spare_map_t                        o_map,

    // Repair chain segment
    input  logic i_chain_shift,
    input  logic i_chain_si,
    output logic o_chain_so,

    // Entry loads decoded by the two bank ports, and the broadcast load
    // for the map (field build)
    input logic        [1:0]                     i_load,
    input logic        [1:0][NUM_SPARE_ROWS-1:0] i_load_hit,
    input logic        [1:0][NUM_SPARE_ROWS-1:0] i_load_set,
    input logic        [1:0][         ROW_W-1:0] i_load_row,
    input entry_load_t                           i_entry_load
);

  localparam int unsigned ID = SPARE_ID_BASE + PAIR;

  // Collar reset and repair clock, as in a bank port: a registered copy of
  // the reset keeps every input of the gated flops on a clk flop
  logic collar_rst_n_q;
  logic collar_rst_n;
  logic repair_en;
  logic repair_shift;
  logic repair_clk;

  always_ff @(posedge i_clk) begin
    collar_rst_n_q <= i_rst_n;
  end

  assign collar_rst_n = collar_rst_n_q & i_rst_n;
  assign repair_en = i_chain_shift | ~collar_rst_n;
  assign repair_shift = i_chain_shift & collar_rst_n;

  cnm_clock_gate u_repair_gate (
      .i_clk (i_clk),
      .i_en  (repair_en),
      .o_gclk(repair_clk)
  );

  // Entry and map loads. Only one bank port decodes a load in a cycle, and
  // its buses are zero otherwise, so the two are ORed.
  logic load;
  logic [NUM_SPARE_ROWS-1:0] load_hit;
  logic [NUM_SPARE_ROWS-1:0] load_set;
  logic [ROW_W-1:0] load_row;
  logic map_load;
  spare_map_t map_bus;

  if (ENTRY_LOAD) begin : g_entry_load
    logic [PAIR_W-1:0] map_pair;
    logic map_here;
    logic map_load_q;
    spare_map_t map_q;

    assign load = i_load[0] | i_load[1];
    assign load_hit = i_load_hit[0] | i_load_hit[1];
    assign load_set = i_load_set[0] | i_load_set[1];
    assign load_row = i_load_row[0] | i_load_row[1];

    assign map_pair = i_entry_load.bank[$bits(i_entry_load.bank)-1:1];
    assign map_here = i_entry_load.valid && i_entry_load.map_load && (map_pair == PAIR_W'(PAIR));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        map_load_q <= 1'b0;
        map_q <= '0;
      end else begin
        map_load_q <= map_here;
        map_q <= map_here ? i_entry_load.map : '0;
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // The bank ports decode the entry fields
    logic unused_entry_fields;
    assign unused_entry_fields = ^{i_entry_load.way, i_entry_load.spare, i_entry_load.row,
                                   i_entry_load.clear, i_entry_load.clear_spare,
                                   i_entry_load.to_spare, i_entry_load.bank[0]};
    // verilator lint_on UNUSEDSIGNAL

    assign map_load = map_load_q;
    assign map_bus = map_q & {SPARE_MAP_W{collar_rst_n}};

  end else begin : g_no_entry_load
    assign load = 1'b0;
    assign load_hit = '0;
    assign load_set = '0;
    assign load_row = '0;
    assign map_load = 1'b0;
    assign map_bus = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The factory build has no entry load
    logic unused_entry_load;
    assign unused_entry_load = ^{i_load, i_load_hit, i_load_set, i_load_row, i_entry_load};
    // verilator lint_on UNUSEDSIGNAL
  end

  // Request multiplexer: the home bank in test mode, the mapped bank
  // otherwise, whether or not the map is valid
  logic bank_sel;
  logic func_ce;
  logic func_we;
  logic [PROW_W-1:0] row;
  logic [DAT_PHYS_BITS-1:0] wdata;

  assign bank_sel = ~i_test_mode & o_map.bank;
  assign func_ce = bank_sel ? i_func_ce[1] : i_func_ce[0];
  assign func_we = bank_sel ? i_func_we[1] : i_func_we[0];
  assign row = bank_sel ? i_row[1] : i_row[0];
  assign wdata = bank_sel ? i_wdata[1] : i_wdata[0];

  // Macro group of the row accessed in the previous cycle
  logic group_lo_q;
  logic group_hi_q;
  logic group_spare_q;

  always_ff @(posedge i_clk) begin
    group_spare_q <= row >= PROW_W'(DAT_DEPTH);
    group_hi_q <= row < PROW_W'(DAT_DEPTH) && row[LROW_W-1];
    group_lo_q <= row < PROW_W'(DAT_DEPTH) && !row[LROW_W-1];
  end

  cnm_collar #(
      .TYPE      (ARR_DAT),
      .ID        (ID),
      .ENTRY_LOAD(ENTRY_LOAD),
      .SPARE_MAP (1'b1),
      .LROWS     (DAT_DEPTH)
  ) u_collar (
      .i_clk         (i_clk),
      .i_rst_n       (collar_rst_n),
      .i_func_ce     (func_ce),
      .i_func_we     (func_we),
      .i_test_mode   (i_test_mode),
      .i_test_ce     (i_test_ce),
      .i_test_we     (i_test_we),
      .i_row         (row),
      .i_group_lo    (group_lo_q),
      .i_group_hi    (group_hi_q),
      .i_group_spare (group_spare_q),
      .i_wdata       (wdata),
      .o_rdata       (o_rdata[0]),
      .i_read_pair   (bank_sel),
      .o_rdata_pair  (o_rdata[1]),
      .o_ce          (o_ce),
      .i_act_clear   (i_act_clear),
      .i_act_set     (i_act_set),
      .o_act         (o_act),
      .i_repair_clk  (repair_clk),
      .i_repair_en   (repair_en),
      .i_repair_shift(repair_shift),
      .o_spare       (o_spare),
      .o_col         (o_col),
      .i_chain_si    (i_chain_si),
      .o_chain_so    (o_chain_so),
      .i_load        (load),
      .i_load_hit    (load_hit),
      .i_load_set    (load_set),
      .i_load_row    (load_row),
      .i_map_load    (map_load),
      .i_map         (map_bus),
      .o_map         (o_map)
  );

`ifndef SYNTHESIS
  // Assertions
  a_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_func_ce[0] && i_func_ce[1]))
  else $error("spare %0d: enabled by both banks of the pair", PAIR);

  a_mapped_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_func_ce[0] |-> !bank_sel) and (i_func_ce[1] |-> bank_sel))
  else $error("spare %0d: request from the bank that the map does not select", PAIR);

  a_test_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_test_mode |-> i_func_ce == '0)
  else $error("spare %0d: functional request in test mode", PAIR);

  a_write_with_ce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_func_we[0] |-> i_func_ce[0]) and (i_func_we[1] |-> i_func_ce[1]))
  else $error("spare %0d: write enable without chip enable", PAIR);

  a_one_load_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load[0] && i_load[1]))
  else $error("spare %0d: entry load decoded by both banks", PAIR);

  // An entry load or map load that names another collar leaves this one
  a_load_elsewhere :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !load && !map_load && !repair_en |=> $stable(
      o_spare
  ) && $stable(
      o_col
  ) && $stable(
      o_map
  ))
  else $error("spare %0d: repair register or map changed without its own load", PAIR);

  a_read_words_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rdata[0] == '0 || o_rdata[1] == '0)
  else $error("spare %0d: read word driven to both banks", PAIR);
`endif

endmodule
