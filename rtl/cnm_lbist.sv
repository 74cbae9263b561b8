// Logic BIST of the cache controller, a STUMPS controller over its 32 scan
// paths. A session copies the settings when the scheduler accepts it, then
// runs one or two runs of loads, dead gaps and captures with the PRPG feeding
// the paths through the phase shifter and the MISR compacting what comes out.
// Every controller output is a registered decode of the next phase, and the
// PRPG, the boundary stages and the MISR step on the registered shift enable.
module cnm_lbist
  import cnm_pkg::*;
  import cnm_lbist_pkg::*;
#(
    parameter lbist_cfg_t RESET_CFG = '{
        ctrl: '{
            reserved1: '0,
            rst_len: LBIST_RST_LEN_W'(LBIST_DEFAULT_RST_LEN),
            reserved0: '0,
            dead: LBIST_DEAD_W'(LBIST_DEFAULT_DEAD),
            reserved: '0,
            div: 2'($clog2(LBIST_DEFAULT_DIV)),
            repeat_run: LBIST_DEFAULT_REPEAT,
            tp_en: LBIST_DEFAULT_TP_EN,
            captures: 2'(LBIST_DEFAULT_CAPTURES)
        },
        shift: LBIST_SHIFT_W'(LBIST_DEFAULT_SHIFT),
        patterns: LBIST_PATTERNS_W'(LBIST_DEFAULT_PATTERNS),
        seed: LBIST_DEFAULT_SEED,
        mask: '0,
        expect_sig: '0
    }
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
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

  // One counter times every phase: gap and capture cycles, shift pulses of a
  // load (N - 1 = SHIFT + 1 at most 1,025) and reset cycles
  localparam int unsigned COUNT_W = LBIST_SHIFT_W;
  localparam int unsigned DIV_W = 3;

  typedef enum logic [3:0] {
    ST_RST_HOLD,  // controller reset after i_rst_n, no session
    ST_IDLE,
    ST_ENTRY,
    ST_LOAD,
    ST_GAP_CAPTURE,
    ST_CAPTURE,
    ST_GAP_LOAD,
    ST_END,
    ST_CHECK,
    ST_RESET  // controller reset pulse that ends a session
  } state_e;

  // Settings registers
  logic [1:0] captures_r;
  logic tp_en_r;
  logic repeat_r;
  logic [1:0] div_r;
  logic [LBIST_DEAD_W-1:0] dead_r;
  logic [LBIST_RST_LEN_W-1:0] rst_len_r;
  logic [LBIST_SHIFT_W-1:0] shift_r;
  logic [LBIST_PATTERNS_W-1:0] patterns_r;
  logic [LBIST_W-1:0] seed_r;
  logic [NUM_SCAN_PATHS-1:0] mask_r;
  logic [LBIST_W-1:0] expect_r;
  lbist_cfg_t cfg_nxt;
  logic cfg_ok_r;

  // Session copy of the settings. The seed and the expected signature are
  // kept in SIG2 and SIG1, which read 0 while a session is busy.
  logic [1:0] run_captures_r;
  logic run_tp_en_r;
  logic run_repeat_r;
  logic [1:0] run_div_r;
  logic [LBIST_DEAD_W-1:0] run_dead_r;
  logic [LBIST_RST_LEN_W-1:0] run_rst_len_r;
  logic [LBIST_SHIFT_W-1:0] run_shift_r;
  logic [LBIST_PATTERNS_W-1:0] run_patterns_r;
  logic [NUM_SCAN_PATHS-1:0] run_mask_r;

  // Sequencer
  state_e state_r;
  state_e state_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [DIV_W-1:0] div_count_r;
  logic [DIV_W-1:0] div_count_nxt;
  logic [DIV_W-1:0] div_last;
  logic [LBIST_PATTERNS_W-1:0] patterns_left_r;
  logic count_zero;
  logic run_start;
  logic second_run_r;
  logic first_load_r;
  logic session_end;

  // Controller outputs
  logic test_mode_r;
  logic clk_en_r;
  logic scan_en_r;
  logic tp_en_out_r;
  logic cc_rst_r;
  logic done_r;
  logic shift_edge;

  // Pattern path
  logic [LBIST_W-1:0] prpg;
  logic [NUM_SCAN_PATHS-1:0] phase_shift;
  logic [NUM_SCAN_PATHS-1:0] scan_in_r;
  logic [NUM_SCAN_PATHS-1:0] scan_out_r;
  logic [LBIST_W-1:0] misr;
  logic match_r;

  // Results
  logic busy_r;
  logic ended_r;
  logic pass_r;
  logic hard_r;
  logic unstable_r;
  logic poweron_r;
  logic [LBIST_W-1:0] sig1_r;
  logic [LBIST_W-1:0] sig2_r;
  logic [7:0] status;

  // Register port
  logic take;
  logic take_write;
  logic [UNIT_REG_W-1:0] offset;
  logic known;
  logic [31:0] rdata;
  logic ack_r;
  logic err_r;
  logic [31:0] rdata_r;

  // Register decode
  assign take = i_reg_req.valid && !ack_r;
  assign take_write = take && i_reg_req.write;
  assign offset = i_reg_req.addr[UNIT_REG_W-1:0];
  assign known = (offset <= LBIST_STATUS);

  assign status = {
    poweron_r && !busy_r,
    (hard_r || unstable_r) && !busy_r,
    unstable_r && !busy_r,
    hard_r && !busy_r,
    ended_r && !pass_r && !busy_r,
    pass_r && !busy_r,
    ended_r && !busy_r,
    busy_r
  };

  always_comb begin
    rdata = '0;
    case (offset)
      LBIST_CTRL: begin
        rdata[1:0] = captures_r;
        rdata[2] = tp_en_r;
        rdata[3] = repeat_r;
        rdata[5:4] = div_r;
        rdata[11:8] = dead_r;
        rdata[23:16] = rst_len_r;
      end
      LBIST_SHIFT: rdata[LBIST_SHIFT_W-1:0] = shift_r;
      LBIST_PATTERNS: rdata[LBIST_PATTERNS_W-1:0] = patterns_r;
      LBIST_SEED: rdata = seed_r;
      LBIST_MASK: rdata = mask_r;
      LBIST_EXPECT: rdata = expect_r;
      LBIST_SIG1: rdata = busy_r ? '0 : sig1_r;
      LBIST_SIG2: rdata = busy_r ? '0 : sig2_r;
      LBIST_STATUS: rdata[7:0] = status;
      default: rdata = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      err_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      ack_r   <= take;
      err_r   <= take && !known;
      rdata_r <= (take && !i_reg_req.write) ? rdata : '0;
    end
  end

  assign o_reg_rsp.ack   = ack_r;
  assign o_reg_rsp.err   = err_r;
  assign o_reg_rsp.rdata = rdata_r;

  // Settings writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captures_r <= RESET_CFG.ctrl.captures;
      tp_en_r <= RESET_CFG.ctrl.tp_en;
      repeat_r <= RESET_CFG.ctrl.repeat_run;
      div_r <= RESET_CFG.ctrl.div;
      dead_r <= RESET_CFG.ctrl.dead;
      rst_len_r <= RESET_CFG.ctrl.rst_len;
      shift_r <= RESET_CFG.shift;
      patterns_r <= RESET_CFG.patterns;
      seed_r <= RESET_CFG.seed;
      mask_r <= RESET_CFG.mask;
      expect_r <= RESET_CFG.expect_sig;
    end else if (take_write) begin
      case (offset)
        LBIST_CTRL: begin
          captures_r <= i_reg_req.wdata[1:0];
          tp_en_r <= i_reg_req.wdata[2];
          repeat_r <= i_reg_req.wdata[3];
          div_r <= i_reg_req.wdata[5:4];
          dead_r <= i_reg_req.wdata[11:8];
          rst_len_r <= i_reg_req.wdata[23:16];
        end
        LBIST_SHIFT: shift_r <= i_reg_req.wdata[LBIST_SHIFT_W-1:0];
        LBIST_PATTERNS: patterns_r <= i_reg_req.wdata[LBIST_PATTERNS_W-1:0];
        LBIST_SEED: seed_r <= i_reg_req.wdata;
        LBIST_MASK: mask_r <= i_reg_req.wdata;
        LBIST_EXPECT: expect_r <= i_reg_req.wdata;
        default: ;
      endcase
    end
  end

  // Command check on the values the registers hold from the next cycle, so
  // that o_cfg_ok never lags a write
  always_comb begin
    cfg_nxt = '0;
    cfg_nxt.ctrl.captures = captures_r;
    cfg_nxt.ctrl.dead = dead_r;
    cfg_nxt.ctrl.rst_len = rst_len_r;
    cfg_nxt.shift = shift_r;
    cfg_nxt.patterns = patterns_r;
    cfg_nxt.seed = seed_r;
    if (take_write) begin
      case (offset)
        LBIST_CTRL: begin
          cfg_nxt.ctrl.captures = i_reg_req.wdata[1:0];
          cfg_nxt.ctrl.dead = i_reg_req.wdata[11:8];
          cfg_nxt.ctrl.rst_len = i_reg_req.wdata[23:16];
        end
        LBIST_SHIFT: cfg_nxt.shift = i_reg_req.wdata[LBIST_SHIFT_W-1:0];
        LBIST_PATTERNS: cfg_nxt.patterns = i_reg_req.wdata[LBIST_PATTERNS_W-1:0];
        LBIST_SEED: cfg_nxt.seed = i_reg_req.wdata;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_ok_r <= lbist_cfg_ok(RESET_CFG);
    end else begin
      cfg_ok_r <= lbist_cfg_ok(cfg_nxt);
    end
  end

  assign o_cfg_ok = cfg_ok_r;

  // Session copy
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      run_captures_r <= captures_r;
      run_tp_en_r <= tp_en_r;
      run_repeat_r <= repeat_r;
      run_div_r <= div_r;
      run_dead_r <= dead_r;
      run_rst_len_r <= rst_len_r;
      run_shift_r <= shift_r;
      run_patterns_r <= patterns_r;
      run_mask_r <= mask_r;
    end
  end

  // Phase sequence
  assign count_zero = (count_r == '0);
  assign div_last   = {run_div_r == 2'd3, run_div_r[1], run_div_r != 2'd0};

  always_comb begin
    state_nxt = state_r;
    count_nxt = count_zero ? count_r : count_r - 1'b1;
    div_count_nxt = div_count_r;
    run_start = 1'b0;
    unique case (state_r)
      ST_RST_HOLD, ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_ENTRY;
          count_nxt = COUNT_W'(run_dead_r - 1'b1);
          run_start = 1'b1;
        end else if (count_zero) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_ENTRY, ST_GAP_LOAD: begin
        if (count_zero) begin
          state_nxt = ST_LOAD;
          count_nxt = COUNT_W'(run_shift_r) + 1'b1;
          div_count_nxt = div_last;
        end
      end
      ST_LOAD: begin
        if (div_count_r != '0) begin
          div_count_nxt = div_count_r - 1'b1;
          count_nxt = count_r;
        end else if (!count_zero) begin
          div_count_nxt = div_last;
        end else begin
          state_nxt = (patterns_left_r == '0) ? ST_END : ST_GAP_CAPTURE;
          count_nxt = COUNT_W'(run_dead_r - 1'b1);
        end
      end
      ST_GAP_CAPTURE: begin
        if (count_zero) begin
          state_nxt = ST_CAPTURE;
          count_nxt = COUNT_W'(run_captures_r - 1'b1);
        end
      end
      ST_CAPTURE: begin
        if (count_zero) begin
          state_nxt = ST_GAP_LOAD;
          count_nxt = COUNT_W'(run_dead_r - 1'b1);
        end
      end
      ST_END: begin
        if (count_zero) begin
          state_nxt = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (!match_r && run_repeat_r && !second_run_r) begin
          state_nxt = ST_ENTRY;
          count_nxt = COUNT_W'(run_dead_r - 1'b1);
          run_start = 1'b1;
        end else begin
          state_nxt = ST_RESET;
          count_nxt = COUNT_W'(run_rst_len_r - 1'b1);
        end
      end
      ST_RESET: begin
        if (count_zero) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  assign session_end = (state_r == ST_RESET) && count_zero;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_RST_HOLD;
      count_r <= COUNT_W'(RESET_CFG.ctrl.rst_len - 1'b1);
      div_count_r <= '0;
      second_run_r <= 1'b0;
      first_load_r <= 1'b0;
      patterns_left_r <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      div_count_r <= div_count_nxt;
      if (run_start) begin
        second_run_r <= (state_r == ST_CHECK);
        first_load_r <= 1'b1;
        patterns_left_r <= run_patterns_r;
      end else begin
        if (state_r == ST_LOAD && state_nxt != ST_LOAD) begin
          first_load_r <= 1'b0;
        end
        if (state_r == ST_CAPTURE && state_nxt != ST_CAPTURE) begin
          patterns_left_r <= patterns_left_r - 1'b1;
        end
      end
    end
  end

  // Controller outputs, decoded from the next phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_mode_r <= 1'b0;
      clk_en_r <= 1'b1;
      scan_en_r <= 1'b0;
      tp_en_out_r <= 1'b0;
      cc_rst_r <= 1'b1;
      done_r <= 1'b0;
    end else begin
      test_mode_r <= !(state_nxt inside {ST_RST_HOLD, ST_IDLE, ST_RESET});
      clk_en_r <= (state_nxt inside {ST_RST_HOLD, ST_IDLE, ST_CAPTURE, ST_RESET}) ||
          (state_nxt == ST_LOAD && div_count_nxt == '0);
      scan_en_r <= (state_nxt inside {ST_ENTRY, ST_LOAD, ST_GAP_LOAD});
      tp_en_out_r <= run_tp_en_r && !(state_nxt inside {ST_RST_HOLD, ST_IDLE, ST_RESET});
      cc_rst_r <= (state_nxt inside {ST_RST_HOLD, ST_RESET});
      done_r <= (state_nxt == ST_RESET) && (count_nxt == '0);
    end
  end

  assign o_cc_test_mode = test_mode_r;
  assign o_cc_clk_en = clk_en_r;
  assign o_cc_scan_en = scan_en_r;
  assign o_cc_tp_en = tp_en_out_r;
  assign o_cc_rst = cc_rst_r;
  assign o_done = done_r;

  // A shift edge ends every cycle in which the root gate opens with scan
  // enable set, so the boundary registers use exactly the controller's edges
  assign shift_edge = clk_en_r && scan_en_r;

  // PRPG and phase shifter
  cnm_lfsr #(
      .WIDTH(LBIST_W),
      .POLY (LBIST_POLY),
      .SEED (LBIST_W'(1))
  ) u_prpg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (run_start),
      .i_seed (sig2_r),
      .i_en   (shift_edge),
      .o_state(prpg)
  );

  always_comb begin
    for (int path = 0; path < NUM_SCAN_PATHS; path++) begin
      phase_shift[path] = prpg[LBIST_PS_TAPS[path][0]] ^ prpg[LBIST_PS_TAPS[path][1]] ^
          prpg[LBIST_PS_TAPS[path][2]];
    end
  end

  // Boundary stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_in_r <= '0;
    end else if (shift_edge) begin
      scan_in_r <= phase_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift_edge) begin
      scan_out_r <= i_cc_scan_out;
    end
  end

  assign o_cc_scan_in = scan_in_r;

  // Signature. The first load of a run shifts out functional state, so it is
  // not compacted.
  cnm_misr #(
      .WIDTH(LBIST_W),
      .POLY (LBIST_POLY),
      .SEED ('0)
  ) u_misr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (run_start),
      .i_seed ('0),
      .i_en   (shift_edge && !first_load_r),
      .i_data (scan_out_r & ~run_mask_r),
      .o_state(misr)
  );

  // Signature compare, one cycle ahead of the check. SIG1 holds the
  // expected signature in the first run and the first signature in the second.
  always_ff @(posedge i_clk) begin
    match_r <= (misr == sig1_r);
  end

  // Results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      ended_r <= 1'b0;
      pass_r <= 1'b0;
      hard_r <= 1'b0;
      unstable_r <= 1'b0;
      poweron_r <= 1'b0;
      sig1_r <= '0;
      sig2_r <= '0;
    end else if (i_accept) begin
      busy_r <= 1'b1;
      ended_r <= 1'b0;
      pass_r <= 1'b0;
      hard_r <= 1'b0;
      unstable_r <= 1'b0;
      poweron_r <= i_poweron;
      sig1_r <= expect_r;
      sig2_r <= seed_r;
    end else if (state_r == ST_CHECK) begin
      ended_r <= 1'b1;
      if (!second_run_r) begin
        sig1_r <= misr;
        pass_r <= match_r;
        if (match_r || !run_repeat_r) begin
          sig2_r <= '0;
        end
      end else begin
        sig2_r <= misr;
        hard_r <= match_r;
        unstable_r <= !match_r;
      end
    end else if (session_end) begin
      busy_r <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (lbist_cfg_ok(RESET_CFG))
    else $fatal(1, "cnm_lbist: the reset settings fail the session command checks");
    assert (LBIST_PS_MIN_SEPARATION >= 64'd1 << 24)
    else $fatal(1, "cnm_lbist: phase shifter streams closer than 2^24 steps");
  end

  // Idle values outside a session
  a_idle_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_RST_HOLD, ST_IDLE} |->
        o_cc_clk_en && !o_cc_test_mode && !o_cc_scan_en && !o_cc_tp_en)
  else $error("lbist: controller outputs not idle outside a session");

  a_reset_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cc_rst |-> o_cc_clk_en && !o_cc_test_mode && !o_cc_scan_en && !o_cc_tp_en)
  else $error("lbist: controller reset with test outputs active");

  // Scan enable changes only with the controller clock stopped. The change
  // on a reset edge is exempt, as is any step in the cycle after a reset.
  a_scan_en_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_cc_scan_en
  ) |-> !o_cc_clk_en)
  else $error("lbist: scan enable changed while the controller clock runs");

  // Pattern path moves only on shift edges, the PRPG and MISR also at a run start
  a_prpg_shift_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      prpg
  ) |-> $past(
      shift_edge || run_start
  ))
  else $error("lbist: PRPG moved without a shift edge");

  a_misr_shift_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      misr
  ) |-> $past(
      shift_edge && !first_load_r || run_start
  ))
  else $error("lbist: MISR moved without a compacting shift edge");

  a_boundary_shift_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      shift_edge
  ) |-> $stable(
      scan_in_r
  ) && $stable(
      scan_out_r
  ))
  else $error("lbist: a boundary stage moved without a shift edge");

  // Scheduler handshake
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> !busy_r)
  else $error("lbist: session accepted while one is busy");

  a_start_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> busy_r && !i_accept && state_r inside {ST_RST_HOLD, ST_IDLE})
  else $error("lbist: start without an accepted session");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("lbist: done longer than one cycle");

  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> busy_r ##1 !busy_r)
  else $error("lbist: done without the end of a session");

  // One result class at a time
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_r || hard_r || unstable_r |-> ended_r && $onehot(
      {pass_r, hard_r, unstable_r}
  ))
  else $error("lbist: more than one result class");

  a_status_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !busy_r |-> (status[LBIST_ST_DONE] == (status[LBIST_ST_PASS] || status[LBIST_ST_FAIL])) &&
        !(status[LBIST_ST_PASS] && status[LBIST_ST_FAIL]) &&
        (status[LBIST_ST_REPEATED] == (status[LBIST_ST_HARD] || status[LBIST_ST_UNSTABLE])) &&
        (!status[LBIST_ST_REPEATED] || status[LBIST_ST_FAIL]))
  else $error("lbist: status bits inconsistent");

  // Register port
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |=> !o_reg_rsp.ack)
  else $error("lbist registers: ack longer than one cycle");
`endif

endmodule
