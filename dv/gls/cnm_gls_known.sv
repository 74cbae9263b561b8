// Control outputs known out of reset, bound into the netlist top for the
// gate-level runs. The testbenches check the bank ports, func_ready, the
// eFuse request, the interrupt and the way locks; this adds the rest.
module cnm_gls_known
  import cnm_pkg::*;
#(
    parameter bit FIELD = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tck,
    input logic i_trst_n,
    input logic o_tdo_oe,
    input efuse_req_t o_efuse,
    input apb_rsp_t o_apb_rsp,
    input logic o_cc_test_mode,
    input logic o_cc_clk_en,
    input logic o_cc_scan_en,
    input logic o_cc_tp_en,
    input logic o_cc_rst
);

  // Checked only once each domain has seen its reset, since the test
  // bench holds trst_n high before it first resets the TAP
  logic clk_reset_seen = 1'b0;
  logic tck_reset_seen = 1'b0;

  always @(posedge i_clk) if (i_rst_n === 1'b0) clk_reset_seen <= 1'b1;
  always @(posedge i_tck) if (i_trst_n === 1'b0) tck_reset_seen <= 1'b1;

  a_known_efuse :
  assert property (@(posedge i_clk) clk_reset_seen && i_rst_n |->
                   !$isunknown({o_efuse.req, o_efuse.prog}))
  else $error("eFuse request unknown out of reset");

  // The controller outputs take their idle values at the first reset edge
  // and hold the controller in reset, so they are checked in reset as well
  a_known_cc :
  assert property (@(posedge i_clk) clk_reset_seen |->
                   !$isunknown({o_cc_test_mode, o_cc_clk_en, o_cc_scan_en, o_cc_tp_en, o_cc_rst}))
  else $error("cache controller test control unknown after the first reset edge");

  a_known_tdo_oe :
  assert property (@(negedge i_tck) tck_reset_seen && i_trst_n |-> !$isunknown(o_tdo_oe))
  else $error("o_tdo_oe unknown out of TAP reset");

  if (FIELD) begin : g_field
    a_known_apb :
    assert property (@(posedge i_clk) clk_reset_seen && i_rst_n |->
                     !$isunknown({o_apb_rsp.pready, o_apb_rsp.pslverr}))
    else $error("APB response control unknown out of reset");
  end

endmodule
