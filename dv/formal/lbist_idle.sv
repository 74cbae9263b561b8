// Logic BIST proof: the controller outputs hold their idle values outside a session
module cnm_fml_lbist_idle
  import cnm_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input reg_req_t                      reg_req,
    input logic                          accept,
    input logic                          poweron,
    input logic                          start,
    input logic     [NUM_SCAN_PATHS-1:0] scan_out
);

  // Power-on settings of the specification's table
  localparam lbist_cfg_t RESET_CFG = '{
      ctrl: '{
          reserved1: '0,
          rst_len: LBIST_RST_LEN_W'(16),
          reserved0: '0,
          dead: LBIST_DEAD_W'(4),
          reserved: '0,
          div: 2'd0,
          repeat_run: 1'b1,
          tp_en: 1'b1,
          captures: 2'd1
      },
      shift: LBIST_SHIFT_W'(1024),
      patterns: LBIST_PATTERNS_W'(256),
      seed: LBIST_W'(1),
      mask: '0,
      expect_sig: '0
  };
  localparam logic [LBIST_RST_LEN_W-1:0] RST_LEN = RESET_CFG.ctrl.rst_len;

  reg_rsp_t reg_rsp;
  logic cfg_ok;
  logic done;
  logic test_mode;
  logic clk_en;
  logic scan_en;
  logic tp_en;
  logic [NUM_SCAN_PATHS-1:0] scan_in;
  logic cc_rst;

  cnm_lbist #(
      .RESET_CFG(RESET_CFG)
  ) u_lbist (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .o_cfg_ok      (cfg_ok),
      .i_accept      (accept),
      .i_poweron     (poweron),
      .i_start       (start),
      .o_done        (done),
      .o_cc_test_mode(test_mode),
      .o_cc_clk_en   (clk_en),
      .o_cc_scan_en  (scan_en),
      .o_cc_tp_en    (tp_en),
      .o_cc_scan_in  (scan_in),
      .i_cc_scan_out (scan_out),
      .o_cc_rst      (cc_rst)
  );

  // The trace starts in reset. Every other input is free: register writes,
  // accepts and starts in any cycle, with any settings.
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Session window as the ports show it. A session runs from its start
  // (cycle 0) to its done (the last cycle of the reset pulse), and a reset
  // edge ends it at once.
  logic no_session;
  logic no_session_q;
  logic since_reset;
  logic [LBIST_RST_LEN_W-1:0] reset_age;
  logic rst_n_q;
  logic [NUM_SCAN_PATHS-1:0] scan_in_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      no_session  <= 1'b1;
      since_reset <= 1'b1;
      reset_age   <= '0;
    end else begin
      if (start) begin
        no_session  <= 1'b0;
        since_reset <= 1'b0;
      end else if (done) begin
        no_session  <= 1'b1;
        since_reset <= 1'b0;
      end
      if (reset_age < RST_LEN) reset_age <= reset_age + 1'b1;
    end
    no_session_q <= no_session;
    rst_n_q <= rst_n;
    scan_in_q <= scan_in;
  end

  always @(posedge clk) begin
    if (started) begin
      // Idle values, with the controller reset only in the first RST_LEN
      // cycles after a reset
      if (no_session) begin
        assert (clk_en);
        assert (!test_mode);
        assert (!scan_en);
        assert (!tp_en);
        assert (cc_rst == (since_reset && reset_age < RST_LEN));
      end

      // Scan input 0 after reset, then held outside a session
      if (no_session && since_reset) assert (scan_in == '0);
      if (no_session && no_session_q && rst_n_q) assert (scan_in == scan_in_q);

      // Every controller reset holds the other outputs idle, and done
      // falls in the last cycle of the session's reset pulse
      if (cc_rst) assert (clk_en && !test_mode && !scan_en && !tp_en);
      if (done) assert (cc_rst);
    end
  end

endmodule
