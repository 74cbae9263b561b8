// Supply handshake controller unit test, with a cycle model of the contract
module tb_cnm_ret_ctrl;
  import cnm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  logic rst_n;
  logic ret_req;
  logic [RET_LEVEL_W-1:0] ret_level;
  logic ret_ack;
  logic pm_hold_req;
  logic pm_hold_ack;
  logic lv_req;
  logic [RET_LEVEL_W-1:0] lv_level;
  logic lv_ack;
  logic [RET_TIMEOUT_W-1:0] timeout;
  logic err;
  ret_cause_e err_cause;
  logic hold_req;
  logic hold_ready;
  logic not_nominal;
  logic ack_sync;

  cnm_ret_ctrl #(
    .BUILD (BUILD_FIELD)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .o_ret_req     (ret_req),
    .o_ret_level   (ret_level),
    .i_ret_ack     (ret_ack),
    .i_pm_hold_req (pm_hold_req),
    .o_pm_hold_ack (pm_hold_ack),
    .i_lv_req      (lv_req),
    .i_lv_level    (lv_level),
    .o_lv_ack      (lv_ack),
    .i_timeout     (timeout),
    .o_err         (err),
    .o_err_cause   (err_cause),
    .o_hold_req    (hold_req),
    .i_hold_ready  (hold_ready),
    .o_not_nominal (not_nominal),
    .o_ack_sync    (ack_sync)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  string test_name = "retctl";

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR: [%0d] %s", cyc, msg);
  endtask

  // Cycle count: cycle c runs from rising edge c to rising edge c + 1. The
  // test sets its inputs at the falling edge, and the sampler below reads
  // every value of the cycle just before the edge that ends it.
  longint cyc = 0;

  typedef struct {
    longint cycle;
    ret_cause_e cause;
  } err_evt_t;

  err_evt_t err_log[$];
  longint req_rise = -1;
  longint req_fall = -1;
  longint hold_rise = -1;
  longint hold_fall = -1;
  longint flag_fall = -1;
  bit prev_flag = 1;

  // Reference: the synchronized acknowledge is the pin two cycles later, and
  // the reset leaves the synchronizer low. Settling runs from the end of
  // the reset and from a request that falls while the synchronized
  // acknowledge is low, until that has been low for RET_ACK_MAX cycles.
  bit pin_d1 = 0;
  bit pin_d2 = 0;
  bit in_reset = 1;
  bit ref_settling = 1;
  int low_run = 0;
  bit prev_req = 0;
  bit prev_sync = 0;
  bit prev_must = 0;
  bit hold_d1 = 0;
  bit hold_d2 = 0;
  bit hold_rise_seen = 0;

  always @(posedge clk) begin
    bit ref_sync;
    bit must;
    bit spurious_rise;
    if (!rst_n) begin
      in_reset = 1;
      pin_d1 = 0;
      pin_d2 = 0;
      ref_settling = 1;
      low_run = 0;
      prev_req = 0;
      prev_sync = 0;
      prev_must = 1;
      hold_d1 = 0;
      hold_d2 = 0;
    end else begin
      ref_sync = in_reset ? 1'b0 : pin_d2;
      if (prev_req && !ret_req && !prev_sync) begin
        ref_settling = 1;
        low_run = 0;
      end
      if (ack_sync !== ref_sync) fail($sformatf("synchronized acknowledge %0d, expected %0d", ack_sync, ref_sync));
      if (lv_ack !== ref_sync) fail("engine acknowledge differs from the synchronized acknowledge");
      if (hold_req !== (in_reset ? 1'b0 : hold_d2)) fail("synchronized hold request differs");
      spurious_rise = ref_sync && !prev_sync && !ret_req && !pm_hold_ack && !ref_settling;
      must = ret_req || pm_hold_ack || ref_settling || (ref_sync && !spurious_rise);
      if (must && !not_nominal) fail("not-nominal flag low while the supply may be away from nominal");
      if (not_nominal && !must && !prev_must) begin
        fail("not-nominal flag set more than one cycle after the supply was nominal");
      end

      // Records
      if (err) err_log.push_back('{cyc, err_cause});
      if (ret_req && !prev_req) req_rise = cyc;
      if (!ret_req && prev_req) req_fall = cyc;

      // Settling ends after the cycle that completes the low run
      if (ref_settling) begin
        low_run = ref_sync ? 0 : low_run + 1;
        if (low_run == RET_ACK_MAX) ref_settling = 0;
      end
      prev_req = ret_req;
      prev_sync = ref_sync;
      prev_must = must;
      in_reset = 0;
      pin_d2 = pin_d1;
      pin_d1 = ret_ack;
      hold_d2 = hold_d1;
      hold_d1 = pm_hold_req;
    end
    if (rst_n && !not_nominal && prev_flag) flag_fall = cyc;
    prev_flag = not_nominal;
    if (pm_hold_ack && !hold_rise_seen) hold_rise = cyc;
    if (!pm_hold_ack && hold_rise_seen) hold_fall = cyc;
    hold_rise_seen = pm_hold_ack;
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

  // Helpers
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Cycle of the falling edge just passed
  function automatic longint now();
    return cyc;
  endfunction

  task automatic expect_errors(input string ctx, input err_evt_t want[$]);
    if (err_log.size() != want.size()) begin
      fail($sformatf("%s: %0d errors, expected %0d", ctx, err_log.size(), want.size()));
      foreach (err_log[i]) $display("  error in %0d cause %0d", err_log[i].cycle, err_log[i].cause);
    end else begin
      foreach (want[i]) begin
        if (err_log[i].cycle != want[i].cycle || err_log[i].cause != want[i].cause) begin
          fail($sformatf("%s: error %0d in %0d cause %0d, expected %0d cause %0d", ctx, i, err_log[i].cycle,
                         err_log[i].cause, want[i].cycle, want[i].cause));
        end
      end
    end
    err_log.delete();
  endtask

  task automatic expect_eq(input string ctx, input longint got, input longint want);
    if (got != want) fail($sformatf("%s: %0d, expected %0d", ctx, got, want));
  endtask

  task automatic wait_nominal(input string ctx);
    int guard;
    guard = 0;
    while (not_nominal) begin
      tick();
      if (++guard > 10_000) begin
        fail({ctx, ": never nominal"});
        break;
      end
    end
    tick(3);
  endtask

  task automatic do_reset();
    tick();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
  endtask

  // A plain screen handshake: the request at t, the pin acknowledge rise_after
  // cycles after the request is seen, held for hold cycles, then released
  task automatic handshake(input string ctx, input int rise_after, input int hold, input int fall_after,
                           input logic [RET_LEVEL_W-1:0] level);
    longint t;
    longint s;
    longint k;
    longint f;
    err_evt_t none[$];
    tick();
    lv_level = level;
    lv_req = 1'b1;
    t = now();
    tick();
    lv_level = ~level;
    s = t + 1;
    while (now() < s + rise_after) begin
      if (!ret_req || !not_nominal) fail({ctx, ": request or flag low"});
      tick();
    end
    ret_ack = 1'b1;
    k = now();
    tick(2 + hold);
    lv_req = 1'b0;
    tick();
    while (ret_req) tick();
    tick(fall_after);
    ret_ack = 1'b0;
    f = now();
    tick(4);
    expect_eq({ctx, ": request rise"}, req_rise, s);
    expect_eq({ctx, ": level"}, ret_level, level);
    expect_eq({ctx, ": request fall"}, req_fall, k + 2 + hold + 1);
    if (not_nominal) fail({ctx, ": flag still set"});
    expect_errors(ctx, none);
    expect_eq({ctx, ": flag fall"}, flag_fall, f + 3);
  endtask

  initial begin
    err_evt_t want[$];
    err_evt_t none[$];
    longint r0;
    longint s;
    longint l;
    longint w;
    longint j;
    longint h;
    void'($value$plusargs("TEST=%s", test_name));
    rst_n = 1'b0;
    ret_ack = 1'b0;
    pm_hold_req = 1'b0;
    lv_req = 1'b0;
    lv_level = '0;
    timeout = RET_TIMEOUT_W'(RET_TIMEOUT_MIN);
    hold_ready = 1'b0;
    tick(4);

    // Settling after reset: nominal once the acknowledge has been low for
    // RET_ACK_MAX cycles from the first cycle after the reset
    rst_n = 1'b1;
    r0 = now();
    if (ret_req || pm_hold_ack || err) fail("outputs active after reset");
    while (now() < r0 + RET_ACK_MAX + 3) begin
      tick();
      if (now() >= r0 && now() < r0 + RET_ACK_MAX && !not_nominal) fail("nominal while settling after reset");
      if (now() >= r0 + RET_ACK_MAX && not_nominal) fail("still settling after RET_ACK_MAX low cycles");
    end
    expect_errors("reset", none);

    // A reset whose acknowledge answers late, high for pin cycles 10 to 19,
    // synchronized 12 to 21: settling to 21 + RET_ACK_MAX, no error
    do_reset();
    r0 = now();
    while (now() < r0 + 120) begin
      tick();
      ret_ack = (now() >= r0 + 10 && now() < r0 + 20);
      if (now() < r0 + 22 + RET_ACK_MAX && !not_nominal) fail("nominal in the late answer");
      if (now() >= r0 + 22 + RET_ACK_MAX && not_nominal) fail("settling too long after a late answer");
    end
    expect_errors("reset with a late answer", none);

    // Plain handshakes at several delays and levels
    timeout = 24'd1000;
    handshake("handshake fast", 0, 0, 0, 2'd1);
    handshake("handshake", 7, 25, 5, 2'd3);
    handshake("handshake at RET_ACK_MAX", RET_ACK_MAX - 2, 3, 60, 2'd2);

    // Rise timeout at the copy's value: the error RET_TIMEOUT cycles after the
    // request rose, the request low from the next cycle and kept low while
    // the engine still asks, then a late answer that is no error
    timeout = 24'd100;
    tick();
    lv_req = 1'b1;
    s = now() + 1;
    tick(130);
    if (ret_req) fail("request still high after a rise timeout");
    expect_eq("rise timeout: request fall", req_fall, s + 101);
    lv_req = 1'b0;
    ret_ack = 1'b1;
    j = now();
    tick(20);
    ret_ack = 1'b0;
    want = '{'{s + 100, RET_CAUSE_RISE}};
    expect_errors("rise timeout", want);
    // Settling: acknowledge low from j + 22
    while (now() < j + 22 + RET_ACK_MAX - 1) begin
      tick();
      if (!not_nominal) fail("nominal after a rise timeout answered late");
    end
    tick();
    if (not_nominal) fail("settling after the late answer too long");
    expect_errors("late answer", none);

    // Acknowledge seen exactly RET_TIMEOUT cycles after the request: in time
    timeout = 24'd80;
    tick();
    lv_req = 1'b1;
    s = now() + 1;
    while (now() < s + 78) tick();
    ret_ack = 1'b1;
    tick(10);
    lv_req = 1'b0;
    tick(3);
    ret_ack = 1'b0;
    tick(6);
    expect_errors("acknowledge at the timeout", none);

    // One cycle later: the error, and the answer in the next cycle is no error
    wait_nominal("before the late acknowledge");
    tick();
    lv_req = 1'b1;
    s = now() + 1;
    while (now() < s + 79) tick();
    ret_ack = 1'b1;
    tick(10);
    lv_req = 1'b0;
    tick(3);
    ret_ack = 1'b0;
    tick(6);
    want = '{'{s + 80, RET_CAUSE_RISE}};
    expect_errors("acknowledge one cycle late", want);
    wait_nominal("after the late acknowledge");

    // The wait uses the copy's present value
    timeout = 24'd500;
    tick();
    lv_req = 1'b1;
    s = now() + 1;
    tick(50);
    timeout = 24'd100;
    tick(100);
    lv_req = 1'b0;
    want = '{'{s + 100, RET_CAUSE_RISE}};
    expect_errors("timeout lowered in the wait", want);
    wait_nominal("after the lowered timeout");

    // Fall timeout: still high RET_TIMEOUT cycles after the request fell,
    // one error only
    timeout = 24'd70;
    tick();
    lv_req = 1'b1;
    tick(3);
    ret_ack = 1'b1;
    tick(10);
    lv_req = 1'b0;
    tick();
    l = now();
    tick(200);
    if (!not_nominal) fail("nominal under a stuck acknowledge");
    ret_ack = 1'b0;
    tick(5);
    want = '{'{l + 70, RET_CAUSE_FALL}};
    expect_eq("fall timeout: request fall", req_fall, l);
    expect_errors("fall timeout", want);
    wait_nominal("after the fall timeout");

    // Acknowledge low exactly RET_TIMEOUT cycles after the fall: in time
    tick();
    lv_req = 1'b1;
    tick(3);
    ret_ack = 1'b1;
    tick(10);
    lv_req = 1'b0;
    tick();
    l = now();
    while (now() < l + 68) tick();
    ret_ack = 1'b0;
    tick(5);
    expect_errors("fall at the timeout", none);
    wait_nominal("after the fall at the timeout");

    // Withdrawn: the acknowledge falls under a high request; the request
    // falls in the next cycle and the subsystem settles
    timeout = 24'd1000;
    tick();
    lv_req = 1'b1;
    tick(3);
    ret_ack = 1'b1;
    tick(10);
    ret_ack = 1'b0;
    w = now();
    tick(10);
    if (ret_req) fail("request high after a withdrawal");
    expect_eq("withdrawn: request fall", req_fall, w + 3);
    lv_req = 1'b0;
    while (now() < w + 3 + RET_ACK_MAX - 1) begin
      tick();
      if (!not_nominal) fail("nominal while settling after a withdrawal");
    end
    tick();
    if (not_nominal) fail("settling after a withdrawal too long");
    want = '{'{w + 2, RET_CAUSE_WITHDRAW}};
    expect_errors("withdrawn", want);
    wait_nominal("after the withdrawal");

    // Spurious: the acknowledge rises with nothing asked
    tick();
    ret_ack = 1'b1;
    j = now();
    tick(30);
    ret_ack = 1'b0;
    tick(10);
    want = '{'{j + 2, RET_CAUSE_SPURIOUS}};
    expect_errors("spurious", want);
    if (not_nominal) fail("settling after a spurious acknowledge");

    // Hold: acknowledged the cycle after the synchronized request, the
    // supply lowered, then released once the acknowledge is low
    hold_ready = 1'b1;
    tick();
    pm_hold_req = 1'b1;
    h = now();
    tick(8);
    expect_eq("hold: acknowledge rise", hold_rise, h + 3);
    ret_ack = 1'b1;
    tick(20);
    pm_hold_req = 1'b0;
    j = now();
    tick(15);
    if (!pm_hold_ack || !not_nominal) fail("hold dropped while the acknowledge is high");
    ret_ack = 1'b0;
    w = now();
    tick(6);
    expect_eq("hold: acknowledge fall", hold_fall, w + 3);
    if (not_nominal) fail("hold released, still not nominal");
    expect_errors("hold", none);

    // Hold released with the acknowledge already low
    tick();
    pm_hold_req = 1'b1;
    tick(8);
    pm_hold_req = 1'b0;
    j = now();
    tick(6);
    expect_eq("hold with no lowering: acknowledge fall", hold_fall, j + 3);
    expect_errors("hold with no lowering", none);

    // Hold waits for the scheduler and for the engine's request
    hold_ready = 1'b0;
    tick();
    pm_hold_req = 1'b1;
    tick(20);
    if (pm_hold_ack) fail("hold acknowledged while not ready");
    hold_ready = 1'b1;
    j = now();
    tick(4);
    expect_eq("hold after ready", hold_rise, j + 1);
    pm_hold_req = 1'b0;
    tick(8);
    lv_req = 1'b1;
    tick(3);
    ret_ack = 1'b1;
    pm_hold_req = 1'b1;
    tick(20);
    if (pm_hold_ack) fail("hold acknowledged under a screen request");
    lv_req = 1'b0;
    tick(3);
    ret_ack = 1'b0;
    j = now();
    tick(8);
    if (!pm_hold_ack) fail("hold not acknowledged after the screen");
    if (hold_rise <= j + 2) fail("hold acknowledged before the supply was nominal");
    pm_hold_req = 1'b0;
    tick(8);
    expect_errors("hold after a screen", none);

    // Hold withdrawn before it was acknowledged
    hold_ready = 1'b0;
    tick();
    pm_hold_req = 1'b1;
    tick(10);
    pm_hold_req = 1'b0;
    tick(3);
    hold_ready = 1'b1;
    h = hold_rise;
    tick(10);
    if (pm_hold_ack || hold_rise != h) fail("withdrawn hold acknowledged");
    expect_errors("hold withdrawn", none);

    // Fall timeout after a hold release; the acknowledge stays until the
    // supply is back
    timeout = 24'd90;
    tick();
    pm_hold_req = 1'b1;
    tick(6);
    ret_ack = 1'b1;
    tick(10);
    pm_hold_req = 1'b0;
    j = now();
    tick(200);
    if (!pm_hold_ack) fail("hold acknowledge dropped under a stuck acknowledge");
    ret_ack = 1'b0;
    w = now();
    tick(6);
    expect_eq("hold fall timeout: acknowledge fall", hold_fall, w + 3);
    want = '{'{j + 2 + 90, RET_CAUSE_FALL}};
    expect_errors("hold fall timeout", want);

    // Spurious while a hold is asked but not yet acknowledged
    hold_ready = 1'b0;
    tick();
    pm_hold_req = 1'b1;
    tick(4);
    ret_ack = 1'b1;
    j = now();
    tick(10);
    ret_ack = 1'b0;
    pm_hold_req = 1'b0;
    tick(6);
    want = '{'{j + 2, RET_CAUSE_SPURIOUS}};
    expect_errors("spurious before the hold acknowledge", want);

    // Reset with the request high and the acknowledge low: request cleared in
    // the first reset cycle, then settling covers the answer
    hold_ready = 1'b1;
    timeout = 24'd1000;
    wait_nominal("before the reset under a request");
    tick();
    lv_req = 1'b1;
    tick(4);
    rst_n = 1'b0;
    lv_req = 1'b0;
    tick();
    if (ret_req || pm_hold_ack) fail("request or hold in the first reset cycle");
    tick();
    rst_n = 1'b1;
    tick(5);
    ret_ack = 1'b1;
    tick(30);
    ret_ack = 1'b0;
    j = now();
    tick(RET_ACK_MAX + 5);
    expect_errors("reset under a request", none);
    if (not_nominal) fail("settling after a reset too long");

    // Reset with the hold acknowledged and the supply low
    tick();
    pm_hold_req = 1'b1;
    tick(6);
    ret_ack = 1'b1;
    tick(5);
    rst_n = 1'b0;
    tick();
    if (pm_hold_ack) fail("hold acknowledge in the first reset cycle");
    tick();
    rst_n = 1'b1;
    tick(10);
    if (pm_hold_ack) fail("hold acknowledged while settling");
    pm_hold_req = 1'b0;
    tick(10);
    ret_ack = 1'b0;
    tick(RET_ACK_MAX + 5);
    expect_errors("reset under a hold", none);
    if (not_nominal) fail("not nominal after the hold and reset");

    // An engine request held through a reset waits for the settling
    tick();
    rst_n = 1'b0;
    lv_req = 1'b1;
    tick(3);
    rst_n = 1'b1;
    r0 = now();
    while (now() < r0 + RET_ACK_MAX + 1) begin
      if (ret_req) fail("request while settling after a reset");
      tick();
    end
    tick(2);
    expect_eq("request held through a reset: request rise", req_rise, r0 + RET_ACK_MAX + 1);
    ret_ack = 1'b1;
    tick(5);
    lv_req = 1'b0;
    tick(5);
    ret_ack = 1'b0;
    wait_nominal("after the request held through a reset");
    expect_errors("request held through a reset", none);

    if (errors == 0) begin
      $display("PASS %s (%0d cycles)", test_name, cyc);
    end else begin
      $error("%0d errors", errors);
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
