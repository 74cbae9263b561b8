// Factory build: TAP access only
module cnm_mbist_factory
  import cnm_pkg::*;
(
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
  output logic o_func_ready,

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

  cnm_mbist_core #(
    .BUILD (BUILD_FACTORY)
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
    .o_func_ready    (o_func_ready),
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
    .i_coh_evt       ('0)
  );

endmodule
