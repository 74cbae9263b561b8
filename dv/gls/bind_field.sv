// Extra output checks on the field build's netlist
bind cnm_mbist_field cnm_gls_known #(
    .FIELD(1'b1)
) u_gls_known (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tck         (i_tck),
    .i_trst_n      (i_trst_n),
    .o_tdo_oe      (o_tdo_oe),
    .o_efuse       (o_efuse),
    .o_apb_rsp     (o_apb_rsp),
    .o_cc_test_mode(o_cc_test_mode),
    .o_cc_clk_en   (o_cc_clk_en),
    .o_cc_scan_en  (o_cc_scan_en),
    .o_cc_tp_en    (o_cc_tp_en),
    .o_cc_rst      (o_cc_rst)
);
