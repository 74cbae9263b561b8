`timescale 1ns / 1ps
`ifndef CNM_NETLIST
`include "cc_poweron.svh"
`endif
// Factory build with its models, clocks, watchdog and TAP server, for tb_factory
module cnm_factory_harness
  import cnm_pkg::*;
  import cnm_cache_bfm_pkg::*;
#(
    parameter longint unsigned DEFAULT_WATCHDOG = 40_000_000
) ();

  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_PERIOD = 2.5ns;

  // Clocks, resets and straps
  logic                                     clk;
  logic                                     rst_n;
  logic                                     tck;
  logic                                     trst_n;
  logic                                     tms;
  logic                                     tdi;
  logic                                     tdo;
  logic                                     tdo_oe;
  logic                                     bist_on_reset;
  logic                                     lbist_on_reset;
  logic                                     func_ready;

  // Bank ports
  dat_req_t   [NUM_BANKS-1:0]               dat_req;
  logic       [NUM_BANKS-1:0]               dat_ready;
  dat_rdata_t [NUM_BANKS-1:0]               dat_rdata;
  tag_req_t   [NUM_BANKS-1:0]               tag_req;
  logic       [NUM_BANKS-1:0]               tag_ready;
  tag_rdata_t [NUM_BANKS-1:0]               tag_rdata;
  sf_req_t    [NUM_BANKS-1:0]               sf_req;
  logic       [NUM_BANKS-1:0]               sf_ready;
  sf_rdata_t  [NUM_BANKS-1:0]               sf_rdata;
  logic       [NUM_BANKS-1:0][NUM_WAYS-1:0] write_busy;

  efuse_req_t                               efuse_req;
  efuse_rsp_t                               efuse_rsp;

  initial begin
    rst_n = 1'b0;
    bist_on_reset = 1'b1;
    lbist_on_reset = 1'b0;
  end

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  // Logic BIST of the cache controller model
  logic cc_test_mode;
  logic cc_clk_en;
  logic cc_scan_en;
  logic cc_tp_en;
  logic [NUM_SCAN_PATHS-1:0] cc_scan_in;
  logic [NUM_SCAN_PATHS-1:0] cc_scan_out;
  logic cc_rst;

  // Requests of the cache BFM before the model takes its share of bank 0
  dat_req_t [NUM_BANKS-1:0] bfm_dat_req;
  logic [NUM_BANKS-1:0] bfm_dat_ready;
  tag_req_t [NUM_BANKS-1:0] bfm_tag_req;
  logic [NUM_BANKS-1:0] bfm_tag_ready;

  // The power-on session of the testbench is short, so the settings come from
  // the model's own file. A netlist keeps the settings it was built with.
  cnm_mbist_factory #(
`ifndef CNM_NETLIST
      .LBIST_SEED    (`CNM_CC_LBIST_SEED),
      .LBIST_PATTERNS(`CNM_CC_LBIST_PATTERNS),
      .LBIST_SHIFT   (`CNM_CC_LBIST_SHIFT),
      .LBIST_DIV     (`CNM_CC_LBIST_DIV),
      .LBIST_DEAD    (`CNM_CC_LBIST_DEAD),
      .LBIST_CAPTURES(`CNM_CC_LBIST_CAPTURES),
      .LBIST_RST_LEN (`CNM_CC_LBIST_RST_LEN),
      .LBIST_TP_EN   (`CNM_CC_LBIST_TP_EN),
      .LBIST_REPEAT  (`CNM_CC_LBIST_REPEAT),
      .LBIST_MASK    (`CNM_CC_LBIST_MASK),
      .LBIST_EXPECT  (`CNM_CC_LBIST_EXPECT)
`endif
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tck           (tck),
      .i_trst_n        (trst_n),
      .i_tms           (tms),
      .i_tdi           (tdi),
      .o_tdo           (tdo),
      .o_tdo_oe        (tdo_oe),
      .i_bist_on_reset (bist_on_reset),
      .i_lbist_on_reset(lbist_on_reset),
      .o_func_ready    (func_ready),
      .o_cc_test_mode  (cc_test_mode),
      .o_cc_clk_en     (cc_clk_en),
      .o_cc_scan_en    (cc_scan_en),
      .o_cc_tp_en      (cc_tp_en),
      .o_cc_scan_in    (cc_scan_in),
      .i_cc_scan_out   (cc_scan_out),
      .o_cc_rst        (cc_rst),
      .i_dat_req       (dat_req),
      .o_dat_ready     (dat_ready),
      .o_dat_rdata     (dat_rdata),
      .i_tag_req       (tag_req),
      .o_tag_ready     (tag_ready),
      .o_tag_rdata     (tag_rdata),
      .i_sf_req        (sf_req),
      .o_sf_ready      (sf_ready),
      .o_sf_rdata      (sf_rdata),
      .o_efuse         (efuse_req),
      .i_efuse         (efuse_rsp)
  );

  cnm_tap_bfm u_tap (
      .o_tck   (tck),
      .o_trst_n(trst_n),
      .o_tms   (tms),
      .o_tdi   (tdi),
      .i_tdo   (tdo),
      .i_tdo_oe(tdo_oe)
  );

  cnm_efuse_model u_efuse (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (efuse_req),
      .o_rsp  (efuse_rsp)
  );

  cnm_cache_bfm u_bfm (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_dat_req   (bfm_dat_req),
      .i_dat_ready (bfm_dat_ready),
      .i_dat_rdata (dat_rdata),
      .o_tag_req   (bfm_tag_req),
      .i_tag_ready (bfm_tag_ready),
      .i_tag_rdata (tag_rdata),
      .o_sf_req    (sf_req),
      .i_sf_ready  (sf_ready),
      .i_sf_rdata  (sf_rdata),
      .i_write_hold('0),
      .o_write_busy(write_busy)
  );

  cnm_cc_hookup u_cc_hookup (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cc_test_mode (cc_test_mode),
      .i_cc_clk_en    (cc_clk_en),
      .i_cc_scan_en   (cc_scan_en),
      .i_cc_tp_en     (cc_tp_en),
      .i_cc_scan_in   (cc_scan_in),
      .o_cc_scan_out  (cc_scan_out),
      .i_cc_rst       (cc_rst),
      .i_func_ready   (func_ready),
      .i_bfm_dat_req  (bfm_dat_req),
      .o_bfm_dat_ready(bfm_dat_ready),
      .i_bfm_tag_req  (bfm_tag_req),
      .o_bfm_tag_ready(bfm_tag_ready),
      .o_dat_req      (dat_req),
      .i_dat_ready    (dat_ready),
      .i_dat_rdata    (dat_rdata),
      .o_tag_req      (tag_req),
      .i_tag_ready    (tag_ready),
      .i_tag_rdata    (tag_rdata),
      .i_sf_ready     (sf_ready),
      .i_sf_rdata     (sf_rdata)
  );

  // Test bookkeeping
  string test_name = "tb_factory";
  int unsigned errors = 0;
  int unsigned messages = 0;
  int unsigned message_limit = 40;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = DEFAULT_WATCHDOG;
  bit progress = 1'b0;
  bit finished = 1'b0;

  // Set while a register command may hold the ports
  bit offline_active = 1'b0;

  // Errors are counted and the run goes on to its final line, because some
  // simulators stop at the first $error
  function automatic void fail(input string msg);
    errors++;
    if (messages < message_limit) $display("ERROR: %s [cycle %0d]: %s", test_name, cycle, msg);
    else if (messages == message_limit) $display("%s: further errors not shown", test_name);
    messages++;
  endfunction

  function automatic void note(input string msg);
    $display("%s: %s", test_name, msg);
  endfunction

  task automatic finish_test();
    int unsigned total;
    total = errors + u_tap.error_count + u_bfm.violations;
    finished = 1'b1;
    if (total == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total);
      $error("FAIL %s", test_name);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (progress && cycle % 20000 == 0) $display("cycle %0d", cycle);
    if (watchdog_limit != 0 && cycle > watchdog_limit && !finished) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $error("watchdog");
      $finish;
    end
  end

  // TAP server
  // Register accesses run in this process and the tests post a request and
  // wait, so that Verilator builds the TAP tasks once.
  typedef enum int {
    SRV_READ,
    SRV_WRITE,
    SRV_WRITE_CUT,
    SRV_SCAN,
    SRV_IDLE,
    SRV_DR,
    SRV_RESET
  } srv_op_e;

  srv_op_e srv_op;
  int unsigned srv_req = 0;
  int unsigned srv_ack = 0;
  logic srv_write;
  logic [REG_ADDR_W-1:0] srv_addr;
  logic [31:0] srv_wdata;
  bit srv_expect_err;
  int unsigned srv_count;
  logic [TAP_STATUS_W-1:0] srv_status;
  logic [31:0] srv_rdata;
  logic [63:0] srv_scan_out;

  initial begin
    forever begin
      wait (srv_req != srv_ack);
      case (srv_op)
        SRV_READ: u_tap.reg_read(srv_addr, srv_rdata, srv_expect_err);
        SRV_WRITE: u_tap.reg_write(srv_addr, srv_wdata, srv_expect_err);
        SRV_WRITE_CUT: begin
          fork
            u_tap.reg_write(srv_addr, srv_wdata);
            repeat (srv_count) @(posedge tck);
          join_any
          disable fork;
        end
        SRV_SCAN: begin
          u_tap.regacc_scan(srv_write, srv_addr, srv_wdata, srv_status, srv_rdata);
          u_tap.idle(u_tap.IDLE_TCKS);
        end
        SRV_IDLE: u_tap.idle(srv_count);
        SRV_DR: u_tap.dr_scan(srv_count, 64'(srv_wdata), srv_scan_out);
        default: u_tap.tap_reset();
      endcase
      srv_ack = srv_req;
    end
  end

  task automatic serve(input srv_op_e op);
    srv_op = op;
    srv_req++;
    wait (srv_ack == srv_req);
  endtask

  task automatic tap_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    srv_addr = addr;
    srv_expect_err = expect_err;
    serve(SRV_READ);
    data = srv_rdata;
  endtask

  task automatic tap_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    srv_addr = addr;
    srv_wdata = data;
    srv_expect_err = expect_err;
    serve(SRV_WRITE);
  endtask

  // A write abandoned after a number of TCK cycles
  task automatic tap_write_cut(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                               input int unsigned tcks);
    srv_addr  = addr;
    srv_wdata = data;
    srv_count = tcks;
    serve(SRV_WRITE_CUT);
  endtask

  // One REGACC scan and its idle cycles: the status and data of the access
  // before it, and this scan's access started at its update
  task automatic tap_scan(input logic write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, output logic [TAP_STATUS_W-1:0] status,
                          output logic [31:0] rdata);
    srv_write = write;
    srv_addr  = addr;
    srv_wdata = wdata;
    serve(SRV_SCAN);
    status = srv_status;
    rdata  = srv_rdata;
  endtask

  task automatic tap_idle(input int unsigned tcks);
    srv_count = tcks;
    serve(SRV_IDLE);
  endtask

  task automatic tap_dr(input int unsigned length, input logic [31:0] data_in,
                        output logic [63:0] data_out);
    srv_count = length;
    srv_wdata = data_in;
    serve(SRV_DR);
    data_out = srv_scan_out;
  endtask

  task automatic tap_logic_reset();
    serve(SRV_RESET);
  endtask

  // Harness checks
  // No port takes a transfer while the clk domain is in reset or before the
  // power-on flow has finished
  property p_not_ready_in_reset;
    @(posedge clk) !rst_n |-> (dat_ready == '0 && tag_ready == '0 && sf_ready == '0);
  endproperty
  a_not_ready_in_reset :
  assert property (p_not_ready_in_reset)
  else fail("a port is ready during reset");

  property p_ready_needs_func_ready;
    @(posedge clk) disable iff (!rst_n) (dat_ready != '0 || tag_ready != '0 || sf_ready != '0)
        |-> func_ready;
  endproperty
  a_ready_needs_func_ready :
  assert property (p_ready_needs_func_ready)
  else fail("a port is ready without func_ready");

  property p_func_ready_all_ready;
    @(posedge clk) disable iff (!rst_n || offline_active)
        func_ready |-> (dat_ready == '1 && tag_ready == '1 && sf_ready == '1);
  endproperty
  a_func_ready_all_ready :
  assert property (p_func_ready_all_ready)
  else fail("a port is not ready while func_ready is high");

  property p_known_outputs;
    @(posedge clk) rst_n |-> !$isunknown(
        {func_ready, dat_ready, tag_ready, sf_ready, efuse_req.req}
    );
  endproperty
  a_known_outputs :
  assert property (p_known_outputs)
  else fail("control output unknown out of reset");

endmodule
