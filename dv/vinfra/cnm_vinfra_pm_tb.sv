`timescale 1ns / 1ps
// Self-test of the power-controller model against a behavioural requester
module cnm_vinfra_pm_tb;
  import cnm_pkg::*;
  import cnm_pm_bfm_pkg::*;

  string test_name = "cnm_vinfra_pm_tb";
  initial void'($value$plusargs("name=%s", test_name));

  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ret_req = 1'b0;
  logic [RET_LEVEL_W-1:0] ret_level = '0;
  logic ret_ack;
  logic hold_req;
  logic hold_ack = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #1.25ns clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  cnm_pm_bfm u_pm (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ret_req    (ret_req),
      .i_ret_level  (ret_level),
      .o_ret_ack    (ret_ack),
      .o_pm_hold_req(hold_req),
      .i_pm_hold_ack(hold_ack)
  );

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR: %s [%0t]: %s", test_name, $realtime, msg);
  endfunction

  // Synchronized inputs of the requester
  logic ack_meta = 1'b0;
  logic ack_sync = 1'b0;
  logic hold_meta = 1'b0;
  logic hold_sync = 1'b0;
  always @(posedge clk) begin
    ack_meta <= ret_ack;
    ack_sync <= ack_meta;
    hold_meta <= hold_req;
    hold_sync <= hold_meta;
  end

  // Contract of the model while it keeps it: the acknowledge is high while
  // the supply is away from nominal, and the supply moves for a hold only
  // while the hold is acknowledged
  bit keep_checks = 1'b1;
  cnm_fault_pkg::supply_e supply_q = cnm_fault_pkg::SUPPLY_NOMINAL;
  always @(posedge clk) begin
    if (keep_checks && u_pm.supply != cnm_fault_pkg::SUPPLY_NOMINAL && ret_ack !== 1'b1)
      fail("supply away from nominal with the acknowledge low");
    if (keep_checks && u_pm.supply != supply_q && u_pm.owner_hold && hold_ack !== 1'b1)
      fail("supply moved for a hold without the hold acknowledge");
    supply_q = u_pm.supply;
  end

  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // One pause as the subsystem runs it: request, wait, pause, drop, wait
  task automatic pause(input int unsigned level, input int unsigned length);
    @(posedge clk);
    ret_level <= RET_LEVEL_W'(level);
    ret_req <= 1'b1;
    while (ack_sync !== 1'b1) @(posedge clk);
    cycles(length);
    ret_req <= 1'b0;
    while (ack_sync !== 1'b0) @(posedge clk);
  endtask

  function automatic pm_rec_t last();
    return u_pm.history[u_pm.history.size()-1];
  endfunction

  // Hold side of the subsystem: acknowledge `delay` cycles after the
  // synchronized request, drop after it falls and the acknowledge is low
  int unsigned hold_delay = 4;
  initial begin
    forever begin
      @(posedge clk);
      if (hold_sync && !hold_ack) begin
        cycles(hold_delay);
        if (hold_sync) hold_ack <= 1'b1;
      end else if (!hold_sync && hold_ack && !ack_sync) begin
        hold_ack <= 1'b0;
      end
    end
  end

  initial begin
    pm_rec_t rec;
    int unsigned breaks;
    u_pm.ramp_cycles = 30;
    cycles(4);
    rst_n = 1'b1;
    cycles(4);

    // kept contract: acknowledge at r + 8, supply low, acknowledge after nominal
    pause(2, 100);
    rec = last();
    if (rec.ack_rise != rec.req_rise + 8 || rec.level != 2 || rec.low_cycles == 0 ||
        rec.ack_fall < rec.req_fall + 30 || rec.withdrawn)
      fail($sformatf("kept pause: request %0d to %0d, acknowledge %0d to %0d, %0d low cycles",
                     rec.req_rise, rec.req_fall, rec.ack_rise, rec.ack_fall, rec.low_cycles));
    if (rec.ack_rise + 2 - rec.req_rise > RET_ACK_MAX) fail("acknowledge beyond RET_ACK_MAX");

    // a request withdrawn before the acknowledge is still answered
    @(posedge clk);
    ret_req <= 1'b1;
    cycles(3);
    ret_req <= 1'b0;
    while (!u_pm.idle()) @(posedge clk);
    rec = last();
    if (!rec.withdrawn || rec.ack_rise == 0 || rec.ack_fall == 0)
      fail($sformatf("withdrawn request: acknowledge %0d to %0d, withdrawn %b", rec.ack_rise,
                     rec.ack_fall, rec.withdrawn));
    cycles(8);

    // no acknowledge
    u_pm.mode = PM_NO_ACK;
    @(posedge clk);
    ret_req <= 1'b1;
    cycles(100);
    if (ret_ack !== 1'b0) fail("acknowledge in PM_NO_ACK");
    ret_req <= 1'b0;
    cycles(4);
    if (last().ack_rise != 0) fail("PM_NO_ACK recorded an acknowledge");

    // late
    u_pm.mode = PM_LATE;
    u_pm.late_delay = 80;
    pause(1, 20);
    if (last().ack_rise != last().req_rise + 80) fail("late acknowledge not at r + 80");

    // withdrawn under the request, supply back at nominal
    u_pm.mode = PM_WITHDRAW;
    u_pm.withdraw_after = 20;
    @(posedge clk);
    ret_req <= 1'b1;
    while (ack_sync !== 1'b1) @(posedge clk);
    while (ack_sync !== 1'b0) @(posedge clk);
    if (ret_req !== 1'b1 || u_pm.supply != cnm_fault_pkg::SUPPLY_NOMINAL)
      fail("PM_WITHDRAW: the acknowledge fell with the supply away from nominal");
    ret_req <= 1'b0;
    cycles(4);

    // stuck high until the mode changes
    u_pm.mode = PM_STUCK_HIGH;
    @(posedge clk);
    ret_req <= 1'b1;
    while (ack_sync !== 1'b1) @(posedge clk);
    cycles(10);
    ret_req <= 1'b0;
    cycles(500);
    if (ret_ack !== 1'b1) fail("PM_STUCK_HIGH: the acknowledge fell");
    u_pm.mode = PM_KEEP;
    while (ack_sync !== 1'b0) @(posedge clk);

    // a bounce after the handshake, and a pulse asked for
    u_pm.mode = PM_SPURIOUS;
    u_pm.spurious_after = 10;
    u_pm.spurious_cycles = 5;
    pause(3, 10);
    while (!u_pm.idle()) @(posedge clk);
    u_pm.mode = PM_KEEP;
    rec = last();
    if (rec.kind != HS_SPURIOUS || rec.ack_fall != rec.ack_rise + 5)
      fail($sformatf("bounce: kind %s, %0d to %0d", rec.kind.name(), rec.ack_rise, rec.ack_fall));
    u_pm.spurious_ack(7);
    rec = last();
    if (rec.kind != HS_SPURIOUS || rec.ack_fall != rec.ack_rise + 7)
      fail($sformatf("spurious pulse: kind %s, %0d to %0d", rec.kind.name(), rec.ack_rise,
                     rec.ack_fall));

    // hold, then a hold withdrawn before its acknowledge
    u_pm.hold_request(1);
    if (hold_ack !== 1'b1 || ret_ack !== 1'b1) fail("hold_request returned without both acknowledges");
    cycles(100);
    u_pm.hold_release();
    rec = last();
    if (rec.kind != HS_HOLD || rec.hold_ack_rise == 0 || rec.ack_rise <= rec.hold_ack_rise ||
        rec.low_cycles == 0 || rec.hold_ack_fall <= rec.ack_fall)
      fail($sformatf("hold: hold acknowledge %0d to %0d, acknowledge %0d to %0d, %0d low cycles",
                     rec.hold_ack_rise, rec.hold_ack_fall, rec.ack_rise, rec.ack_fall,
                     rec.low_cycles));
    hold_delay = 50;
    u_pm.hold_raise();
    cycles(10);
    u_pm.hold_withdraw();
    cycles(80);
    rec = last();
    if (!rec.withdrawn || hold_ack !== 1'b0 || ret_ack !== 1'b0) fail("withdrawn hold acknowledged");
    if (u_pm.breaks != 0 || u_pm.tb_errors != 0)
      fail($sformatf("%0d contract breaks and %0d model errors with a well-behaved requester",
                     u_pm.breaks, u_pm.tb_errors));

    // breaks of the requester: a level change under the request, and a
    // request raised before the acknowledge fell
    keep_checks = 1'b0;
    breaks = u_pm.breaks;
    @(posedge clk);
    ret_level <= 2'd1;
    ret_req <= 1'b1;
    while (ack_sync !== 1'b1) @(posedge clk);
    ret_level <= 2'd2;
    cycles(4);
    ret_req <= 1'b0;
    while (ret_ack !== 1'b0) @(posedge clk);
    ret_req <= 1'b1;
    cycles(2);
    ret_req <= 1'b0;
    while (!u_pm.idle()) @(posedge clk);
    if (u_pm.breaks != breaks + 2)
      fail($sformatf("%0d contract breaks flagged, 2 expected", u_pm.breaks - breaks));

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 2.5ns);
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
