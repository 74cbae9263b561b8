// Collar of one array. It drives the physical array with the functional or
// test access chosen by the bank port, which also does the row remap from the
// spare entries exported here, and compares test reads against the broadcast
// expected word in two stages. Its only state is the repair register (a
// segment of the serial repair chain), the active bit and the compare pipeline.
module cnm_collar
  import cnm_pkg::*;
#(
    parameter arr_type_e TYPE = ARR_DAT,
    parameter int unsigned ID = 0,
    localparam int unsigned LROWS = (TYPE == ARR_DAT) ? DAT_ROWS : TAG_ROWS,
    localparam int unsigned LROW_W = $clog2(LROWS),
    localparam int unsigned PROWS = phys_rows(TYPE),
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

    // Physical words
    input  logic [PBITS-1:0] i_wdata,
    output logic [PBITS-1:0] o_rdata,

    // Compare, expected word valid with the macro read data
    input  logic      [PBITS-1:0] i_exp,
    input  logic                  i_cmp,
    output fail_rpt_t             o_rpt,

    // Session activation
    input logic i_act_clear,
    input logic i_act_set,

    // Repair register
    output spare_entry_t [NUM_SPARE_ROWS-1:0] o_spare,
    output col_entry_t                        o_col,
    input  logic                              i_chain_shift,
    input  logic                              i_chain_si,
    output logic                              o_chain_so
);

  localparam int unsigned ENTRY_W = 2 + LROW_W;
  localparam int unsigned COL_W = $bits(col_entry_t);
  localparam int unsigned CHAIN_W = NUM_SPARE_ROWS * ENTRY_W + COL_W;
  localparam int unsigned MAIN_BITS = PBITS - 1;
  localparam int unsigned GROUP_BITS = 8;
  localparam int unsigned NUM_GROUPS = (MAIN_BITS + GROUP_BITS - 1) / GROUP_BITS;
  localparam int unsigned BIT_SEL_W = $clog2(GROUP_BITS);
  localparam int unsigned GROUP_IDX_W = BIT_IDX_W - BIT_SEL_W;

  // Repair register, same field order as repair_reg_t
  logic [CHAIN_W-1:0] repair_q;
  logic [NUM_SPARE_ROWS-1:0] spare_valid;
  logic [NUM_SPARE_ROWS-1:0] spare_retired;
  logic [NUM_SPARE_ROWS-1:0][LROW_W-1:0] spare_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        repair_q[COL_W+i*ENTRY_W+ENTRY_W-1] <= 1'b0;
      end
      repair_q[COL_W-1] <= 1'b0;
    end else if (i_chain_shift) begin
      repair_q <= {i_chain_si, repair_q[CHAIN_W-1:1]};
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      {spare_valid[i], spare_retired[i], spare_row[i]} = repair_q[COL_W+i*ENTRY_W+:ENTRY_W];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      o_spare[i].valid = spare_valid[i];
      o_spare[i].retired = spare_retired[i];
      o_spare[i].row = ROW_W'(spare_row[i]);
    end
  end

  assign o_col = repair_q[COL_W-1:0];
  assign o_chain_so = repair_q[0];

  // Active bit
  logic act_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_q <= 1'b0;
    end else begin
      act_q <= i_act_set | (act_q & ~i_act_clear);
    end
  end

  // Access
  logic test_access;
  logic ram_ce;
  logic ram_we;

  assign test_access = i_test_ce & act_q;
  assign ram_ce = i_func_ce | test_access;
  assign ram_we = i_func_we | (test_access & i_test_we);

  cnm_ram_repairable #(
      .TYPE(TYPE)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_row  (i_row),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );

  // Compare stage 1: byte groups, the lowest failing group and its bits.
  // Gating with the compare enable keeps an unwritten word's X out of the
  // pipeline.
  logic cmp_en;
  logic [PBITS-1:0] diff;
  logic [NUM_GROUPS*GROUP_BITS-1:0] main_diff;
  logic group_any;
  logic group_multi;
  logic [GROUP_IDX_W-1:0] group_idx;
  logic [GROUP_BITS-1:0] first_bits;
  logic s1_any_q;
  logic s1_multi_q;
  logic [GROUP_IDX_W-1:0] s1_group_q;
  logic [GROUP_BITS-1:0] s1_first_q;
  logic s1_spio_q;

  assign cmp_en = i_cmp & act_q;
  assign diff = o_rdata ^ i_exp;
  assign main_diff = (NUM_GROUPS * GROUP_BITS)'(diff[MAIN_BITS-1:0]);

  always_comb begin
    logic group_fail;
    logic first;
    group_any   = 1'b0;
    group_multi = 1'b0;
    group_idx   = '0;
    first_bits  = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_fail = |main_diff[g*GROUP_BITS+:GROUP_BITS];
      first = group_fail & ~group_any;
      group_idx |= first ? GROUP_IDX_W'(g) : '0;
      first_bits |= first ? main_diff[g*GROUP_BITS+:GROUP_BITS] : '0;
      group_multi |= group_fail & group_any;
      group_any |= group_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_any_q   <= group_any & cmp_en;
    s1_multi_q <= group_multi & cmp_en;
    s1_group_q <= group_idx & {GROUP_IDX_W{cmp_en}};
    s1_first_q <= first_bits & {GROUP_BITS{cmp_en}};
    s1_spio_q  <= diff[MAIN_BITS] & cmp_en;
  end

  // Compare stage 2: the fail report
  fail_rpt_t rpt;
  fail_rpt_t s2_rpt_q;

  always_comb begin
    logic bit_any;
    logic bit_multi;
    logic [BIT_SEL_W-1:0] bit_idx;

    bit_any   = 1'b0;
    bit_multi = 1'b0;
    bit_idx   = '0;
    for (int j = GROUP_BITS - 1; j >= 0; j--) begin
      if (s1_first_q[j]) begin
        bit_idx = BIT_SEL_W'(j);
      end
    end
    for (int j = 0; j < GROUP_BITS; j++) begin
      bit_multi |= bit_any & s1_first_q[j];
      bit_any |= s1_first_q[j];
    end

    rpt.fail  = s1_any_q;
    rpt.multi = s1_multi_q | bit_multi;
    rpt.idx   = {s1_group_q, bit_idx};
    rpt.spio  = s1_spio_q;
  end

  always_ff @(posedge i_clk) begin
    s2_rpt_q <= rpt;
  end

  assign o_rpt = s2_rpt_q;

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

  a_rpt_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(cmp_en, 2) |-> o_rpt == '0)
  else $error("collar %0d: report without an active compare", ID);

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

endmodule
