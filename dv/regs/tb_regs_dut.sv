// APB4 slave, register bus arbiter and field register file under test, and a
// factory register file on a bus of its own
module tb_regs_dut
  import cnm_pkg::*;
(
  input  logic     clk,
  input  logic     rst_n,
  input  apb_req_t apb_req,
  output apb_rsp_t apb_rsp,
  input  reg_req_t tap_req,
  output reg_rsp_t tap_rsp,

  // Register bus after the arbiter, observed by the testbench
  output reg_req_t bus_req,
  output reg_rsp_t bus_rsp,

  output logic [           5:0] budget,
  output march_elem_t [MAX_ELEMS-1:0] elems,
  output logic [           4:0] num_elems,
  output logic                  cmd_run,
  output logic                  cmd_reload,
  output logic                  cmd_fuse_prog,
  output logic                  cmd_lbist,

  input logic        src_busy,
  input logic        src_fuse_busy,
  input logic        src_poweron_done,
  input logic [31:0] src_event,

  output res_rd_t             res_rd,
  input  logic [RESULT_W-1:0] res_rdata,
  input  logic                res_rvalid,
  output img_req_t            img_req,
  input  img_rsp_t            img_rsp,

  output reg_req_t lbist_req,
  input  reg_rsp_t lbist_rsp,
  output reg_req_t onl_req,
  input  reg_rsp_t onl_rsp,
  output reg_req_t rec_req,
  input  reg_rsp_t rec_rsp,
  output logic     irq,

  // Screening: settings, error cause and id, and the live RET_STATUS bits
  // (request, synchronized acknowledge, not nominal, hold acknowledge)
  output ret_pause_t                     ret_pause,
  output logic       [  RET_LEVEL_W-1:0] ret_level,
  output logic       [RET_TIMEOUT_W-1:0] ret_timeout,
  input  ret_cause_e                     src_ret_cause,
  input  logic       [   ARRAY_ID_W-1:0] src_ret_id,
  input  logic       [              3:0] src_ret_live,

  // Factory build
  input  reg_req_t   fac_req,
  output reg_rsp_t   fac_rsp,
  output ret_pause_t fac_ret_pause
);

  reg_req_t apb_reg_req;
  reg_rsp_t apb_reg_rsp;

  march_alg_e alg;
  logic row_fast;
  logic [NUM_BG-1:0] bg_mask;
  logic [ARRAY_ID_W-1:0] range_first;
  logic [ARRAY_ID_W-1:0] range_last;

  cnm_apb u_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_apb     (apb_req),
    .o_apb     (apb_rsp),
    .o_reg_req (apb_reg_req),
    .i_reg_rsp (apb_reg_rsp)
  );

  cnm_reg_arb #(
    .NUM_REQ (2)
  ) u_reg_arb (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_req   ({apb_reg_req, tap_req}),
    .o_rsp   ({apb_reg_rsp, tap_rsp}),
    .o_req   (bus_req),
    .i_rsp   (bus_rsp)
  );

  cnm_regs #(
    .BUILD (BUILD_FIELD)
  ) u_regs (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_reg_req         (bus_req),
    .o_reg_rsp         (bus_rsp),
    .o_budget          (budget),
    .o_alg             (alg),
    .o_row_fast        (row_fast),
    .o_bg_mask         (bg_mask),
    .o_range_first     (range_first),
    .o_range_last      (range_last),
    .o_elems           (elems),
    .o_num_elems       (num_elems),
    .o_cmd_run         (cmd_run),
    .o_cmd_fuse_prog   (cmd_fuse_prog),
    .o_cmd_reload      (cmd_reload),
    .o_cmd_lbist       (cmd_lbist),
    .i_busy            (src_busy),
    .i_func_ready      (1'b1),
    .i_poweron_done    (src_poweron_done),
    .i_poweron_cycles  (32'd0),
    .i_run_done        (src_event[ST_RUN_DONE]),
    .i_unrep           (src_event[ST_UNREPAIRABLE]),
    .i_transient       (src_event[ST_TRANSIENT]),
    .i_chain_err       (src_event[ST_CHAIN_ERR]),
    .i_fuse_busy       (src_fuse_busy),
    .i_fuse_done       (src_event[ST_FUSE_DONE]),
    .i_fuse_err        (src_event[ST_FUSE_ERR]),
    .i_fuse_full       (src_event[ST_FUSE_FULL]),
    .i_fuse_used       (8'd0),
    .i_fuse_bad        (8'd0),
    .i_port_err        (src_event[ST_PORT_ERR]),
    .i_cmd_err         (src_event[ST_CMD_ERR]),
    .i_in_use_unrep    (src_event[ST_IN_USE_UNREP]),
    .o_res_rd          (res_rd),
    .i_res_rdata       (res_rdata),
    .i_res_rvalid      (res_rvalid),
    .o_img_req         (img_req),
    .i_img_rsp         (img_rsp),
    .o_lbist_req       (lbist_req),
    .i_lbist_rsp       (lbist_rsp),
    .i_lbist_done      (src_event[20]),
    .o_onl_req         (onl_req),
    .i_onl_rsp         (onl_rsp),
    .o_rec_req         (rec_req),
    .i_rec_rsp         (rec_rsp),
    .i_onl_irq_repair  (src_event[16]),
    .i_onl_irq_error   (src_event[17]),
    .i_rec_irq_trigger (src_event[18]),
    .i_rec_irq_frozen  (src_event[19]),
    .o_irq             (irq),
    .o_ret_pause       (ret_pause),
    .o_ret_level       (ret_level),
    .o_ret_timeout     (ret_timeout),
    .i_ret_err         (src_event[ST_RET_ERR]),
    .i_ret_cause       (src_ret_cause),
    .i_ret_id          (src_ret_id),
    .i_ret_req         (src_ret_live[0]),
    .i_ret_ack_sync    (src_ret_live[1]),
    .i_not_nominal     (src_ret_live[2]),
    .i_pm_hold_ack     (src_ret_live[3])
  );

  // Factory build, for the screening registers it refuses and for STATUS at
  // the end of a command. Its other sources are quiet.
  cnm_regs #(
    .BUILD (BUILD_FACTORY)
  ) u_factory (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_reg_req         (fac_req),
    .o_reg_rsp         (fac_rsp),
    .o_budget          (),
    .o_alg             (),
    .o_row_fast        (),
    .o_bg_mask         (),
    .o_range_first     (),
    .o_range_last      (),
    .o_elems           (),
    .o_num_elems       (),
    .o_cmd_run         (),
    .o_cmd_fuse_prog   (),
    .o_cmd_reload      (),
    .o_cmd_lbist       (),
    .i_busy            (src_busy),
    .i_func_ready      (1'b1),
    .i_poweron_done    (1'b1),
    .i_poweron_cycles  (32'd0),
    .i_run_done        (src_event[ST_RUN_DONE]),
    .i_unrep           (1'b0),
    .i_transient       (1'b0),
    .i_chain_err       (1'b0),
    .i_fuse_busy       (src_fuse_busy),
    .i_fuse_done       (src_event[ST_FUSE_DONE]),
    .i_fuse_err        (1'b0),
    .i_fuse_full       (1'b0),
    .i_fuse_used       (8'd0),
    .i_fuse_bad        (8'd0),
    .i_port_err        (1'b0),
    .i_cmd_err         (1'b0),
    .i_in_use_unrep    (1'b0),
    .o_res_rd          (),
    .i_res_rdata       ('0),
    .i_res_rvalid      (1'b0),
    .o_img_req         (),
    .i_img_rsp         ('0),
    .o_lbist_req       (),
    .i_lbist_rsp       ('0),
    .i_lbist_done      (1'b0),
    .o_onl_req         (),
    .i_onl_rsp         ('0),
    .o_rec_req         (),
    .i_rec_rsp         ('0),
    .i_onl_irq_repair  (1'b0),
    .i_onl_irq_error   (1'b0),
    .i_rec_irq_trigger (1'b0),
    .i_rec_irq_frozen  (1'b0),
    .o_irq             (),
    .o_ret_pause       (fac_ret_pause),
    .o_ret_level       (),
    .o_ret_timeout     (),
    .i_ret_err         (src_event[ST_RET_ERR]),
    .i_ret_cause       (src_ret_cause),
    .i_ret_id          (src_ret_id),
    .i_ret_req         (src_ret_live[0]),
    .i_ret_ack_sync    (src_ret_live[1]),
    .i_not_nominal     (src_ret_live[2]),
    .i_pm_hold_ack     (src_ret_live[3])
  );

endmodule
