// Factory build: TAP access only
module cnm_mbist_factory
  import cnm_pkg::*;
#(
  parameter logic [LBIST_W-1:0] LBIST_SEED = LBIST_DEFAULT_SEED,
  parameter int unsigned LBIST_PATTERNS = LBIST_DEFAULT_PATTERNS,
  parameter int unsigned LBIST_SHIFT = LBIST_DEFAULT_SHIFT,
  parameter int unsigned LBIST_DIV = LBIST_DEFAULT_DIV,
  parameter int unsigned LBIST_DEAD = LBIST_DEFAULT_DEAD,
  parameter int unsigned LBIST_CAPTURES = LBIST_DEFAULT_CAPTURES,
  parameter int unsigned LBIST_RST_LEN = LBIST_DEFAULT_RST_LEN,
  parameter bit LBIST_TP_EN = LBIST_DEFAULT_TP_EN,
  parameter bit LBIST_REPEAT = LBIST_DEFAULT_REPEAT,
  parameter logic [NUM_SCAN_PATHS-1:0] LBIST_MASK = '0,
  parameter logic [LBIST_W-1:0] LBIST_EXPECT = '0
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // TAP
  input  logic i_tck,
  input  logic i_trst_n,
  input  logic i_tms,
  input  logic i_tdi,
  output logic o_tdo,
  output logic o_tdo_oe,

  input  logic i_bist_on_reset,
  input  logic i_lbist_on_reset,
  output logic o_func_ready,

  // Logic BIST of the cache controller
  output logic                      o_cc_test_mode,
  output logic                      o_cc_clk_en,
  output logic                      o_cc_scan_en,
  output logic                      o_cc_tp_en,
  output logic [NUM_SCAN_PATHS-1:0] o_cc_scan_in,
  input  logic [NUM_SCAN_PATHS-1:0] i_cc_scan_out,
  output logic                      o_cc_rst,

  // Bank ports
  input  dat_req_t   [NUM_BANKS-1:0] i_dat_req,
  output logic       [NUM_BANKS-1:0] o_dat_ready,
  output dat_rdata_t [NUM_BANKS-1:0] o_dat_rdata,
  input  tag_req_t   [NUM_BANKS-1:0] i_tag_req,
  output logic       [NUM_BANKS-1:0] o_tag_ready,
  output tag_rdata_t [NUM_BANKS-1:0] o_tag_rdata,
  input  sf_req_t    [NUM_BANKS-1:0] i_sf_req,
  output logic       [NUM_BANKS-1:0] o_sf_ready,
  output sf_rdata_t  [NUM_BANKS-1:0] o_sf_rdata,

  // eFuse
  output efuse_req_t o_efuse,
  input  efuse_rsp_t i_efuse
);

  // The core's field-build outputs stay open in this build
  apb_rsp_t unused_apb_rsp;
  logic unused_irq;
  lock_req_t [NUM_BANKS-1:0] unused_lock_req;
  logic unused_ret_req;
  logic [RET_LEVEL_W-1:0] unused_ret_level;
  logic unused_pm_hold_ack;

  cnm_mbist_core #(
    .BUILD          (BUILD_FACTORY),
    .LBIST_SEED     (LBIST_SEED),
    .LBIST_PATTERNS (LBIST_PATTERNS),
    .LBIST_SHIFT    (LBIST_SHIFT),
    .LBIST_DIV      (LBIST_DIV),
    .LBIST_DEAD     (LBIST_DEAD),
    .LBIST_CAPTURES (LBIST_CAPTURES),
    .LBIST_RST_LEN  (LBIST_RST_LEN),
    .LBIST_TP_EN    (LBIST_TP_EN),
    .LBIST_REPEAT   (LBIST_REPEAT),
    .LBIST_MASK     (LBIST_MASK),
    .LBIST_EXPECT   (LBIST_EXPECT)
  ) u_core (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tck           (i_tck),
    .i_trst_n        (i_trst_n),
    .i_tms           (i_tms),
    .i_tdi           (i_tdi),
    .o_tdo           (o_tdo),
    .o_tdo_oe        (o_tdo_oe),
    .i_bist_on_reset (i_bist_on_reset),
    .i_lbist_on_reset(i_lbist_on_reset),
    .o_func_ready    (o_func_ready),
    .o_cc_test_mode  (o_cc_test_mode),
    .o_cc_clk_en     (o_cc_clk_en),
    .o_cc_scan_en    (o_cc_scan_en),
    .o_cc_tp_en      (o_cc_tp_en),
    .o_cc_scan_in    (o_cc_scan_in),
    .i_cc_scan_out   (i_cc_scan_out),
    .o_cc_rst        (o_cc_rst),
    .i_dat_req       (i_dat_req),
    .o_dat_ready     (o_dat_ready),
    .o_dat_rdata     (o_dat_rdata),
    .i_tag_req       (i_tag_req),
    .o_tag_ready     (o_tag_ready),
    .o_tag_rdata     (o_tag_rdata),
    .i_sf_req        (i_sf_req),
    .o_sf_ready      (o_sf_ready),
    .o_sf_rdata      (o_sf_rdata),
    .o_efuse         (o_efuse),
    .i_efuse         (i_efuse),
    .i_apb_req       ('0),
    .o_apb_rsp       (unused_apb_rsp),
    .o_irq           (unused_irq),
    .o_lock_req      (unused_lock_req),
    .i_lock_gnt      ('0),
    .i_coh_evt       ('0),
    .o_ret_req       (unused_ret_req),
    .o_ret_level     (unused_ret_level),
    .i_ret_ack       (1'b0),
    .i_pm_hold_req   (1'b0),
    .o_pm_hold_ack   (unused_pm_hold_ack)
  );

endmodule
