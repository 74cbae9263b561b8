// Logic BIST controllers of the unit testbench, with the test's and the default reset settings
module tb_lbist_pair
  import cnm_pkg::*;
#(
    parameter lbist_cfg_t RESET_CFG = '0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_defaults,
    input  reg_req_t                      i_reg_req,
    output reg_rsp_t                      o_reg_rsp,
    output logic                          o_cfg_ok,
    input  logic                          i_accept,
    input  logic                          i_poweron,
    input  logic                          i_start,
    output logic                          o_done,
    output logic                          o_cc_test_mode,
    output logic                          o_cc_clk_en,
    output logic                          o_cc_scan_en,
    output logic                          o_cc_tp_en,
    output logic     [NUM_SCAN_PATHS-1:0] o_cc_scan_in,
    input  logic     [NUM_SCAN_PATHS-1:0] i_cc_scan_out,
    output logic                          o_cc_rst
);

  typedef struct packed {
    reg_rsp_t                  reg_rsp;
    logic                      cfg_ok;
    logic                      done;
    logic                      cc_test_mode;
    logic                      cc_clk_en;
    logic                      cc_scan_en;
    logic                      cc_tp_en;
    logic [NUM_SCAN_PATHS-1:0] cc_scan_in;
    logic                      cc_rst;
  } lbist_out_t;

  lbist_out_t out_set;
  lbist_out_t out_defaults;
  lbist_out_t out_chosen;

  // The controller that i_defaults leaves out sees an idle register port and
  // no session handshake, so its assertions stay quiet
  reg_req_t   req_set;
  reg_req_t   req_defaults;

  assign req_set = i_defaults ? '0 : i_reg_req;
  assign req_defaults = i_defaults ? i_reg_req : '0;

  cnm_lbist #(
      .RESET_CFG(RESET_CFG)
  ) u_set (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (req_set),
      .o_reg_rsp     (out_set.reg_rsp),
      .o_cfg_ok      (out_set.cfg_ok),
      .i_accept      (i_accept && !i_defaults),
      .i_poweron     (i_poweron && !i_defaults),
      .i_start       (i_start && !i_defaults),
      .o_done        (out_set.done),
      .o_cc_test_mode(out_set.cc_test_mode),
      .o_cc_clk_en   (out_set.cc_clk_en),
      .o_cc_scan_en  (out_set.cc_scan_en),
      .o_cc_tp_en    (out_set.cc_tp_en),
      .o_cc_scan_in  (out_set.cc_scan_in),
      .i_cc_scan_out (i_cc_scan_out),
      .o_cc_rst      (out_set.cc_rst)
  );

  cnm_lbist u_defaults (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (req_defaults),
      .o_reg_rsp     (out_defaults.reg_rsp),
      .o_cfg_ok      (out_defaults.cfg_ok),
      .i_accept      (i_accept && i_defaults),
      .i_poweron     (i_poweron && i_defaults),
      .i_start       (i_start && i_defaults),
      .o_done        (out_defaults.done),
      .o_cc_test_mode(out_defaults.cc_test_mode),
      .o_cc_clk_en   (out_defaults.cc_clk_en),
      .o_cc_scan_en  (out_defaults.cc_scan_en),
      .o_cc_tp_en    (out_defaults.cc_tp_en),
      .o_cc_scan_in  (out_defaults.cc_scan_in),
      .i_cc_scan_out (i_cc_scan_out),
      .o_cc_rst      (out_defaults.cc_rst)
  );

  assign out_chosen = i_defaults ? out_defaults : out_set;

  assign o_reg_rsp = out_chosen.reg_rsp;
  assign o_cfg_ok = out_chosen.cfg_ok;
  assign o_done = out_chosen.done;
  assign o_cc_test_mode = out_chosen.cc_test_mode;
  assign o_cc_clk_en = out_chosen.cc_clk_en;
  assign o_cc_scan_en = out_chosen.cc_scan_en;
  assign o_cc_tp_en = out_chosen.cc_tp_en;
  assign o_cc_scan_in = out_chosen.cc_scan_in;
  assign o_cc_rst = out_chosen.cc_rst;

endmodule
