// Full-size repair chain: load and check through every collar, then a stuck chain net
module tb_chain_top;
  import cnm_pkg::*;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;
  logic func_ready;

  dat_req_t   [NUM_BANKS-1:0] dat_req = '0;
  logic       [NUM_BANKS-1:0] dat_ready;
  dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
  tag_req_t   [NUM_BANKS-1:0] tag_req = '0;
  logic       [NUM_BANKS-1:0] tag_ready;
  tag_rdata_t [NUM_BANKS-1:0] tag_rdata;
  sf_req_t    [NUM_BANKS-1:0] sf_req = '0;
  logic       [NUM_BANKS-1:0] sf_ready;
  sf_rdata_t  [NUM_BANKS-1:0] sf_rdata;
  efuse_req_t efuse_req;
  efuse_rsp_t efuse_rsp;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("FAIL chain_top: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  cnm_mbist_factory dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_tck           (tck),
    .i_trst_n        (trst_n),
    .i_tms           (tms),
    .i_tdi           (tdi),
    .o_tdo           (tdo),
    .o_tdo_oe        (tdo_oe),
    .i_bist_on_reset (1'b0),
    .o_func_ready    (func_ready),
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

  cnm_efuse_model u_efuse (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_req   (efuse_req),
    .o_rsp   (efuse_rsp)
  );

  cnm_tap_bfm u_tap (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo),
    .i_tdo_oe (tdo_oe)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("chain_top: %s", what);
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  logic [31:0] status;
  logic [31:0] poweron;
  int unsigned start;

  initial begin
    u_tap.tap_reset();
    wait_cycles(8);
    rst_n = 1'b1;

    // Intact chain: load and check pass and the ports open
    start = cycle;
    wait (func_ready === 1'b1);
    u_tap.reg_read(REG_STATUS, status);
    u_tap.reg_read(REG_POWERON, poweron);
    check(status[ST_CHAIN_ERR] == 1'b0, $sformatf("intact chain reported an error, STATUS %h", status));
    check(status[ST_FUNC_READY] == 1'b1, "FUNC_READY clear after power-on");
    check(poweron >= 2 * CHAIN_LEN,
          $sformatf("power-on of %0d cycles cannot hold a load and a check of %0d bits", poweron, CHAIN_LEN));

    // A chain net stuck at 1 between the data and tag segments of bank 3
    force dut.u_core.chain_tag_in[3] = 1'b1;
    u_tap.reg_write(REG_CTRL, 32'h1 << CTRL_RELOAD);
    wait_cycles(4 * CHAIN_LEN);
    u_tap.reg_poll(REG_STATUS, 32'h1 << ST_BUSY, 32'h0, 100, status);
    check(status[ST_CHAIN_ERR] == 1'b1, $sformatf("stuck chain net not reported, STATUS %h", status));
    check(func_ready == 1'b0, "func_ready high after a failed chain check");
    check(dat_ready == '0 && tag_ready == '0 && sf_ready == '0, "a port ready after a failed chain check");

    // Repaired net: clear the error and reload
    release dut.u_core.chain_tag_in[3];
    u_tap.reg_write(REG_STATUS, 32'h1 << ST_CHAIN_ERR);
    u_tap.reg_write(REG_CTRL, 32'h1 << CTRL_RELOAD);
    wait_cycles(4 * CHAIN_LEN);
    u_tap.reg_poll(REG_STATUS, 32'h1 << ST_BUSY, 32'h0, 100, status);
    check(status[ST_CHAIN_ERR] == 1'b0, $sformatf("chain error after the net was repaired, STATUS %h", status));
    check(func_ready == 1'b1, "func_ready low after a good reload");

    errors += u_tap.error_count;
    if (errors == 0) begin
      $display("PASS chain_top");
    end else begin
      $error("FAIL chain_top: %0d errors", errors);
    end
    $finish;
  end

endmodule
