// Core of both builds: access path, scheduler, March engine, the four bank
// pairs with their arrays and shared spare arrays, fail capture, redundancy
// analysis, repair image, serial repair chain, fuse controller, the supply
// handshake controller and the logic BIST controller of the cache controller.
// BUILD selects the field-only units, and the LBIST parameters set the
// power-on settings of the logic BIST.
module cnm_mbist_core
  import cnm_pkg::*;
#(
  parameter int unsigned BUILD = BUILD_FACTORY,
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
  input  efuse_rsp_t i_efuse,

  // Field build only: APB4 slave, interrupt, way lock and coherence events
  input  apb_req_t                  i_apb_req,
  output apb_rsp_t                  o_apb_rsp,
  output logic                      o_irq,
  output lock_req_t [NUM_BANKS-1:0] o_lock_req,
  input  logic      [NUM_BANKS-1:0] i_lock_gnt,
  input  coh_evt_t  [NUM_BANKS-1:0] i_coh_evt,

  // Field build only: supply handshakes with the power controller
  output logic                   o_ret_req,
  output logic [RET_LEVEL_W-1:0] o_ret_level,
  input  logic                   i_ret_ack,
  input  logic                   i_pm_hold_req,
  output logic                   o_pm_hold_ack
);

  localparam bit FIELD = (BUILD == BUILD_FIELD);

  // Power-on settings of the logic BIST, with DIV given as its pulse spacing
  localparam lbist_cfg_t LBIST_CFG = '{
      ctrl: '{
          reserved1: '0,
          rst_len: LBIST_RST_LEN_W'(LBIST_RST_LEN),
          reserved0: '0,
          dead: LBIST_DEAD_W'(LBIST_DEAD),
          reserved: '0,
          div: 2'($clog2(LBIST_DIV)),
          repeat_run: LBIST_REPEAT,
          tp_en: LBIST_TP_EN,
          captures: 2'(LBIST_CAPTURES)
      },
      shift: LBIST_SHIFT_W'(LBIST_SHIFT),
      patterns: LBIST_PATTERNS_W'(LBIST_PATTERNS),
      seed: LBIST_SEED,
      mask: LBIST_MASK,
      expect_sig: LBIST_EXPECT
  };

  // The fields are checked before they are cut to their widths, so that an
  // out-of-range value cannot wrap into a legal one
  localparam bit LBIST_FIELDS_FIT = (LBIST_PATTERNS < (1 << LBIST_PATTERNS_W)) &&
      (LBIST_SHIFT < (1 << LBIST_SHIFT_W)) && (LBIST_DEAD < (1 << LBIST_DEAD_W)) &&
      (LBIST_RST_LEN < (1 << LBIST_RST_LEN_W)) && (LBIST_CAPTURES < 4);
  localparam bit LBIST_DIV_OK = (LBIST_DIV == 1) || (LBIST_DIV == 2) || (LBIST_DIV == 4) ||
      (LBIST_DIV == 8);

  if (!LBIST_FIELDS_FIT || !LBIST_DIV_OK || !lbist_cfg_ok(LBIST_CFG)) begin : g_lbist_cfg_bad
    $fatal(1, "logic BIST power-on settings fail the command checks");
  end

  // Register bus and configuration
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  reg_req_t tap_reg_req;
  reg_rsp_t tap_reg_rsp;

  // Field units on the register bus, interrupt sources
  reg_req_t onl_reg_req;
  reg_rsp_t onl_reg_rsp;
  reg_req_t rec_reg_req;
  reg_rsp_t rec_reg_rsp;
  logic onl_irq_repair;
  logic onl_irq_error;
  logic rec_irq_trigger;
  logic rec_irq_frozen;

  logic tap_logic_reset;
  logic tap_acc_valid;
  logic tap_acc_write;
  logic [REG_ADDR_W-1:0] tap_acc_addr;
  logic [31:0] tap_acc_wdata;
  logic [TAP_STATUS_W-1:0] tap_acc_status;
  logic [31:0] tap_acc_rdata;

  logic [5:0] cfg_budget;
  march_alg_e cfg_alg;
  logic cfg_row_fast;
  logic [NUM_BG-1:0] cfg_bg_mask;
  logic [ARRAY_ID_W-1:0] cfg_range_first;
  logic [ARRAY_ID_W-1:0] cfg_range_last;
  march_elem_t [MAX_ELEMS-1:0] cfg_elems;
  logic [4:0] cfg_num_elems;
  logic cmd_run;
  logic cmd_fuse_prog;
  logic cmd_reload;
  logic cmd_lbist;

  // Logic BIST
  reg_req_t lbist_reg_req;
  reg_rsp_t lbist_reg_rsp;
  logic lbist_settings_ok;
  logic lbist_accept;
  logic lbist_poweron;
  logic lbist_start;
  logic lbist_done;
  logic lbist_quiet;

  // Scheduler
  logic func_en;
  logic func_mode;
  logic onl_stop;
  logic onl_hold;
  logic onl_idle;
  logic sched_reload;
  act_cmd_t act;
  arr_type_e sess_type;
  logic march_start;
  march_alg_e march_alg;
  logic march_row_fast;
  logic [NUM_BG-1:0] march_bg_mask;
  logic march_busy;
  logic march_done;
  logic run_start;
  logic run_second;
  logic run_end;
  logic fuse_load;
  logic fuse_load_done;
  logic chain_load;
  logic chain_done;
  logic chain_err;
  logic img_clear;
  logic img_clear_done;
  logic res_clear;
  logic res_clear_done;
  logic sched_busy;
  logic poweron_done;
  logic run_done;
  logic cmd_err;
  logic [31:0] poweron_cycles;

  // March engine
  test_op_t test_op;
  logic elem_start;
  logic march_abort;

  // Low-voltage retention screening: register values, the RUN's copies,
  // the engine's pause handshake, errors and the hold
  ret_pause_t cfg_ret_pause;
  logic [RET_LEVEL_W-1:0] cfg_ret_level;
  logic [RET_TIMEOUT_W-1:0] cfg_ret_timeout;
  ret_pause_t run_ret_pause;
  logic [RET_LEVEL_W-1:0] run_ret_level;
  logic [RET_TIMEOUT_W-1:0] run_ret_timeout;
  logic screen_run;
  logic not_nominal;
  logic session_drop;
  logic lv_req;
  logic lv_ack;
  logic ret_err;
  ret_cause_e ret_cause;
  logic [ARRAY_ID_W-1:0] ret_id;
  logic [ARRAY_ID_W-1:0] sched_ret_id;
  logic ret_ack_sync;
  logic ret_ack_pin;
  logic pm_hold_req_pin;
  logic hold_req;
  logic hold_ready;
  logic access_hold;

  // Fail capture and analysis
  fail_rpt_t [NUM_BANKS-1:0][SLOTS_PER_BANK-1:0] bank_rpt;
  logic lanes_hold;
  logic lanes_idle;
  logic [NUM_LANES-1:0] lanes_overflow;
  logic [NUM_LANES-1:0][7:0] lanes_fail_count;
  logic [NUM_LANES-1:0] lanes_spio_seen;
  cnm_ra_pkg::lane_evt_t lane_evt;
  cnm_ra_pkg::lane_ctl_t lane_ctl;
  logic ra_ready;
  logic ra_done;
  logic ra_commit;
  logic [NUM_LANES-1:0] ra_retest;
  logic ra_unrep;
  logic ra_transient;
  logic analysis_transient;
  logic analysis_first_unrep;
  img_req_t analysis_img_req;
  res_wr_t analysis_res_wr;

  // Shared spare arrays: allocation at the end of a pass
  logic rerun_final;
  logic alloc_start;
  logic alloc_done;
  img_req_t alloc_img_req;
  res_wr_t alloc_res_wr;
  res_rd_t alloc_res_rd;
  logic alloc_res_rvalid;
  logic alloc_transient;
  logic sched_in_use_unrep;
  logic [NUM_SPARE_ARRAYS-1:0] spare_usable;

  // Repair image, result file and fuses
  img_req_t ra_img_req;
  img_rsp_t ra_img_rsp;
  img_req_t fuse_img_req;
  img_rsp_t fuse_img_rsp;
  img_req_t reg_img_req;
  img_rsp_t reg_img_rsp;
  img_req_t onl_img_req;
  img_rsp_t onl_img_rsp;
  res_wr_t res_wr;
  res_rd_t res_rd;
  logic [RESULT_W-1:0] res_rdata;
  logic res_rvalid;
  logic fuse_prog_busy;
  logic onl_img_hold;
  logic fuse_prog_done;
  logic fuse_prog_err;
  logic fuse_full;
  logic [7:0] fuse_used;
  logic [7:0] fuse_bad;

  // Repair chain
  logic chain_shift;
  logic chain_si;
  logic chain_so;
  logic [NUM_BANKS-1:0] chain_dat_in;
  logic [NUM_BANKS-1:0] chain_dat_out;
  logic [NUM_BANKS-1:0] chain_tag_in;
  logic [NUM_BANKS-1:0] chain_tag_out;
  logic [NUM_BANKS-1:0] chain_sf_in;
  logic [NUM_BANKS-1:0] chain_sf_out;
  logic [NUM_SPARE_ARRAYS-1:0] chain_spare_in;
  logic [NUM_SPARE_ARRAYS-1:0] chain_spare_out;
  logic [NUM_BANKS-1:0] port_err;

  // Access path
  cnm_tap u_tap (
    .i_tck         (i_tck),
    .i_trst_n      (i_trst_n),
    .i_tms         (i_tms),
    .i_tdi         (i_tdi),
    .o_tdo         (o_tdo),
    .o_tdo_oe      (o_tdo_oe),
    .o_logic_reset (tap_logic_reset),
    .o_acc_valid   (tap_acc_valid),
    .o_acc_write   (tap_acc_write),
    .o_acc_addr    (tap_acc_addr),
    .o_acc_wdata   (tap_acc_wdata),
    .i_acc_status  (tap_acc_status),
    .i_acc_rdata   (tap_acc_rdata)
  );

  cnm_tck_cdc u_tck_cdc (
    .i_tck         (i_tck),
    .i_trst_n      (i_trst_n),
    .i_tap_reset   (tap_logic_reset),
    .i_acc_valid   (tap_acc_valid),
    .i_acc_write   (tap_acc_write),
    .i_acc_addr    (tap_acc_addr),
    .i_acc_wdata   (tap_acc_wdata),
    .o_acc_status  (tap_acc_status),
    .o_acc_rdata   (tap_acc_rdata),
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_reg_req     (tap_reg_req),
    .i_reg_rsp     (tap_reg_rsp)
  );

  // APB4 slave and the register bus arbiter, TAP first
  if (FIELD) begin : g_apb
    reg_req_t apb_reg_req;
    reg_rsp_t apb_reg_rsp;

    cnm_apb u_apb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_apb     (i_apb_req),
      .o_apb     (o_apb_rsp),
      .o_reg_req (apb_reg_req),
      .i_reg_rsp (apb_reg_rsp)
    );

    cnm_reg_arb #(
      .NUM_REQ (2)
    ) u_reg_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   ({apb_reg_req, tap_reg_req}),
      .o_rsp   ({apb_reg_rsp, tap_reg_rsp}),
      .o_req   (reg_req),
      .i_rsp   (reg_rsp)
    );
  end else begin : g_no_apb
    logic unused_apb;

    assign unused_apb  = ^i_apb_req;
    assign o_apb_rsp   = '0;
    assign reg_req     = tap_reg_req;
    assign tap_reg_rsp = reg_rsp;
  end

  cnm_regs #(
    .BUILD (BUILD)
  ) u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_reg_req        (reg_req),
    .o_reg_rsp        (reg_rsp),
    .o_budget         (cfg_budget),
    .o_alg            (cfg_alg),
    .o_row_fast       (cfg_row_fast),
    .o_bg_mask        (cfg_bg_mask),
    .o_range_first    (cfg_range_first),
    .o_range_last     (cfg_range_last),
    .o_elems          (cfg_elems),
    .o_num_elems      (cfg_num_elems),
    .o_cmd_run        (cmd_run),
    .o_cmd_fuse_prog  (cmd_fuse_prog),
    .o_cmd_reload     (cmd_reload),
    .o_cmd_lbist      (cmd_lbist),
    .i_busy           (sched_busy),
    .i_func_ready     (func_en),
    .i_poweron_done   (poweron_done),
    .i_poweron_cycles (poweron_cycles),
    .i_run_done       (run_done),
    .i_unrep          (ra_unrep),
    .i_transient      (ra_transient),
    .i_chain_err      (chain_done && chain_err),
    .i_fuse_busy      (fuse_prog_busy),
    .i_fuse_done      (fuse_prog_done),
    .i_fuse_err       (fuse_prog_err),
    .i_fuse_full      (fuse_full),
    .i_fuse_used      (fuse_used),
    .i_fuse_bad       (fuse_bad),
    .i_port_err       (|port_err),
    .i_cmd_err        (cmd_err),
    .i_in_use_unrep   (sched_in_use_unrep),
    .o_res_rd         (res_rd),
    .i_res_rdata      (res_rdata),
    .i_res_rvalid     (res_rvalid),
    .o_img_req        (reg_img_req),
    .i_img_rsp        (reg_img_rsp),
    .o_lbist_req      (lbist_reg_req),
    .i_lbist_rsp      (lbist_reg_rsp),
    .i_lbist_done     (lbist_done),
    .o_onl_req        (onl_reg_req),
    .i_onl_rsp        (onl_reg_rsp),
    .o_rec_req        (rec_reg_req),
    .i_rec_rsp        (rec_reg_rsp),
    .i_onl_irq_repair (onl_irq_repair),
    .i_onl_irq_error  (onl_irq_error),
    .i_rec_irq_trigger(rec_irq_trigger),
    .i_rec_irq_frozen (rec_irq_frozen),
    .o_irq            (o_irq),
    .o_ret_pause      (cfg_ret_pause),
    .o_ret_level      (cfg_ret_level),
    .o_ret_timeout    (cfg_ret_timeout),
    .i_ret_err        (ret_err),
    .i_ret_cause      (ret_cause),
    .i_ret_id         (ret_id),
    .i_ret_req        (o_ret_req),
    .i_ret_ack_sync   (ret_ack_sync),
    .i_not_nominal    (not_nominal),
    .i_pm_hold_ack    (o_pm_hold_ack)
  );

  cnm_result_file u_result_file (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (res_clear),
    .o_clear_done (res_clear_done),
    .i_wr         (res_wr),
    .i_rd           (res_rd),
    .i_alloc_rd     (alloc_res_rd),
    .o_rdata        (res_rdata),
    .o_rvalid       (res_rvalid),
    .o_alloc_rvalid (alloc_res_rvalid)
  );

  // Scheduler and March engine
  cnm_sched u_sched (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_bist_on_reset  (i_bist_on_reset),
    .i_lbist_on_reset (i_lbist_on_reset),
    .i_budget         (cfg_budget),
    .i_alg            (cfg_alg),
    .i_row_fast       (cfg_row_fast),
    .i_bg_mask        (cfg_bg_mask),
    .i_range_first    (cfg_range_first),
    .i_range_last     (cfg_range_last),
    .i_cmd_run        (cmd_run),
    .i_cmd_reload     (cmd_reload),
    .i_cmd_lbist      (cmd_lbist),
    .i_fuse_busy      (fuse_prog_busy),
    .o_func_en        (func_en),
    .o_func_mode      (func_mode),
    .o_onl_stop       (onl_stop),
    .o_onl_hold       (onl_hold),
    .i_onl_idle       (onl_idle),
    .o_reload         (sched_reload),
    .o_act            (act),
    .o_type           (sess_type),
    .o_march_start    (march_start),
    .o_march_alg      (march_alg),
    .o_march_row_fast (march_row_fast),
    .o_march_bg_mask  (march_bg_mask),
    .i_march_busy     (march_busy),
    .i_march_done     (march_done),
    .i_lanes_idle     (lanes_idle),
    .i_lanes_overflow (lanes_overflow),
    .o_run_start      (run_start),
    .o_run_second     (run_second),
    .i_ra_ready       (ra_ready),
    .o_run_end        (run_end),
    .i_ra_done        (ra_done),
    .i_ra_retest      (ra_retest),
    .o_rerun_final    (rerun_final),
    .o_alloc_start    (alloc_start),
    .i_alloc_done     (alloc_done),
    .o_img_clear      (img_clear),
    .i_img_clear_done (img_clear_done),
    .o_res_clear      (res_clear),
    .i_res_clear_done (res_clear_done),
    .o_fuse_load      (fuse_load),
    .i_fuse_load_done (fuse_load_done),
    .o_chain_load     (chain_load),
    .i_chain_done     (chain_done),
    .i_chain_err      (chain_err),
    .i_lbist_cfg_ok   (lbist_settings_ok),
    .o_lbist_accept   (lbist_accept),
    .o_lbist_poweron  (lbist_poweron),
    .o_lbist_start    (lbist_start),
    .i_lbist_done     (lbist_done),
    .o_lbist_quiet    (lbist_quiet),
    .o_busy           (sched_busy),
    .o_poweron_done   (poweron_done),
    .o_poweron_cycles (poweron_cycles),
    .o_run_done       (run_done),
    .o_cmd_err        (cmd_err),
    .i_elems          (cfg_elems),
    .i_num_elems      (cfg_num_elems),
    .i_ret_pause      (cfg_ret_pause),
    .i_ret_level      (cfg_ret_level),
    .i_ret_timeout    (cfg_ret_timeout),
    .o_ret_pause      (run_ret_pause),
    .o_ret_level      (run_ret_level),
    .o_ret_timeout    (run_ret_timeout),
    .o_screen_run     (screen_run),
    .i_not_nominal    (not_nominal),
    .i_ret_err        (ret_err),
    .o_ret_id         (sched_ret_id),
    .o_march_abort    (march_abort),
    .o_session_drop   (session_drop),
    .i_hold_req       (hold_req),
    .i_hold_ack       (o_pm_hold_ack),
    .o_hold_ready     (hold_ready)
  );

  // Supply handshakes. The factory build has no supply pins, so the
  // controller there only answers the engine's pauses.
  cnm_ret_ctrl #(
    .BUILD (BUILD)
  ) u_ret_ctrl (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_ret_req     (o_ret_req),
    .o_ret_level   (o_ret_level),
    .i_ret_ack     (ret_ack_pin),
    .i_pm_hold_req (pm_hold_req_pin),
    .o_pm_hold_ack (o_pm_hold_ack),
    .i_lv_req      (lv_req),
    .i_lv_level    (run_ret_level),
    .o_lv_ack      (lv_ack),
    .i_timeout     (run_ret_timeout),
    .o_err         (ret_err),
    .o_err_cause   (ret_cause),
    .o_hold_req    (hold_req),
    .i_hold_ready  (hold_ready),
    .o_not_nominal (not_nominal),
    .o_ack_sync    (ret_ack_sync)
  );

  if (FIELD) begin : g_supply_pins
    assign ret_ack_pin     = i_ret_ack;
    assign pm_hold_req_pin = i_pm_hold_req;
  end else begin : g_no_supply_pins
    logic unused_supply_pins;

    assign unused_supply_pins = ^{i_ret_ack, i_pm_hold_req};
    assign ret_ack_pin        = 1'b0;
    assign pm_hold_req_pin    = 1'b0;
  end

  // Logic BIST of the cache controller
  cnm_lbist #(
    .RESET_CFG (LBIST_CFG)
  ) u_lbist (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_reg_req      (lbist_reg_req),
    .o_reg_rsp      (lbist_reg_rsp),
    .o_cfg_ok       (lbist_settings_ok),
    .i_accept       (lbist_accept),
    .i_poweron      (lbist_poweron),
    .i_start        (lbist_start),
    .o_done         (lbist_done),
    .o_cc_test_mode (o_cc_test_mode),
    .o_cc_clk_en    (o_cc_clk_en),
    .o_cc_scan_en   (o_cc_scan_en),
    .o_cc_tp_en     (o_cc_tp_en),
    .o_cc_scan_in   (o_cc_scan_in),
    .i_cc_scan_out  (i_cc_scan_out),
    .o_cc_rst       (o_cc_rst)
  );

  // A spurious acknowledge sets the flag one cycle after the synchronized
  // acknowledge rises, so the engine also holds its op on the acknowledge.
  // An op it releases then reaches the macros with the flag low.
  assign access_hold = not_nominal | ret_ack_sync;

  cnm_march u_march (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (march_start),
    .i_type        (sess_type),
    .i_alg         (march_alg),
    .i_row_fast    (march_row_fast),
    .i_bg_mask     (march_bg_mask),
    .i_elems       (cfg_elems),
    .i_num_elems   (cfg_num_elems),
    .i_hold        (lanes_hold),
    .i_access_hold (access_hold),
    .i_ret_pause   (run_ret_pause),
    .o_lv_req      (lv_req),
    .i_lv_ack      (lv_ack),
    .i_abort       (march_abort),
    .o_op          (test_op),
    .o_elem_start  (elem_start),
    .o_busy        (march_busy),
    .o_done        (march_done)
  );

  // Bank pairs, each with its two bank ports, their collars and arrays, the
  // shared spare array between them and, in the field build, the online
  // ports on the data request path
  entry_load_t entry_load;
  cnm_online_pkg::onl_cmd_t onl_cmd;
  cnm_online_pkg::onl_rsp_t [NUM_BANKS-1:0] onl_rsp;
  spare_map_t [NUM_SPARE_ARRAYS-1:0] spare_map;
  spare_entry_t [NUM_SPARE_ARRAYS-1:0][NUM_SPARE_ROWS-1:0] spare_entries;
  logic [NUM_SPARE_ARRAYS-1:0] pair_ce_any;

  for (genvar p = 0; p < NUM_SPARE_ARRAYS; p++) begin : g_pair
    cnm_bank_pair #(
      .PAIR  (p),
      .FIELD (FIELD)
    ) u_pair (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_func_en       (func_en),
      .i_func_mode     (func_mode),
      .i_not_nominal   (not_nominal),
      .i_dat_req       (i_dat_req[2*p+:2]),
      .o_dat_ready     (o_dat_ready[2*p+:2]),
      .o_dat_rdata     (o_dat_rdata[2*p+:2]),
      .i_tag_req       (i_tag_req[2*p+:2]),
      .o_tag_ready     (o_tag_ready[2*p+:2]),
      .o_tag_rdata     (o_tag_rdata[2*p+:2]),
      .i_sf_req        (i_sf_req[2*p+:2]),
      .o_sf_ready      (o_sf_ready[2*p+:2]),
      .o_sf_rdata      (o_sf_rdata[2*p+:2]),
      .o_port_err      (port_err[2*p+:2]),
      .i_type          (sess_type),
      .i_act           (act),
      .i_op            (test_op),
      .o_rpt           (bank_rpt[2*p+:2]),
      .o_ce_any        (pair_ce_any[p]),
      .i_chain_shift   (chain_shift),
      .i_chain_dat     (chain_dat_in[2*p+:2]),
      .o_chain_dat     (chain_dat_out[2*p+:2]),
      .i_chain_tag     (chain_tag_in[2*p+:2]),
      .o_chain_tag     (chain_tag_out[2*p+:2]),
      .i_chain_sf      (chain_sf_in[2*p+:2]),
      .o_chain_sf      (chain_sf_out[2*p+:2]),
      .i_chain_spare   (chain_spare_in[p]),
      .o_chain_spare   (chain_spare_out[p]),
      .i_entry_load    (entry_load),
      .i_onl_cmd       (onl_cmd),
      .o_onl_rsp       (onl_rsp[2*p+:2]),
      .o_spare_map     (spare_map[p]),
      .o_spare_entries (spare_entries[p])
    );
  end

  // Chain order: data segments of banks 0 to 7, tag segments, snoop-filter
  // segments, spare segments 0 to 3, with one shift-enabled flop between
  // consecutive segments
  localparam int unsigned NUM_CHAIN_SEGS = 3 * NUM_BANKS + NUM_SPARE_ARRAYS;

  logic [NUM_CHAIN_STAGES-1:0] chain_stage_q;
  logic [NUM_CHAIN_SEGS-1:0] chain_seg_out;

  assign chain_seg_out = {chain_spare_out, chain_sf_out, chain_tag_out, chain_dat_out};

  always_ff @(posedge i_clk) begin
    if (chain_shift) begin
      chain_stage_q <= chain_seg_out[NUM_CHAIN_STAGES-1:0];
    end
  end

  assign {chain_spare_in, chain_sf_in, chain_tag_in, chain_dat_in} = {chain_stage_q, chain_si};
  assign chain_so = chain_seg_out[NUM_CHAIN_SEGS-1];

  // Fail capture and redundancy analysis
  cnm_fail_lanes u_fail_lanes (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_type       (sess_type),
    .i_op         (test_op),
    .i_elem_start (elem_start),
    .i_run_start  (run_start),
    .i_bank_rpt   (bank_rpt),
    .o_hold       (lanes_hold),
    .o_idle       (lanes_idle),
    .o_overflow   (lanes_overflow),
    .o_fail_count (lanes_fail_count),
    .o_spio_seen  (lanes_spio_seen),
    .o_evt        (lane_evt),
    .i_ctl        (lane_ctl)
  );

  cnm_ra u_ra (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_type        (sess_type),
    .i_act         (act),
    .i_run_start   (run_start),
    .i_run_second  (run_second),
    .i_screen      (screen_run),
    .i_drop        (session_drop),
    .i_rerun_final (rerun_final),
    .o_ready       (ra_ready),
    .i_run_end     (run_end),
    .o_done        (ra_done),
    .o_commit      (ra_commit),
    .o_retest      (ra_retest),
    .i_evt         (lane_evt),
    .o_ctl         (lane_ctl),
    .i_overflow    (lanes_overflow),
    .i_fail_count  (lanes_fail_count),
    .i_spio_seen   (lanes_spio_seen),
    .o_img_req     (analysis_img_req),
    .i_img_rsp     (ra_img_rsp),
    .o_res_wr      (analysis_res_wr),
    .o_res_first_unrep (analysis_first_unrep),
    .o_unrep       (ra_unrep),
    .o_transient   (analysis_transient)
  );

  cnm_spare_alloc u_spare_alloc (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_res_wr          (analysis_res_wr),
    .i_res_first_unrep (analysis_first_unrep),
    .i_run_second      (run_second),
    .i_rerun_final     (rerun_final),
    .i_start           (alloc_start),
    .o_done            (alloc_done),
    .o_img_req         (alloc_img_req),
    .i_img_rsp         (ra_img_rsp),
    .o_res_wr          (alloc_res_wr),
    .o_res_rd          (alloc_res_rd),
    .i_res_rdata       (res_rdata),
    .i_res_rvalid      (alloc_res_rvalid),
    .o_spare_usable    (spare_usable),
    .o_in_use_unrep    (sched_in_use_unrep),
    .o_transient       (alloc_transient)
  );

  // Only the online engine uses the spares' health
  if (!FIELD) begin : g_no_spare_usable
    logic unused_spare_usable;

    assign unused_spare_usable = ^spare_usable;
  end

  // The allocation runs after the analysis has finished the pass, so the two
  // share the analysis's image port and the result file's write port
  assign ra_img_req = alloc_img_req.valid ? alloc_img_req : analysis_img_req;
  assign res_wr = alloc_res_wr.valid ? alloc_res_wr : analysis_res_wr;
  assign ra_transient = analysis_transient | alloc_transient;

  // A session whose analysis has started to write its results is over for
  // RET_STATUS, because a handshake error can no longer drop it
  assign ret_id = ra_commit ? RET_NO_ARRAY : sched_ret_id;

  // Repair image, chain and fuses
  cnm_repair_dist u_repair_dist (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (img_clear),
    .o_clear_done   (img_clear_done),
    .i_fuse_img_req (fuse_img_req),
    .o_fuse_img_rsp (fuse_img_rsp),
    .i_ra_img_req   (ra_img_req),
    .o_ra_img_rsp   (ra_img_rsp),
    .i_reg_img_req  (reg_img_req),
    .o_reg_img_rsp  (reg_img_rsp),
    .i_onl_img_req  (onl_img_req),
    .o_onl_img_rsp  (onl_img_rsp),
    .i_prog_busy    (fuse_prog_busy),
    .i_func_en      (func_mode),
    .o_onl_hold     (onl_img_hold),
    .i_load         (chain_load),
    .o_load_done    (chain_done),
    .o_load_err     (chain_err),
    .o_chain_shift  (chain_shift),
    .o_chain_si     (chain_si),
    .i_chain_so     (chain_so)
  );

  cnm_fuse_ctrl u_fuse_ctrl (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_efuse      (o_efuse),
    .i_efuse      (i_efuse),
    .i_load       (fuse_load),
    .o_load_done  (fuse_load_done),
    .i_prog       (cmd_fuse_prog),
    .o_prog_busy  (fuse_prog_busy),
    .o_prog_done  (fuse_prog_done),
    .o_prog_err   (fuse_prog_err),
    .o_full       (fuse_full),
    .o_used       (fuse_used),
    .o_bad        (fuse_bad),
    .o_img_req    (fuse_img_req),
    .i_img_rsp    (fuse_img_rsp),
    .i_img_hold   (onl_img_hold)
  );

  // Online engine with the online port of each bank, and the recorder
  if (FIELD) begin : g_field
    logic [NUM_BANKS-1:0] lock_gnt;
    coh_evt_t [NUM_BANKS-1:0] coh_evt;

    // The controller's grants and events are scan data during a session
    always_comb begin
      lock_gnt = i_lock_gnt & {NUM_BANKS{!lbist_quiet}};
      coh_evt  = i_coh_evt;
      for (int b = 0; b < NUM_BANKS; b++) begin
        coh_evt[b].valid = i_coh_evt[b].valid && !lbist_quiet;
      end
    end

    cnm_online u_online (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_en      (func_mode),
      .i_poweron_done (poweron_done),
      .i_fuse_busy    (fuse_prog_busy),
      .i_not_nominal  (not_nominal),
      .i_stop         (onl_stop),
      .i_hold         (onl_hold),
      .i_reload       (sched_reload),
      .o_idle         (onl_idle),
      .i_reg_req      (onl_reg_req),
      .o_reg_rsp      (onl_reg_rsp),
      .o_cmd          (onl_cmd),
      .i_rsp          (onl_rsp),
      .o_lock_req     (o_lock_req),
      .i_lock_gnt     (lock_gnt),
      .i_spare_map    (spare_map),
      .i_spare_entries(spare_entries),
      .i_spare_usable (spare_usable),
      .o_entry_load   (entry_load),
      .o_img_req      (onl_img_req),
      .i_img_rsp      (onl_img_rsp),
      .o_irq_repair   (onl_irq_repair),
      .o_irq_error    (onl_irq_error)
    );

    cnm_recorder u_recorder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_evt         (coh_evt),
      .i_reg_req     (rec_reg_req),
      .o_reg_rsp     (rec_reg_rsp),
      .o_irq_trigger (rec_irq_trigger),
      .o_irq_frozen  (rec_irq_frozen)
    );
  end else begin : g_factory
    logic unused_field_in;

    assign unused_field_in = ^{i_lock_gnt, i_coh_evt, onl_reg_req, rec_reg_req, onl_img_rsp,
                               onl_stop, onl_hold, sched_reload, onl_rsp, spare_map,
                               spare_entries};
    assign onl_cmd         = '0;
    assign entry_load      = '0;
    assign onl_img_req     = '0;
    assign onl_reg_rsp     = '0;
    assign rec_reg_rsp     = '0;
    assign onl_irq_repair  = 1'b0;
    assign onl_irq_error   = 1'b0;
    assign rec_irq_trigger = 1'b0;
    assign rec_irq_frozen  = 1'b0;
    assign o_lock_req      = '0;
    assign onl_idle        = 1'b1;
  end

  // Func ready follows the bank ports' ready exactly: one cycle after
  // func_en rises, and low at once when func_en falls or reset arrives
  logic func_ready_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      func_ready_q <= 1'b0;
    end else begin
      func_ready_q <= func_en;
    end
  end

  assign o_func_ready = func_ready_q & func_en & i_rst_n;

`ifndef SYNTHESIS
  // Ready of each bank port, behind its online port in the field build
  logic [NUM_BANKS-1:0] bank_dat_ready;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_dat_ready
    assign bank_dat_ready[b] = g_pair[b/2].u_pair.bp_dat_ready[b%2];
  end

  // Assertions
  a_alloc_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(alloc_img_req.valid && analysis_img_req.valid) && !(alloc_res_wr.valid && analysis_res_wr.valid))
  else $error("spare allocation and analysis on the image or result port together");

  a_lbist_ports_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_quiet |-> !o_func_ready && o_dat_ready == '0 && o_tag_ready == '0 && o_sf_ready == '0)
  else $error("a port is ready during a logic BIST session");

  // A read taken in the cycle before cycle 0 still returns its data in cycle 0
  a_lbist_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_quiet && $past(lbist_quiet) |-> o_dat_rdata == '0 && o_tag_rdata == '0 &&
                                          o_sf_rdata == '0)
  else $error("nonzero read data during a logic BIST session");

  a_lbist_no_offline_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_quiet |-> !test_op.valid && !chain_shift && !fuse_prog_busy)
  else $error("March, chain or fuse work during a logic BIST session");

  // The screen flag and the drop of a session belong to a RUN
  a_screen_in_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    screen_run || session_drop |-> sched_busy)
  else $error("screen flag or session drop outside a RUN");

  a_lbist_test_mode_ports_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cc_test_mode |-> !func_en && bank_dat_ready == '0 && o_dat_ready == '0 &&
                       o_tag_ready == '0 && o_sf_ready == '0)
  else $error("a bank port is ready while the cache controller is in test mode");

  // Supply not nominal
  a_op_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    test_op.valid |=> !not_nominal)
  else $error("test operation reaches the macros while the supply is not nominal");

  a_not_nominal_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    not_nominal |-> pair_ce_any == '0 && bank_dat_ready == '0 && o_dat_ready == '0 &&
                    o_tag_ready == '0 && o_sf_ready == '0)
  else $error("array chip enable or port ready while the supply is not nominal");
`endif

endmodule
