// Logic BIST proof: no bank port is ready or takes a request in test mode
module cnm_fml_lbist_ports
  import cnm_pkg::*;
(
    input logic next_rst_n,
    input logic next_bist_strap,
    input logic next_lbist_strap,
    input logic [5:0] next_budget,
    input march_alg_e next_alg,
    input logic next_row_fast,
    input logic [NUM_BG-1:0] next_bg_mask,
    input logic [ARRAY_ID_W-1:0] next_range_first,
    input logic [ARRAY_ID_W-1:0] next_range_last,
    input logic next_cmd_run,
    input logic next_cmd_reload,
    input logic next_cmd_lbist,
    input logic next_fuse_busy,
    input logic next_onl_idle,
    input logic next_march_busy,
    input logic next_march_done,
    input logic next_lanes_idle,
    input logic [NUM_LANES-1:0] next_lanes_overflow,
    input logic next_ra_ready,
    input logic next_ra_done,
    input logic [NUM_LANES-1:0] next_ra_retest,
    input logic next_img_clear_done,
    input logic next_res_clear_done,
    input logic next_fuse_load_done,
    input logic next_chain_done,
    input logic next_chain_err,
    input reg_req_t next_reg_req,
    input logic [NUM_SCAN_PATHS-1:0] next_scan_out,
    input dat_req_t next_dat_req,
    input tag_req_t next_tag_req,
    input sf_req_t next_sf_req,
    input test_op_t next_op,
    input logic next_chain_shift,
    input logic next_chain_dat,
    input logic next_chain_tag,
    input logic next_chain_sf,
    input entry_load_t next_entry_load,
    input logic next_alloc_done,
    input logic next_dat_spare,
    input spare_map_t next_spare_map,
    input spare_entry_t [NUM_SPARE_ROWS-1:0] next_spare_spare,
    input col_entry_t next_spare_col,
    input logic [DAT_PHYS_BITS-1:0] next_spare_rdata,
    input logic next_spare_active
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned WAYS = 2;

  logic clk;
  logic started;

  cnm_fml_clock u_clock (.clk(clk));

  // Inputs change only at the rising edge, as they would from flops
  logic rst_n = 1'b0;
  logic bist_strap;
  logic lbist_strap;
  logic [5:0] budget;
  march_alg_e alg;
  logic row_fast;
  logic [NUM_BG-1:0] bg_mask;
  logic [ARRAY_ID_W-1:0] range_first;
  logic [ARRAY_ID_W-1:0] range_last;
  logic cmd_run;
  logic cmd_reload;
  logic cmd_lbist;
  logic fuse_busy;
  logic onl_idle;
  logic march_busy;
  logic march_done;
  logic lanes_idle;
  logic [NUM_LANES-1:0] lanes_overflow;
  logic ra_ready;
  logic ra_done;
  logic [NUM_LANES-1:0] ra_retest;
  logic img_clear_done;
  logic res_clear_done;
  logic fuse_load_done;
  logic chain_done;
  logic chain_err;
  reg_req_t reg_req;
  logic [NUM_SCAN_PATHS-1:0] scan_out;
  dat_req_t dat_req;
  tag_req_t tag_req;
  sf_req_t sf_req;
  test_op_t op;
  logic chain_shift;
  logic chain_dat;
  logic chain_tag;
  logic chain_sf;
  entry_load_t entry_load;
  logic alloc_done;
  logic dat_spare;
  spare_map_t spare_map;
  spare_entry_t [NUM_SPARE_ROWS-1:0] spare_spare;
  col_entry_t spare_col;
  logic [DAT_PHYS_BITS-1:0] spare_rdata;
  logic spare_active;

  always @(posedge clk) begin
    rst_n <= next_rst_n;
    bist_strap <= next_bist_strap;
    lbist_strap <= next_lbist_strap;
    budget <= next_budget;
    alg <= next_alg;
    row_fast <= next_row_fast;
    bg_mask <= next_bg_mask;
    range_first <= next_range_first;
    range_last <= next_range_last;
    cmd_run <= next_cmd_run;
    cmd_reload <= next_cmd_reload;
    cmd_lbist <= next_cmd_lbist;
    fuse_busy <= next_fuse_busy;
    onl_idle <= next_onl_idle;
    march_busy <= next_march_busy;
    march_done <= next_march_done;
    lanes_idle <= next_lanes_idle;
    lanes_overflow <= next_lanes_overflow;
    ra_ready <= next_ra_ready;
    ra_done <= next_ra_done;
    ra_retest <= next_ra_retest;
    img_clear_done <= next_img_clear_done;
    res_clear_done <= next_res_clear_done;
    fuse_load_done <= next_fuse_load_done;
    chain_done <= next_chain_done;
    chain_err <= next_chain_err;
    reg_req <= next_reg_req;
    scan_out <= next_scan_out;
    dat_req <= next_dat_req;
    tag_req <= next_tag_req;
    sf_req <= next_sf_req;
    op <= next_op;
    chain_shift <= next_chain_shift;
    chain_dat <= next_chain_dat;
    chain_tag <= next_chain_tag;
    chain_sf <= next_chain_sf;
    entry_load <= next_entry_load;
    alloc_done <= next_alloc_done;
    dat_spare <= next_dat_spare;
    spare_map <= next_spare_map;
    spare_spare <= next_spare_spare;
    spare_col <= next_spare_col;
    spare_rdata <= next_spare_rdata;
    spare_active <= next_spare_active;
  end

  // The trace starts in reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!started) assume (!rst_n);
  end

  // Scheduler and controller, connected as in the core
  logic func_en;
  logic func_mode;
  logic onl_stop;
  logic onl_hold;
  logic reload;
  act_cmd_t act;
  arr_type_e sess_type;
  logic march_start;
  march_alg_e march_alg;
  logic march_row_fast;
  logic [NUM_BG-1:0] march_bg_mask;
  logic run_start;
  logic run_second;
  logic run_end;
  logic img_clear;
  logic res_clear;
  logic fuse_load;
  logic chain_load;
  logic cfg_ok;
  logic accept;
  logic poweron;
  logic start;
  logic done;
  logic quiet;
  logic busy;
  logic poweron_done;
  logic [31:0] poweron_cycles;
  logic run_done;
  logic cmd_err;
  logic rerun_final;
  logic alloc_start;

  cnm_sched u_sched (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bist_on_reset (bist_strap),
      .i_lbist_on_reset(lbist_strap),
      .i_budget        (budget),
      .i_alg           (alg),
      .i_row_fast      (row_fast),
      .i_bg_mask       (bg_mask),
      .i_range_first   (range_first),
      .i_range_last    (range_last),
      .i_cmd_run       (cmd_run),
      .i_cmd_reload    (cmd_reload),
      .i_cmd_lbist     (cmd_lbist),
      .i_fuse_busy     (fuse_busy),
      .o_func_en       (func_en),
      .o_func_mode     (func_mode),
      .o_onl_stop      (onl_stop),
      .o_onl_hold      (onl_hold),
      .i_onl_idle      (onl_idle),
      .o_reload        (reload),
      .o_act           (act),
      .o_type          (sess_type),
      .o_march_start   (march_start),
      .o_march_alg     (march_alg),
      .o_march_row_fast(march_row_fast),
      .o_march_bg_mask (march_bg_mask),
      .i_march_busy    (march_busy),
      .i_march_done    (march_done),
      .i_lanes_idle    (lanes_idle),
      .i_lanes_overflow(lanes_overflow),
      .o_run_start     (run_start),
      .o_run_second    (run_second),
      .i_ra_ready      (ra_ready),
      .o_run_end       (run_end),
      .i_ra_done       (ra_done),
      .i_ra_retest     (ra_retest),
      .o_rerun_final   (rerun_final),
      .o_alloc_start   (alloc_start),
      .i_alloc_done    (alloc_done),
      .o_img_clear     (img_clear),
      .i_img_clear_done(img_clear_done),
      .o_res_clear     (res_clear),
      .i_res_clear_done(res_clear_done),
      .o_fuse_load     (fuse_load),
      .i_fuse_load_done(fuse_load_done),
      .o_chain_load    (chain_load),
      .i_chain_done    (chain_done),
      .i_chain_err     (chain_err),
      .i_lbist_cfg_ok  (cfg_ok),
      .o_lbist_accept  (accept),
      .o_lbist_poweron (poweron),
      .o_lbist_start   (start),
      .i_lbist_done    (done),
      .o_lbist_quiet   (quiet),
      .o_busy          (busy),
      .o_poweron_done  (poweron_done),
      .o_poweron_cycles(poweron_cycles),
      .o_run_done      (run_done),
      .o_cmd_err       (cmd_err)
  );

  reg_rsp_t reg_rsp;
  logic test_mode;
  logic clk_en;
  logic scan_en;
  logic tp_en;
  logic [NUM_SCAN_PATHS-1:0] scan_in;
  logic cc_rst;

  cnm_lbist u_lbist (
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

  // One field-build bank port with two 8-word data arrays. The spare array
  // and the allocation are free inputs, registered like the others.
  dat_rdata_t dat_rdata;
  tag_rdata_t tag_rdata;
  sf_rdata_t sf_rdata;
  logic dat_ready;
  logic tag_ready;
  logic sf_ready;
  logic port_err;
  logic chain_dat_out;
  logic chain_tag_out;
  logic chain_sf_out;
  fail_rpt_t [SLOTS_PER_BANK-1:0] rpt;
  logic spare_func_ce;
  logic spare_func_we;
  logic [$clog2(DEPTH + NUM_SPARE_ROWS)-1:0] spare_row;
  logic [DAT_PHYS_BITS-1:0] spare_wdata;
  logic bp_test_mode;
  logic spare_test_ce;
  logic spare_test_we;
  logic spare_act_set;
  logic spare_load;
  logic [NUM_SPARE_ROWS-1:0] load_hit;
  logic [NUM_SPARE_ROWS-1:0] load_set;
  logic [ROW_W-1:0] load_row;

  cnm_bank_port #(
      .BANK      (0),
      .ENTRY_LOAD(1'b1),
      .DAT_DEPTH (DEPTH),
      .DAT_WAYS  (WAYS)
  ) u_bp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_en    (func_en),
      .i_func_mode  (func_mode),
      .i_not_nominal(1'b0),
      .i_dat_req    (dat_req),
      .o_dat_ready  (dat_ready),
      .o_dat_rdata  (dat_rdata),
      .i_tag_req    (tag_req),
      .o_tag_ready  (tag_ready),
      .o_tag_rdata  (tag_rdata),
      .i_sf_req     (sf_req),
      .o_sf_ready   (sf_ready),
      .o_sf_rdata   (sf_rdata),
      .o_port_err   (port_err),
      .i_type       (sess_type),
      .i_act        (act),
      .i_op         (op),
      .o_rpt        (rpt),
      .i_chain_shift(chain_shift),
      .i_chain_dat  (chain_dat),
      .o_chain_dat  (chain_dat_out),
      .i_chain_tag  (chain_tag),
      .o_chain_tag  (chain_tag_out),
      .i_chain_sf   (chain_sf),
      .o_chain_sf   (chain_sf_out),
      .i_entry_load   (entry_load),
      .i_dat_spare    (dat_spare),
      .i_spare_map    (spare_map),
      .i_spare_spare  (spare_spare),
      .i_spare_col    (spare_col),
      .i_spare_rdata  (spare_rdata),
      .o_spare_func_ce(spare_func_ce),
      .o_spare_func_we(spare_func_we),
      .o_spare_row    (spare_row),
      .o_spare_wdata  (spare_wdata),
      .o_test_mode    (bp_test_mode),
      .o_spare_test_ce(spare_test_ce),
      .o_spare_test_we(spare_test_we),
      .o_spare_act_set(spare_act_set),
      .i_spare_active (spare_active),
      .o_spare_load   (spare_load),
      .o_load_hit     (load_hit),
      .o_load_set     (load_set),
      .o_load_row     (load_row)
  );

  // Scheduler states in declaration order. The read frontend cannot name
  // another module's enum constants.
  localparam logic [4:0] SCHED_IDLE = 5'd0;
  localparam logic [4:0] SCHED_ONL_STOP = 5'd22;
  localparam logic [4:0] SCHED_HOLD_WAIT = 5'd25;

  // Functional accesses the bank port passes to its collars
  logic [WAYS-1:0] dat_taken;
  logic [TAGS_PER_BANK-1:0] tag_taken;
  logic [SFS_PER_BANK-1:0] sf_taken;

  assign dat_taken = u_bp.dat_func_ce;
  assign tag_taken = u_bp.tag_func_ce;
  assign sf_taken  = u_bp.sf_func_ce;

  always @(posedge clk) begin
    if (started && test_mode) begin
      assert (!dat_ready && !tag_ready && !sf_ready);
      assert (dat_taken == '0 && tag_taken == '0 && sf_taken == '0 && !spare_func_ce);

      // The scheduler holds the ports off in its session state
      assert (quiet && !func_en);
    end

    // The scheduler has the ports up only while idle or while an online
    // slice ends before a command
    if (started && func_en) begin
      assert (u_sched.state_q == SCHED_IDLE || u_sched.state_q == SCHED_ONL_STOP);
    end

    // The same for the enable ahead of the supply and hold gates, which a
    // RUN waiting for the end of a hold keeps
    if (started && u_sched.func_en_q) begin
      assert (u_sched.state_q == SCHED_IDLE || u_sched.state_q == SCHED_ONL_STOP ||
              u_sched.state_q == SCHED_HOLD_WAIT);
    end

    // Both encodings are checked against the scheduler's own decodes, so a
    // change in its state order fails the proof
    if (started) begin
      assert (onl_stop == (u_sched.state_q == SCHED_ONL_STOP || u_sched.hold_stop));
      if (accept && !poweron) assert (u_sched.state_q == SCHED_IDLE);
    end
  end

endmodule
