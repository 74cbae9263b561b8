// TAP model: call its tasks hierarchically (u_tap_bfm.reg_read(REG_ID, data)), and fail the test if error_count is not 0 at the end.
module cnm_tap_bfm
  import cnm_pkg::*;
#(
  parameter realtime TCK_PERIOD = 20ns,
  parameter int unsigned IDLE_TCKS = 16,
  parameter int unsigned POLL_LIMIT = 200,
  parameter int unsigned SCAN_MAX = 64
) (
  output logic o_tck,
  output logic o_trst_n,
  output logic o_tms,
  output logic o_tdi,
  input  logic i_tdo,
  input  logic i_tdo_oe
);

  timeunit 1ns;
  timeprecision 1ps;

  bit tck_run = 1'b1;
  realtime tck_stretch = 0;
  logic [IR_W-1:0] cur_ir = IR_IDCODE;
  int unsigned error_count = 0;
  int unsigned scan_count = 0;

  // Status of the last register access seen by reg_access
  logic [TAP_STATUS_W-1:0] last_status;

  // TCK, held low while stopped
  initial begin
    o_tck    = 1'b0;
    o_trst_n = 1'b1;
    o_tms    = 1'b1;
    o_tdi    = 1'b0;
    forever begin
      if (tck_run) begin
        #(TCK_PERIOD / 2) o_tck = 1'b1;
        #(TCK_PERIOD / 2) o_tck = 1'b0;
        if (tck_stretch > 0) begin
          #(tck_stretch);
          tck_stretch = 0;
        end
      end else begin
        #(TCK_PERIOD / 2);
      end
    end
  end

  // Counted, not raised, so the testbench still prints its final line
  task automatic fail(input string msg);
    error_count++;
    $display("[%0t] ERROR: cnm_tap_bfm: %s", $realtime, msg);
  endtask

  task automatic tck_stop();
    tck_run = 1'b0;
  endtask

  task automatic tck_start();
    tck_run = 1'b1;
  endtask

  // Holds TCK low for longer once, after its next falling edge, so every
  // later edge moves by that much against the other clocks
  task automatic tck_stretch_low(input realtime delay);
    tck_stretch = delay;
  endtask

  task automatic trst_assert();
    o_trst_n = 1'b0;
    cur_ir   = IR_IDCODE;
  endtask

  // Leaves the controller in Test-Logic-Reset
  task automatic trst_release();
    o_trst_n = 1'b1;
  endtask

  // One TCK cycle: drive on the falling edge, sample TDO on the rising edge
  task automatic clock(input logic tms, input logic tdi, output logic tdo, output logic tdo_oe);
    @(negedge o_tck);
    o_tms = tms;
    o_tdi = tdi;
    @(posedge o_tck);
    tdo    = i_tdo;
    tdo_oe = i_tdo_oe;
  endtask

  task automatic clock_tms(input logic tms);
    logic tdo;
    logic tdo_oe;
    clock(tms, 1'b0, tdo, tdo_oe);
  endtask

  // Run-Test/Idle for a number of cycles
  task automatic idle(input int unsigned cycles);
    repeat (cycles) clock_tms(1'b0);
  endtask

  // Five cycles with TMS high, then to Run-Test/Idle
  task automatic tap_reset();
    repeat (5) clock_tms(1'b1);
    clock_tms(1'b0);
    cur_ir = IR_IDCODE;
  endtask

  // Shift from Shift-xR, the last bit with TMS high, then Update and Idle
  task automatic shift(input int unsigned length, input logic [SCAN_MAX-1:0] data_in,
                       output logic [SCAN_MAX-1:0] data_out);
    logic tdo;
    logic tdo_oe;
    data_out = '0;
    for (int unsigned i = 0; i < length; i++) begin
      clock((i == length - 1), data_in[i], tdo, tdo_oe);
      data_out[i] = tdo;
      if (tdo_oe !== 1'b1) begin
        fail($sformatf("TDO not enabled in shift bit %0d", i));
      end
    end
    clock_tms(1'b1);
    clock(1'b0, 1'b0, tdo, tdo_oe);
    if (tdo_oe !== 1'b0) begin
      fail("TDO enabled outside shift");
    end
    scan_count++;
  endtask

  task automatic ir_scan(input logic [IR_W-1:0] ir, output logic [IR_W-1:0] captured);
    logic [SCAN_MAX-1:0] data_out;
    clock_tms(1'b1);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    shift(IR_W, SCAN_MAX'(ir), data_out);
    captured = data_out[IR_W-1:0];
    cur_ir   = ir;
  endtask

  task automatic dr_scan(input int unsigned length, input logic [SCAN_MAX-1:0] data_in,
                         output logic [SCAN_MAX-1:0] data_out);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    shift(length, data_in, data_out);
  endtask

  task automatic select_ir(input logic [IR_W-1:0] ir);
    logic [IR_W-1:0] captured;
    if (cur_ir != ir) begin
      ir_scan(ir, captured);
    end
  endtask

  // One REGACC scan: returns the status and data captured before the update
  task automatic regacc_scan(input logic write, input logic [REG_ADDR_W-1:0] addr,
                             input logic [31:0] wdata, output logic [TAP_STATUS_W-1:0] status,
                             output logic [31:0] rdata);
    logic [SCAN_MAX-1:0] data_in;
    logic [SCAN_MAX-1:0] data_out;
    select_ir(IR_REGACC);
    data_in = SCAN_MAX'({write, addr, wdata});
    dr_scan(REGACC_DR_W, data_in, data_out);
    status = data_out[REGACC_DR_W-1-:TAP_STATUS_W];
    rdata  = data_out[31:0];
  endtask

  // A scan that captured busy is ignored at its update, so it is repeated
  // until its capture shows busy clear. The result is then collected with
  // reads of ID, which have no side effect.
  task automatic reg_access(input logic write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [TAP_STATUS_W-1:0] status,
                            output logic [31:0] rdata);
    int unsigned polls;
    polls = 0;
    do begin
      regacc_scan(write, addr, wdata, status, rdata);
      idle(IDLE_TCKS);
      polls++;
    end while (status[TAP_ST_BUSY] === 1'b1 && polls < POLL_LIMIT);
    if (status[TAP_ST_BUSY] !== 1'b0) begin
      fail($sformatf("access to 0x%03h not taken after %0d scans, status %03b", addr, polls, status));
    end

    polls = 0;
    do begin
      regacc_scan(1'b0, REG_ID, '0, status, rdata);
      idle(IDLE_TCKS);
      polls++;
    end while (status[TAP_ST_BUSY] === 1'b1 && polls < POLL_LIMIT);
    if (status[TAP_ST_BUSY] !== 1'b0) begin
      fail($sformatf("access to 0x%03h still busy after %0d scans, status %03b", addr, polls, status));
    end else if (status[TAP_ST_DONE] !== 1'b1 || $isunknown(status[TAP_ST_ERR])) begin
      fail($sformatf("access to 0x%03h not done, status %03b", addr, status));
    end
    last_status = status;
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    reg_access(1'b1, addr, data, status, rdata);
    if (status[TAP_ST_ERR] != expect_err) begin
      fail($sformatf("write 0x%03h: err %0b, expected %0b", addr, status[TAP_ST_ERR], expect_err));
    end
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    logic [TAP_STATUS_W-1:0] status;
    reg_access(1'b0, addr, '0, status, data);
    if (!expect_err && $isunknown(data)) begin
      fail($sformatf("read 0x%03h: unknown data %h", addr, data));
    end
    if (status[TAP_ST_ERR] != expect_err) begin
      fail($sformatf("read 0x%03h: err %0b, expected %0b", addr, status[TAP_ST_ERR], expect_err));
    end
  endtask

  // Reads until the masked value matches, at most a number of reads
  task automatic reg_poll(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int unsigned max_reads,
                          output logic [31:0] data);
    int unsigned reads;
    reads = 0;
    do begin
      reg_read(addr, data);
      reads++;
    end while ((data & mask) != value && reads < max_reads);
    if ((data & mask) != value) begin
      fail($sformatf("0x%03h = %h after %0d reads, waited for %h under mask %h", addr, data, reads, value,
                     mask));
    end
  endtask

endmodule
