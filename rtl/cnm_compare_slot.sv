// Compare slot of one lane. The slot word (the OR of its arrays' read words) is
// XORed with the expected word and reduced in byte groups in stage 1, which
// keeps the lowest failing group. Stage 2 finds the lowest failing bit of that
// group and registers the report. A read without compare enable leaves a zero
// report, which is how X blocking reaches the lane.
module cnm_compare_slot
  import cnm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                          i_valid,
    input arr_type_e                     i_type,
    input logic      [MAX_PHYS_BITS-1:0] i_word,
    input logic      [MAX_PHYS_BITS-1:0] i_expected,

    output fail_rpt_t o_rpt
);

  localparam int unsigned GROUP_BITS = 8;
  localparam int unsigned NUM_GROUPS = DAT_BITS / GROUP_BITS;
  localparam int unsigned BIT_SEL_W = $clog2(GROUP_BITS);
  localparam int unsigned GROUP_IDX_W = BIT_IDX_W - BIT_SEL_W;

  logic [MAX_PHYS_BITS-1:0] diff;
  logic [DAT_BITS-1:0] main_diff;
  logic spio_diff;

  assign diff = i_word ^ i_expected;

  // The spare I/O of a tag or snoop-filter word lies among the main bits of a
  // data word
  always_comb begin
    main_diff = diff[DAT_BITS-1:0];
    case (i_type)
      ARR_DAT: begin
        spio_diff = diff[DAT_BITS];
      end
      ARR_TAG: begin
        spio_diff = diff[TAG_BITS];
        main_diff[TAG_BITS] = 1'b0;
      end
      default: begin
        spio_diff = diff[SF_BITS];
        main_diff[SF_BITS] = 1'b0;
      end
    endcase
  end

  // Stage 1, group reduce
  logic group_any;
  logic group_multi;
  logic [GROUP_IDX_W-1:0] group_idx;
  logic [GROUP_BITS-1:0] first_bits;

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

  // Reads of words not yet written in the run come without compare enable,
  // and only the valid bit keeps their X out of the report.
  logic s1_valid_q;
  logic s1_any_q;
  logic s1_multi_q;
  logic [GROUP_IDX_W-1:0] s1_group_q;
  logic [GROUP_BITS-1:0] s1_first_q;
  logic s1_spio_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= i_valid;
    end
    s1_any_q   <= group_any;
    s1_multi_q <= group_multi;
    s1_group_q <= group_idx;
    s1_first_q <= first_bits;
    s1_spio_q  <= spio_diff;
  end

  // Stage 2, bit encoder
  fail_rpt_t rpt;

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

  fail_rpt_t rpt_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_q <= '0;
    end else begin
      rpt_q <= s1_valid_q ? rpt : '0;
    end
  end

  assign o_rpt = rpt_q;

`ifndef SYNTHESIS
  // Assertions
  a_rpt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(rpt_q))
  else $error("compare slot: unknown report");

  a_rpt_after_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rpt_q != '0 |-> $past(i_valid, 2))
  else $error("compare slot: report without a compared read");

  a_fail_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_q && s1_any_q |=> rpt_q.fail && (rpt_q.multi || $onehot(
      $past(s1_first_q)
  )))
  else $error("compare slot: failing report without its bit");
`endif

endmodule
