// Collar of one array. It drives the physical array with the functional or
// test access chosen by the bank port and holds what cannot be shared: the
// active bit, the read flag and the repair register. The repair register is a
// segment of the serial chain and runs on the bank's gated repair clock, so its
// flops need no hold path. In the field build a data collar also takes a
// one-cycle entry load, and each of its spare entries then has a gate of its own.
// The collar of a shared spare array also holds the array's map above its
// repair register, and gives each bank of its pair a read word of its own.
module cnm_collar
  import cnm_pkg::*;
#(
    parameter arr_type_e TYPE = ARR_DAT,
    parameter int unsigned ID = 0,
    parameter bit ENTRY_LOAD = 1'b0,
    parameter bit SPARE_MAP = 1'b0,
    parameter int unsigned LROWS = (TYPE == ARR_DAT) ? DAT_ROWS : TAG_ROWS,
    localparam int unsigned LROW_W = $clog2(LROWS),
    localparam int unsigned PROWS = LROWS + NUM_SPARE_ROWS,
    localparam int unsigned PROW_W = $clog2(PROWS),
    localparam int unsigned PBITS = phys_bits(TYPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access, decoded by the bank port
    input logic              i_func_ce,
    input logic              i_func_we,
    input logic              i_test_mode,
    input logic              i_test_ce,
    input logic              i_test_we,
    input logic [PROW_W-1:0] i_row,

    // Macro group of the row accessed in the previous cycle (data arrays)
    input logic i_group_lo,
    input logic i_group_hi,
    input logic i_group_spare,

    // Physical words. The pair word and select serve a spare array only.
    input  logic [PBITS-1:0] i_wdata,
    output logic [PBITS-1:0] o_rdata,
    input  logic             i_read_pair,
    output logic [PBITS-1:0] o_rdata_pair,

    // Chip enable of the array in this cycle
    output logic o_ce,

    // Session activation
    input  logic i_act_clear,
    input  logic i_act_set,
    output logic o_act,

    // Repair register
    input  logic                              i_repair_clk,
    input  logic                              i_repair_en,
    input  logic                              i_repair_shift,
    output spare_entry_t [NUM_SPARE_ROWS-1:0] o_spare,
    output col_entry_t                        o_col,
    input  logic                              i_chain_si,
    output logic                              o_chain_so,

    // Entry load, registered and decoded by the bank port (field build)
    input logic                      i_load,
    input logic [NUM_SPARE_ROWS-1:0] i_load_hit,
    input logic [NUM_SPARE_ROWS-1:0] i_load_set,
    input logic [         ROW_W-1:0] i_load_row,

    // Map of a spare array, and its load bus (zero outside a load)
    input  logic       i_map_load,
    input  spare_map_t i_map,
    output spare_map_t o_map
);

  localparam int unsigned ENTRY_W = 2 + LROW_W;
  localparam int unsigned COL_W = $bits(col_entry_t);
  localparam int unsigned CHAIN_W = NUM_SPARE_ROWS * ENTRY_W + COL_W;
  localparam bit HAS_LOAD = ENTRY_LOAD && (TYPE == ARR_DAT);

  // Repair register, same field order as repair_reg_t. Bit 0 leaves the
  // collar first and the chain input enters at the top.
  logic [CHAIN_W-1:0] repair;
  logic [CHAIN_W-1:0] shifted;
  logic [NUM_SPARE_ROWS-1:0] spare_valid;
  logic [NUM_SPARE_ROWS-1:0] spare_retired;
  logic [NUM_SPARE_ROWS-1:0][LROW_W-1:0] spare_row;

  // Map of a spare collar, entered by the chain ahead of the repair register
  logic repair_si;

  if (SPARE_MAP) begin : g_map
    logic [SPARE_MAP_W-1:0] map_q;
    logic [SPARE_MAP_W-1:0] map_shifted;

    assign map_shifted = {i_chain_si, map_q[SPARE_MAP_W-1:1]};

    if (HAS_LOAD) begin : g_map_load
      logic map_clk;

      cnm_clock_gate u_map_gate (
          .i_clk (i_clk),
          .i_en  (i_repair_en | i_map_load),
          .o_gclk(map_clk)
      );

      always_ff @(posedge map_clk) begin
        map_q <= (map_shifted & {SPARE_MAP_W{i_repair_shift}}) | i_map;
      end

    end else begin : g_map_shift
      always_ff @(posedge i_repair_clk) begin
        map_q <= map_shifted;
        map_q[SPARE_MAP_W-1] <= map_shifted[SPARE_MAP_W-1] & i_repair_shift;
      end

      // verilator lint_off UNUSEDSIGNAL
      logic unused_map_load;
      assign unused_map_load = ^{i_map_load, i_map};
      // verilator lint_on UNUSEDSIGNAL
    end

    assign o_map = map_q;
    assign repair_si = map_q[0];

  end else begin : g_no_map
    assign o_map = '0;
    assign repair_si = i_chain_si;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_map_load;
    assign unused_map_load = ^{i_map_load, i_map};
    // verilator lint_on UNUSEDSIGNAL
  end

  assign shifted = {repair_si, repair[CHAIN_W-1:1]};

  // The repair clock runs in reset too. A valid bit takes its neighbour only
  // in a shift outside reset, which is how the reset reaches it.
  if (HAS_LOAD) begin : g_load
    logic [COL_W-1:0] col_q;

    always_ff @(posedge i_repair_clk) begin
      col_q <= shifted[COL_W-1:0];
      col_q[COL_W-1] <= shifted[COL_W-1] & i_repair_shift;
    end

    assign repair[COL_W-1:0] = col_q;

    // The load buses are zero outside a load, so each flop needs only an
    // AND-OR. Their entry gate opens for a load only in the addressed collar.
    for (genvar i = 0; i < NUM_SPARE_ROWS; i++) begin : g_entry
      localparam int unsigned BASE = COL_W + i * ENTRY_W;

      logic entry_clk;
      logic [ENTRY_W-1:0] entry_q;

      cnm_clock_gate u_entry_gate (
          .i_clk (i_clk),
          .i_en  (i_repair_en | (i_load & i_load_hit[i])),
          .o_gclk(entry_clk)
      );

      always_ff @(posedge entry_clk) begin
        entry_q <= (shifted[BASE+:ENTRY_W] & {ENTRY_W{i_repair_shift}})
                 | {i_load_set[i], 1'b0, i_load_row[LROW_W-1:0]};
      end

      assign repair[BASE+:ENTRY_W] = entry_q;
    end

  end else begin : g_shift
    logic [CHAIN_W-1:0] repair_q;

    always_ff @(posedge i_repair_clk) begin
      repair_q <= shifted;
      for (int entry = 0; entry < NUM_SPARE_ROWS; entry++) begin
        repair_q[COL_W+entry*ENTRY_W+ENTRY_W-1] <= shifted[COL_W+entry*ENTRY_W+ENTRY_W-1]
            & i_repair_shift;
      end
      repair_q[COL_W-1] <= shifted[COL_W-1] & i_repair_shift;
    end

    assign repair = repair_q;

    // verilator lint_off UNUSEDSIGNAL
    // Only data collars of the field build take an entry load
    logic unused_load;
    assign unused_load = ^{i_load, i_load_hit, i_load_set, i_load_row};
    // verilator lint_on UNUSEDSIGNAL
  end

  always_comb begin
    for (int entry = 0; entry < NUM_SPARE_ROWS; entry++) begin
      {spare_valid[entry], spare_retired[entry], spare_row[entry]} =
          repair[COL_W+entry*ENTRY_W+:ENTRY_W];
      o_spare[entry].valid = spare_valid[entry];
      o_spare[entry].retired = spare_retired[entry];
      o_spare[entry].row = ROW_W'(spare_row[entry]);
    end
  end

  assign o_col = repair[COL_W-1:0];
  assign o_chain_so = repair[0];

  // Active bit
  logic act_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_q <= 1'b0;
    end else begin
      act_q <= i_act_set | (act_q & ~i_act_clear);
    end
  end

  assign o_act = act_q;

  // Access
  logic test_access;
  logic ram_ce;
  logic ram_we;

  assign test_access = i_test_ce & act_q;
  assign ram_ce = i_func_ce | test_access;
  assign ram_we = i_func_we | (test_access & i_test_we);
  assign o_ce = ram_ce;

  cnm_ram_repairable #(
      .TYPE     (TYPE),
      .DEPTH    (LROWS),
      .PAIR_READ(SPARE_MAP)
  ) u_ram (
      .i_clk        (i_clk),
      .i_ce         (ram_ce),
      .i_we         (ram_we),
      .i_row        (i_row),
      .i_group_lo   (i_group_lo),
      .i_group_hi   (i_group_hi),
      .i_group_spare(i_group_spare),
      .i_wdata      (i_wdata),
      .i_read_pair  (i_read_pair),
      .o_rdata      (o_rdata),
      .o_rdata_pair (o_rdata_pair)
  );

`ifndef SYNTHESIS
  // Assertions
  logic rows_unique;

  always_comb begin
    rows_unique = 1'b1;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
        if (spare_valid[i] && spare_valid[j] && spare_row[i] == spare_row[j]) begin
          rows_unique = 1'b0;
        end
      end
    end
  end

  a_rows_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_func_ce |-> rows_unique)
  else $error("collar %0d: two valid spare entries hold one row", ID);

  a_remap_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_func_ce && i_row >= PROW_W'(LROWS)
    |-> spare_valid[i_row[SPARE_W-1:0]] && !spare_retired[i_row[SPARE_W-1:0]])
  else $error("collar %0d: remap to a spare that is not valid", ID);

  a_func_or_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_func_ce && i_test_ce))
  else $error("collar %0d: functional and test access in one cycle", ID);

  a_write_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we |-> (i_func_we && !i_test_mode) || (test_access && i_test_we && i_test_mode))
  else $error("collar %0d: macro write outside a functional or test write", ID);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      ram_ce
  ) && (ram_ce -> !$isunknown(
      {ram_we, i_row}
  )))
  else $error("collar %0d: unknown macro control", ID);

  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_ce |-> i_row < PROW_W'(PROWS))
  else $error("collar %0d: physical row out of range", ID);

  a_act_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_act_set && i_act_clear))
  else $error("collar %0d: act clear and set together", ID);

  a_repair_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !i_repair_en && !(HAS_LOAD && i_load) |=> $stable(
      repair
  ))
  else $error("collar %0d: repair register changed without a shift or a load", ID);

  a_map_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_repair_en && !(HAS_LOAD && i_map_load) |=> $stable(
      o_map
  ))
  else $error("collar %0d: map changed without a shift or a map load", ID);

  a_map_load_bus_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_map_load |-> i_map == '0)
  else $error("collar %0d: map bus active outside a map load", ID);

  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> spare_valid == '0 && !o_col.valid && !o_map.valid)
  else $error("collar %0d: reset left a valid repair entry", ID);

  a_shift_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> i_repair_en && !i_repair_shift)
  else $error("collar %0d: repair clock closed or shifting in reset", ID);

  if (HAS_LOAD) begin : g_load_checks
    a_load_not_shift :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_repair_en))
    else $error("collar %0d: entry load during a chain shift", ID);

    a_reset_clears_entries :
    assert property (@(posedge i_clk) !i_rst_n |=> repair[CHAIN_W-1:COL_W] == '0)
    else $error("collar %0d: reset left a spare entry nonzero", ID);

    a_load_buses_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_repair_en |-> i_load_set == '0 && i_load_row == '0)
    else $error("collar %0d: load bus active in a shift cycle", ID);

    for (genvar i = 0; i < NUM_SPARE_ROWS; i++) begin : g_entry_checks
      a_load_set :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_load && i_load_set[i]
        |=> spare_valid[i] && !spare_retired[i] && spare_row[i] == $past(
          i_load_row[LROW_W-1:0]
      ))
      else $error("collar %0d: entry load did not set entry %0d", ID, i);

      a_load_clear :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_load && i_load_hit[i] && !i_load_set[i] |=> !spare_valid[i] && !spare_retired[i])
      else $error("collar %0d: entry load did not clear entry %0d", ID, i);

      a_load_other_entry :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && !i_load_hit[i] |=> $stable(
          repair[COL_W+i*ENTRY_W+:ENTRY_W]
      ))
      else $error("collar %0d: entry load changed entry %0d", ID, i);
    end

    a_load_col_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> $stable(o_col))
    else $error("collar %0d: entry load changed the column entry", ID);

    a_map_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_load |=> o_map == $past(i_map))
    else $error("collar %0d: map load did not set the map", ID);

    a_map_load_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_load |=> $stable(
        repair[CHAIN_W-1:COL_W]
    ) || $past(
        i_load
    ))
    else $error("collar %0d: map load changed a spare entry", ID);

    a_load_rows_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> rows_unique)
    else $error("collar %0d: entry load left two valid entries on one row", ID);
  end
`endif

endmodule
