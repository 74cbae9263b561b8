// Access path under test: TAP, TCK crossing and register file
module tb_access_dut
  import cnm_pkg::*;
(
  input  logic                        tck,
  input  logic                        trst_n,
  input  logic                        tms,
  input  logic                        tdi,
  output logic                        tdo,
  output logic                        tdo_oe,
  input  logic                        clk,
  input  logic                        rst_n,

  output logic [5:0]                  budget,
  output march_alg_e                  alg,
  output logic                        row_fast,
  output logic [NUM_BG-1:0]           bg_mask,
  output logic [ARRAY_ID_W-1:0]       range_first,
  output logic [ARRAY_ID_W-1:0]       range_last,
  output march_elem_t [MAX_ELEMS-1:0] elems,
  output logic [4:0]                  num_elems,
  output logic                        cmd_run,
  output logic                        cmd_fuse_prog,
  output logic                        cmd_reload,
  output logic                        cmd_lbist,

  input  logic                        src_busy,
  input  logic                        src_func_ready,
  input  logic                        src_poweron_done,
  input  logic                        src_fuse_busy,
  input  logic [31:0]                 src_poweron_cycles,
  input  logic [7:0]                  src_fuse_used,
  input  logic [7:0]                  src_fuse_bad,
  input  logic [31:0]                 src_event,

  output res_rd_t                     res_rd,
  input  logic [RESULT_W-1:0]         res_rdata,
  input  logic                        res_rvalid,
  output img_req_t                    img_req,
  input  img_rsp_t                    img_rsp,
  output reg_req_t                    lbist_req,
  input  reg_rsp_t                    lbist_rsp,

  // Internal handshakes, observed by the testbench
  output logic                        acc_valid,
  output logic [TAP_STATUS_W-1:0]     acc_status,
  output reg_req_t                    reg_req,
  output reg_rsp_t                    reg_rsp
);

  logic acc_write;
  logic [REG_ADDR_W-1:0] acc_addr;
  logic [31:0] acc_wdata;
  logic [31:0] acc_rdata;

  logic tap_logic_reset;

  cnm_tap u_tap (
    .o_logic_reset(tap_logic_reset),
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tms        (tms),
    .i_tdi        (tdi),
    .o_tdo        (tdo),
    .o_tdo_oe     (tdo_oe),
    .o_acc_valid  (acc_valid),
    .o_acc_write  (acc_write),
    .o_acc_addr   (acc_addr),
    .o_acc_wdata  (acc_wdata),
    .i_acc_status (acc_status),
    .i_acc_rdata  (acc_rdata)
  );

  cnm_tck_cdc u_tck_cdc (
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tap_reset  (tap_logic_reset),
    .i_acc_valid  (acc_valid),
    .i_acc_write  (acc_write),
    .i_acc_addr   (acc_addr),
    .i_acc_wdata  (acc_wdata),
    .o_acc_status (acc_status),
    .o_acc_rdata  (acc_rdata),
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .o_reg_req    (reg_req),
    .i_reg_rsp    (reg_rsp)
  );

  cnm_regs u_regs (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_reg_req        (reg_req),
    .o_reg_rsp        (reg_rsp),
    .o_budget         (budget),
    .o_alg            (alg),
    .o_row_fast       (row_fast),
    .o_bg_mask        (bg_mask),
    .o_range_first    (range_first),
    .o_range_last     (range_last),
    .o_elems          (elems),
    .o_num_elems      (num_elems),
    .o_cmd_run        (cmd_run),
    .o_cmd_fuse_prog  (cmd_fuse_prog),
    .o_cmd_reload     (cmd_reload),
    .o_cmd_lbist      (cmd_lbist),
    .i_busy           (src_busy),
    .i_func_ready     (src_func_ready),
    .i_poweron_done   (src_poweron_done),
    .i_poweron_cycles (src_poweron_cycles),
    .i_run_done       (src_event[ST_RUN_DONE]),
    .i_unrep          (src_event[ST_UNREPAIRABLE]),
    .i_transient      (src_event[ST_TRANSIENT]),
    .i_chain_err      (src_event[ST_CHAIN_ERR]),
    .i_fuse_busy      (src_fuse_busy),
    .i_fuse_done      (src_event[ST_FUSE_DONE]),
    .i_fuse_err       (src_event[ST_FUSE_ERR]),
    .i_fuse_full      (src_event[ST_FUSE_FULL]),
    .i_fuse_used      (src_fuse_used),
    .i_fuse_bad       (src_fuse_bad),
    .i_port_err       (src_event[ST_PORT_ERR]),
    .i_cmd_err        (src_event[ST_CMD_ERR]),
    .i_in_use_unrep   (src_event[ST_IN_USE_UNREP]),
    .o_res_rd         (res_rd),
    .i_res_rdata      (res_rdata),
    .i_res_rvalid     (res_rvalid),
    .o_img_req        (img_req),
    .i_img_rsp        (img_rsp),
    .o_lbist_req      (lbist_req),
    .i_lbist_rsp      (lbist_rsp),
    .i_lbist_done     (1'b0),
    .o_onl_req        (),
    .i_onl_rsp        ('0),
    .o_rec_req        (),
    .i_rec_rsp        ('0),
    .i_onl_irq_repair (1'b0),
    .i_onl_irq_error  (1'b0),
    .i_rec_irq_trigger(1'b0),
    .i_rec_irq_frozen (1'b0),
    .o_irq            (),
    .o_ret_pause      (),
    .o_ret_level      (),
    .o_ret_timeout    (),
    .i_ret_err        (1'b0),
    .i_ret_cause      (RET_CAUSE_NONE),
    .i_ret_id         (RET_NO_ARRAY),
    .i_ret_req        (1'b0),
    .i_ret_ack_sync   (1'b0),
    .i_not_nominal    (1'b0),
    .i_pm_hold_ack    (1'b0)
  );

endmodule
