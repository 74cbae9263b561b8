// Bank pair: the two bank ports of pair PAIR with their collars and arrays,
// the pair's shared spare array and, in the field build, the online port in
// front of each bank. The spare takes its requests from whichever bank its
// map selects and returns each bank its own read word. The core holds four.
module cnm_bank_pair
  import cnm_pkg::*;
  import cnm_online_pkg::*;
#(
    parameter int unsigned PAIR = 0,
    parameter bit FIELD = 1'b0,
    parameter int unsigned DAT_DEPTH = DAT_ROWS,
    localparam int unsigned BANK_BASE = 2 * PAIR,
    localparam int unsigned DAT_PROW_W = $clog2(DAT_DEPTH + NUM_SPARE_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_en,
    input logic i_func_mode,
    input logic i_not_nominal,

    // Functional ports of the two banks
    input  dat_req_t   [1:0] i_dat_req,
    output logic       [1:0] o_dat_ready,
    output dat_rdata_t [1:0] o_dat_rdata,
    input  tag_req_t   [1:0] i_tag_req,
    output logic       [1:0] o_tag_ready,
    output tag_rdata_t [1:0] o_tag_rdata,
    input  sf_req_t    [1:0] i_sf_req,
    output logic       [1:0] o_sf_ready,
    output sf_rdata_t  [1:0] o_sf_rdata,
    output logic       [1:0] o_port_err,

    // Test path
    input  arr_type_e                           i_type,
    input  act_cmd_t                            i_act,
    input  test_op_t                            i_op,
    output fail_rpt_t [1:0][SLOTS_PER_BANK-1:0] o_rpt,

    // Any chip enable of the pair's arrays in this cycle
    output logic o_ce_any,

    // Repair chain segments of the two banks and of the spare
    input  logic       i_chain_shift,
    input  logic [1:0] i_chain_dat,
    output logic [1:0] o_chain_dat,
    input  logic [1:0] i_chain_tag,
    output logic [1:0] o_chain_tag,
    input  logic [1:0] i_chain_sf,
    output logic [1:0] o_chain_sf,
    input  logic       i_chain_spare,
    output logic       o_chain_spare,

    // Entry load and online engine (field build)
    input  entry_load_t       i_entry_load,
    input  onl_cmd_t          i_onl_cmd,
    output onl_rsp_t    [1:0] o_onl_rsp,

    // Map and spare entries of the pair's spare
    output spare_map_t                        o_spare_map,
    output spare_entry_t [NUM_SPARE_ROWS-1:0] o_spare_entries
);

  // Links between the banks and the spare array
  dat_req_t [1:0] bp_dat_req;
  logic [1:0] bp_dat_spare;
  logic [1:0] bp_dat_ready;
  dat_rdata_t [1:0] bp_dat_rdata;
  spare_map_t spare_map;
  spare_entry_t [NUM_SPARE_ROWS-1:0] spare_entries;
  col_entry_t spare_col;
  logic spare_active;
  logic [1:0][DAT_PHYS_BITS-1:0] spare_rdata;
  logic [1:0] spare_ce;
  logic [1:0] spare_we;
  logic [1:0][DAT_PROW_W-1:0] spare_row;
  logic [1:0][DAT_PHYS_BITS-1:0] spare_wdata;
  logic [1:0] bank_ce_any;
  logic spare_ce_any;
  logic [1:0] test_mode;
  logic [1:0] spare_test_ce;
  logic [1:0] spare_test_we;
  logic [1:0] spare_act_set;
  logic [1:0] spare_load;
  logic [1:0][NUM_SPARE_ROWS-1:0] load_hit;
  logic [1:0][NUM_SPARE_ROWS-1:0] load_set;
  logic [1:0][ROW_W-1:0] load_row;

  // Online ports on the data request path
  if (FIELD) begin : g_field
    for (genvar i = 0; i < 2; i++) begin : g_port
      cnm_online_port #(
          .BANK (BANK_BASE + i),
          .DEPTH(DAT_DEPTH)
      ) u_online_port (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_dat_req    (i_dat_req[i]),
          .o_dat_ready  (o_dat_ready[i]),
          .o_dat_rdata  (o_dat_rdata[i]),
          .o_bp_req     (bp_dat_req[i]),
          .o_bp_spare   (bp_dat_spare[i]),
          .i_bp_ready   (bp_dat_ready[i]),
          .i_bp_test_mode(test_mode[i]),
          .i_bp_rdata   (bp_dat_rdata[i]),
          .i_cmd        (i_onl_cmd),
          .o_rsp        (o_onl_rsp[i])
      );
    end
  end else begin : g_factory
    // verilator lint_off UNUSEDSIGNAL
    logic unused_field_in;
    assign unused_field_in = ^{i_onl_cmd, i_entry_load};
    // verilator lint_on UNUSEDSIGNAL

    assign bp_dat_req   = i_dat_req;
    assign bp_dat_spare = '0;
    assign o_dat_ready  = bp_dat_ready;
    assign o_dat_rdata  = bp_dat_rdata;
    assign o_onl_rsp    = '0;
  end

  // Bank ports
  for (genvar i = 0; i < 2; i++) begin : g_bank
    cnm_bank_port #(
        .BANK      (BANK_BASE + i),
        .ENTRY_LOAD(FIELD),
        .DAT_DEPTH (DAT_DEPTH)
    ) u_bank_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_func_en      (i_func_en),
        .i_func_mode    (i_func_mode),
        .i_not_nominal  (i_not_nominal),
        .i_dat_req      (bp_dat_req[i]),
        .o_dat_ready    (bp_dat_ready[i]),
        .o_dat_rdata    (bp_dat_rdata[i]),
        .i_tag_req      (i_tag_req[i]),
        .o_tag_ready    (o_tag_ready[i]),
        .o_tag_rdata    (o_tag_rdata[i]),
        .i_sf_req       (i_sf_req[i]),
        .o_sf_ready     (o_sf_ready[i]),
        .o_sf_rdata     (o_sf_rdata[i]),
        .o_port_err     (o_port_err[i]),
        .i_type         (i_type),
        .i_act          (i_act),
        .i_op           (i_op),
        .o_rpt          (o_rpt[i]),
        .o_ce_any       (bank_ce_any[i]),
        .i_chain_shift  (i_chain_shift),
        .i_chain_dat    (i_chain_dat[i]),
        .o_chain_dat    (o_chain_dat[i]),
        .i_chain_tag    (i_chain_tag[i]),
        .o_chain_tag    (o_chain_tag[i]),
        .i_chain_sf     (i_chain_sf[i]),
        .o_chain_sf     (o_chain_sf[i]),
        .i_entry_load   (FIELD ? i_entry_load : '0),
        .i_dat_spare    (bp_dat_spare[i]),
        .i_spare_map    (spare_map),
        .i_spare_spare  (spare_entries),
        .i_spare_col    (spare_col),
        .i_spare_rdata  (spare_rdata[i]),
        .o_spare_func_ce(spare_ce[i]),
        .o_spare_func_we(spare_we[i]),
        .o_spare_row    (spare_row[i]),
        .o_spare_wdata  (spare_wdata[i]),
        .o_test_mode    (test_mode[i]),
        .o_spare_test_ce(spare_test_ce[i]),
        .o_spare_test_we(spare_test_we[i]),
        .o_spare_act_set(spare_act_set[i]),
        .i_spare_active (spare_active),
        .o_spare_load   (spare_load[i]),
        .o_load_hit     (load_hit[i]),
        .o_load_set     (load_set[i]),
        .o_load_row     (load_row[i])
    );
  end

  // Shared spare array, tested through the even bank
  cnm_spare_array #(
      .PAIR      (PAIR),
      .ENTRY_LOAD(FIELD),
      .DAT_DEPTH (DAT_DEPTH)
  ) u_spare (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_func_ce    (spare_ce),
      .i_func_we    (spare_we),
      .i_row        (spare_row),
      .i_wdata      (spare_wdata),
      .o_ce         (spare_ce_any),
      .i_test_mode  (test_mode[0]),
      .i_test_ce    (spare_test_ce[0]),
      .i_test_we    (spare_test_we[0]),
      .i_act_clear  (i_act.clear),
      .i_act_set    (spare_act_set[0]),
      .o_act        (spare_active),
      .o_rdata      (spare_rdata),
      .o_spare      (spare_entries),
      .o_col        (spare_col),
      .o_map        (spare_map),
      .i_chain_shift(i_chain_shift),
      .i_chain_si   (i_chain_spare),
      .o_chain_so   (o_chain_spare),
      .i_load       (spare_load),
      .i_load_hit   (load_hit),
      .i_load_set   (load_set),
      .i_load_row   (load_row),
      .i_entry_load (FIELD ? i_entry_load : '0)
  );

  assign o_ce_any = (|bank_ce_any) | spare_ce_any;
  assign o_spare_map = spare_map;
  assign o_spare_entries = spare_entries;

  // The test side of the spare comes from the even bank only
  // verilator lint_off UNUSEDSIGNAL
  logic unused_odd_test;
  assign unused_odd_test = ^{test_mode[1], spare_test_ce[1], spare_test_we[1], spare_act_set[1]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
