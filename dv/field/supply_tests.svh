// Supply handshakes of the field build: errors, resets and the hold

class supply_tests;

  typedef enum int {
    AT_FIRST_RUN,
    AT_RETEST,
    AT_IDLE
  } error_place_e;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  // Short pauses and ramps, so that a screen of a few arrays takes some
  // thousand cycles
  static task pm_defaults();
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
    u_h.u_pm.ack_rise_delay = 8;
    u_h.u_pm.ramp_cycles = 40;
    u_h.u_pm.ack_fall_delay = 4;
    u_h.u_pm.clear_history();
  endtask

  static task ret_config(input int unsigned pause, input int unsigned level,
                         input int unsigned timeout);
    u_h.reg_write(REG_RET_PAUSE, pause_register(pause));
    u_h.reg_write(REG_RET_LEVEL, 32'(level));
    u_h.reg_write(REG_RET_TIMEOUT, 32'(timeout));
  endtask

  static task expect_register(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] want,
                              input string label);
    logic [31:0] data;
    u_h.reg_read(addr, data);
    if (data !== want) fail($sformatf("%s: register %03h reads %08h, expected %08h", label, addr,
                                      data, want));
  endtask

  // RUN with the interrupt of RET_ERR alone enabled and its status clear
  static task run_start(input int first, input int last, input int alg, input int budget = 2);
    u_h.reg_write(REG_BUDGET, 32'(budget));
    u_h.reg_write(REG_ALGO, 32'(alg));
    u_h.reg_write(REG_BGSEL, 32'h1);
    u_h.reg_write(REG_RANGE, 32'((last << 8) | first));
    u_h.reg_write(REG_STATUS, 32'(1) << ST_RUN_DONE | 32'(1) << ST_RET_ERR | 32'(1) << ST_CMD_ERR);
    u_h.reg_write(REG_IRQ_STATUS, '1);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RET_ERR);
    irq_cycle = 0;
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RUN);
  endtask

  static task wait_status(input int bit_index, input string label,
                          input longint unsigned limit = 400_000);
    logic [31:0] data;
    longint unsigned start;
    start = u_h.cycle;
    do begin
      cycles(16);
      u_h.reg_read(REG_STATUS, data);
    end while (!data[bit_index] && u_h.cycle - start < limit);
    if (!data[bit_index]) fail($sformatf("%s: STATUS bit %0d not set within %0d cycles, STATUS %08h",
                                         label, bit_index, limit, data));
  endtask

  // The RUN_DONE interrupt alone, so that irq_cycle is the cycle the RUN ended
  static task watch_run_done();
    u_h.reg_write(REG_IRQ_STATUS, '1);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RUN_DONE);
    irq_cycle = 0;
  endtask

  static function void check_after_run(input cnm_pm_bfm_pkg::pm_rec_t rec, input string label);
    if (rec.hold_ack_rise == 0 || irq_cycle == 0 || rec.hold_ack_rise < irq_cycle)
      fail($sformatf("%s: hold acknowledged in cycle %0d, the RUN ended in %0d", label,
                     rec.hold_ack_rise, irq_cycle));
    else note($sformatf("%s: hold acknowledged %0d cycles after the RUN ended", label,
                        rec.hold_ack_rise - irq_cycle));
  endfunction

  static task wait_func_ready(input string label, input longint unsigned limit = 100_000);
    longint unsigned start;
    start = u_h.cycle;
    while (u_h.func_ready !== 1'b1 && u_h.cycle - start < limit) @(posedge u_h.clk);
    if (u_h.func_ready !== 1'b1) fail($sformatf("%s: func_ready not back within %0d cycles", label,
                                                limit));
  endtask

  // Screen handshakes seen so far, the open one included
  static function int screens_seen();
    int count;
    count = 0;
    foreach (u_h.u_pm.history[i]) if (u_h.u_pm.history[i].kind == cnm_pm_bfm_pkg::HS_SCREEN) count++;
    if (u_h.u_pm.rec_open && u_h.u_pm.open_rec.kind == cnm_pm_bfm_pkg::HS_SCREEN) count++;
    return count;
  endfunction

  static function int screens_closed();
    int count;
    count = 0;
    foreach (u_h.u_pm.history[i]) if (u_h.u_pm.history[i].kind == cnm_pm_bfm_pkg::HS_SCREEN) count++;
    return count;
  endfunction

  static task wait_screens(input int count, input bit closed, input string label,
                           input longint unsigned limit = 200_000);
    longint unsigned start;
    start = u_h.cycle;
    while ((closed ? screens_closed() : screens_seen()) < count && u_h.cycle - start < limit)
      @(posedge u_h.clk);
    if ((closed ? screens_closed() : screens_seen()) < count)
      fail($sformatf("%s: %0d screen handshakes within %0d cycles, %0d expected", label,
                     closed ? screens_closed() : screens_seen(), limit, count));
  endtask

  // Record of the n-th screen handshake (0 first)
  static function cnm_pm_bfm_pkg::pm_rec_t screen_record(input int n);
    int seen;
    seen = 0;
    foreach (u_h.u_pm.history[i]) begin
      if (u_h.u_pm.history[i].kind != cnm_pm_bfm_pkg::HS_SCREEN) continue;
      if (seen == n) return u_h.u_pm.history[i];
      seen++;
    end
    return u_h.u_pm.open_rec;
  endfunction

  static function cnm_pm_bfm_pkg::pm_rec_t last_record(input cnm_pm_bfm_pkg::pm_kind_e kind);
    cnm_pm_bfm_pkg::pm_rec_t none;
    if (u_h.u_pm.rec_open && u_h.u_pm.open_rec.kind == kind) return u_h.u_pm.open_rec;
    for (int i = u_h.u_pm.history.size() - 1; i >= 0; i--)
      if (u_h.u_pm.history[i].kind == kind) return u_h.u_pm.history[i];
    none = '{kind: kind, default: 0};
    return none;
  endfunction

  static task check_ret_status(input ret_error_t e, input string label);
    logic [31:0] data;
    u_h.reg_read(REG_RET_STATUS, data);
    if (data[10:0] !== status_fields(e))
      fail($sformatf("%s: RET_STATUS %08h, expected cause %0d id %0d", label, data, e.cause, e.id));
    u_h.reg_read(REG_STATUS, data);
    if (!data[ST_RET_ERR]) fail($sformatf("%s: STATUS %08h without RET_ERR", label, data));
    u_h.reg_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_RET_ERR]) fail($sformatf("%s: IRQ_STATUS %08h without bit 13", label, data));
  endtask

  static function void check_irq(input longint unsigned earliest, input longint unsigned latest,
                                 input string label);
    if (irq_cycle == 0) fail($sformatf("%s: no interrupt", label));
    else if (irq_cycle < earliest || irq_cycle > latest)
      fail($sformatf("%s: interrupt in cycle %0d, expected %0d to %0d", label, irq_cycle,
                     earliest, latest));
    else note($sformatf("%s: interrupt in cycle %0d, window %0d to %0d", label, irq_cycle,
                        earliest, latest));
  endfunction

  // A written word read back through a bank port
  static task port_access(input string label);
    int judged;
    logic [DAT_BITS-1:0] word;
    judged = u_h.reads_checked;
    for (int i = 0; i < DAT_BITS; i += 32) word[i+:32] = 32'h5A5A_0000 + i;
    post_write(3, 5, 17, word);
    post_read(3, 5, 17);
    u_h.u_cache.wait_idle();
    cycles(2);
    if (u_h.reads_checked == judged) fail($sformatf("%s: the read back was not judged", label));
  endtask

  // First array access at the macros from now on, 0 if none within `limit`
  static task first_access(input longint unsigned limit, output longint unsigned at);
    realtime last;
    longint unsigned start;
    last = cnm_fault_pkg::last_access_time;
    start = u_h.cycle;
    at = 0;
    while (u_h.cycle - start < limit) begin
      @(negedge u_h.clk);
      // the edge before this one ended the cycle of the access
      if (cnm_fault_pkg::last_access_time != last) begin
        at = u_h.cycle - 1;
        break;
      end
    end
  endtask

  // The model's view of a screen over `ids` at the field supply
  static task predict_screen(input int ids[$], input int level, input int unsigned pause);
    cnm_ref_pkg::set_screen(1'b1, 1'b1, level, pause, 0);
    u_h.predict_run(ids, ALG_RETENTION);
    cnm_ref_pkg::set_screen(1'b0, 1'b1, 0, 0, 0);
  endtask

  // Result and image entries, for arrays the RUN must leave alone
  static task read_kept(input int ids[$], ref result_t results[NUM_ALL_ARRAYS],
                        ref img_entry_t images[NUM_ALL_ARRAYS]);
    u_h.read_entries(ids, results, images);
  endtask

  static function void ids_of(input id_set_t set, output int ids[$]);
    ids.delete();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) if (set[id]) ids.push_back(id);
  endfunction

  // Handshake errors
  // Data arrays 0 to 3 at a budget of 2 make the sessions {0, 1} and {2, 3};
  // a stuck-at in array 0 adds the retest {0} after the first. The error is
  // planted in the third pause (n = 2): the first pause of the second session,
  // or of the retest.
  static task test_error(input ret_cause_e cause, input error_place_e place);
    localparam int FIRST = 0;
    localparam int LAST = 3;
    localparam int PAUSE = 150;
    localparam int TIMEOUT = 200;
    int target;
    int pauses;
    int all_ids[$];
    int written_ids[$];
    int kept_ids[$];
    id_set_t retest;
    ret_error_t e;
    march_elem_t no_table[MAX_ELEMS];
    cnm_pm_bfm_pkg::pm_rec_t rec;
    longint unsigned earliest;
    longint unsigned latest;
    result_t before_results[NUM_ALL_ARRAYS];
    img_entry_t before_images[NUM_ALL_ARRAYS];
    result_t after_results[NUM_ALL_ARRAYS];
    img_entry_t after_images[NUM_ALL_ARRAYS];
    logic [31:0] data;
    string label;

    label = $sformatf("%s %s", cause.name(), place.name());
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.u_pm.withdraw_after = 30;
    u_h.u_pm.spurious_after = 20;
    u_h.u_pm.spurious_cycles = 6;
    u_h.power_on(1'b0, "power-on");
    ret_config(PAUSE, 1, TIMEOUT);
    u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RET_ERR);

    // Outside a RUN: a fall timeout after a hold, and a spurious acknowledge
    if (place == AT_IDLE) begin
      irq_cycle = 0;
      if (cause == RET_CAUSE_FALL) begin
        u_h.u_pm.hold_request(2);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_STUCK_HIGH;
        cycles(u_h.u_pm.ramp_cycles + 20);
        u_h.u_pm.hold_release(1'b1);
        rec = last_record(cnm_pm_bfm_pkg::HS_HOLD);
        fall_timeout_window(rec.req_fall, TIMEOUT, 1'b1, earliest, latest);
        cycles(TIMEOUT + 100);
        if (u_h.func_ready !== 1'b0) fail($sformatf("%s: ports up with the acknowledge high", label));
        if (u_h.pm_hold_ack !== 1'b1)
          fail($sformatf("%s: o_pm_hold_ack fell with the acknowledge high", label));
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
      end else begin
        u_h.u_pm.spurious_ack(6);
        rec = last_record(cnm_pm_bfm_pkg::HS_SPURIOUS);
        pin_window(rec.ack_rise, earliest, latest);
      end
      wait_func_ready(label);
      check_irq(earliest, latest, label);
      check_ret_status(idle_error(cause), label);
      u_h.reg_read(REG_STATUS, data);
      if (data[ST_BUSY] || data[ST_RUN_DONE])
        fail($sformatf("%s: STATUS %08h after an error outside a RUN", label, data));
      port_access(label);
      return;
    end

    // In a RUN of the retention algorithm
    retest = '0;
    if (place == AT_RETEST) begin
      void'(cnm_fault_pkg::add_stuck_at(0, 40, 9, 1));
      retest[0] = 1'b1;
    end
    for (int id = FIRST; id <= LAST; id++) all_ids.push_back(id);
    read_kept(all_ids, before_results, before_images);
    for (int k = 0; k < MAX_ELEMS; k++) no_table[k] = '0;
    plan_run(FIRST, LAST, 2, retest, '0);
    target = 2;
    pauses = cnm_ref_pkg::lv_pauses(ALG_RETENTION, no_table, 0);
    e = run_error(cause, FIRST, LAST, session_of_pause(target, pauses, NUM_BG'(1)));
    run_start(FIRST, LAST, ALG_RETENTION);

    case (cause)
      RET_CAUSE_RISE: begin
        wait_screens(target, 1'b1, label);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_NO_ACK;
        wait_screens(target + 1, 1'b1, label);
        rec = screen_record(target);
        rise_timeout_window(rec.req_rise, TIMEOUT, earliest, latest);
      end
      RET_CAUSE_FALL: begin
        wait_screens(target, 1'b1, label);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_STUCK_HIGH;
        wait_screens(target + 1, 1'b0, label);
        while (u_h.ret_req === 1'b1) @(posedge u_h.clk);
        cycles(2);
        rec = screen_record(target);
        fall_timeout_window(rec.req_fall, TIMEOUT, 1'b0, earliest, latest);
        // RUN_DONE comes while the acknowledge is still high
        wait_status(ST_RUN_DONE, label, TIMEOUT + 40_000);
        if (u_h.ret_ack !== 1'b1) fail($sformatf("%s: the acknowledge fell on its own", label));
        if (u_h.func_ready !== 1'b0) fail($sformatf("%s: ports up with the acknowledge high", label));
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
      end
      RET_CAUSE_WITHDRAW: begin
        wait_screens(target, 1'b1, label);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_WITHDRAW;
        wait_screens(target + 1, 1'b1, label);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
        rec = screen_record(target);
        pin_window(rec.ack_fall, earliest, latest);
      end
      default: begin
        // the bounce follows the acknowledge of the target pause and meets
        // the element after it
        wait_screens(target + 1, 1'b0, label);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_SPURIOUS;
        while (last_record(cnm_pm_bfm_pkg::HS_SPURIOUS).ack_fall == 0) @(posedge u_h.clk);
        u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
        rec = last_record(cnm_pm_bfm_pkg::HS_SPURIOUS);
        pin_window(rec.ack_rise, earliest, latest);
      end
    endcase

    wait_status(ST_RUN_DONE, label);
    check_irq(earliest, latest, label);
    check_ret_status(e, label);
    if (screens_seen() != target + 1)
      fail($sformatf("%s: %0d screen handshakes, the RUN should stop at %0d", label, screens_seen(),
                     target + 1));
    wait_func_ready(label);

    // Sessions before the error keep their results, the rest keep the old entries
    ids_of(e.written, written_ids);
    ids_of(e.kept, kept_ids);
    note($sformatf("%s: RET_STATUS id %0d, %0d arrays written, %0d kept", label, e.id,
                   written_ids.size(), kept_ids.size()));
    if (written_ids.size() != 0) begin
      predict_screen(written_ids, 1, PAUSE);
      u_h.check_arrays(written_ids, label);
    end
    read_kept(kept_ids, after_results, after_images);
    foreach (kept_ids[i])
      if (after_results[kept_ids[i]] !== before_results[kept_ids[i]] ||
          after_images[kept_ids[i]] !== before_images[kept_ids[i]])
        fail($sformatf("%s: array %0d changed: result %08h image %016h, before %08h %016h", label,
                       kept_ids[i], after_results[kept_ids[i]], after_images[kept_ids[i]],
                       before_results[kept_ids[i]], before_images[kept_ids[i]]));
    func_forget(0, NUM_ALL_ARRAYS - 1);
    port_access(label);
  endtask

  // A rise timeout answered after the request fell, within the settling time
  static task test_late_ack();
    localparam int LATE = 90;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    longint unsigned earliest;
    longint unsigned latest;
    longint unsigned ready_at;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.u_pm.ramp_cycles = 300;
    u_h.power_on(1'b0, "power-on");
    ret_config(100, 2, 64);
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_LATE;
    u_h.u_pm.late_delay = LATE;
    run_start(0, 1, ALG_RETENTION);
    wait_screens(1, 1'b1, "late acknowledge");
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
    rec = screen_record(0);
    if (rec.ack_rise <= rec.req_fall || rec.req_fall == 0)
      fail($sformatf("late acknowledge: request %0d to %0d, acknowledge from %0d", rec.req_rise,
                     rec.req_fall, rec.ack_rise));
    rise_timeout_window(rec.req_rise, 64, earliest, latest);
    check_irq(earliest, latest, "late acknowledge");
    check_ret_status(run_error(RET_CAUSE_RISE, 0, 1, 0), "late acknowledge");
    wait_status(ST_RUN_DONE, "late acknowledge");
    while (u_h.func_ready !== 1'b1 && u_h.cycle < rec.ack_fall + 20_000) @(posedge u_h.clk);
    ready_at = u_h.cycle;
    if (ready_at < settled_from(0, rec.ack_fall))
      fail($sformatf("late acknowledge: ports ready in cycle %0d, the acknowledge fell in %0d",
                     ready_at, rec.ack_fall));
    func_forget(0, NUM_ALL_ARRAYS - 1);
    port_access("late acknowledge");
  endtask

  // rst_n in three phases of a pause, each followed by a power-on without
  // BIST and a bank request waiting for the first ready cycle
  static task reset_in(input int phase, input string label);
    longint unsigned delay[NUM_PORTS];
    longint unsigned first;
    longint unsigned reset_end;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    run_start(0, 1, ALG_RETENTION);
    case (phase)
      0: begin
        while (u_h.ret_req !== 1'b1) @(posedge u_h.clk);
        cycles(10);
      end
      1: begin
        while (!(u_h.ret_req === 1'b1 && u_h.ret_ack === 1'b1)) @(posedge u_h.clk);
        cycles(20);
      end
      default: begin
        while (u_h.ret_ack !== 1'b1) @(posedge u_h.clk);
        while (u_h.ret_req === 1'b1) @(posedge u_h.clk);
        cycles(10);
      end
    endcase
    if (phase == 0 && u_h.ret_ack !== 1'b0) fail($sformatf("%s: the acknowledge is already up", label));
    fork
      u_h.u_cache.reset_probe(2, delay);
      begin
        @(negedge u_h.clk);
        u_h.rst_n = 1'b0;
        cycles(u_h.RESET_CYCLES);
        u_h.srv_bist = 1'b0;
        u_h.serve(u_h.SRV_PREDICT);
        @(negedge u_h.clk);
        u_h.rst_n = 1'b1;
        u_h.release_cycle = u_h.cycle;
        reset_end = u_h.cycle;
        first_access(20_000, first);
        u_h.wait_ready(label);
      end
    join
    rec = screen_record(0);
    if (first == 0) fail($sformatf("%s: no array access after the reset", label));
    else if (first < settled_from(reset_end, rec.ack_fall))
      fail($sformatf("%s: first array access in cycle %0d, the acknowledge fell in %0d, reset ended in %0d",
                     label, first, rec.ack_fall, reset_end));
    else note($sformatf("%s: first array access %0d cycles after the reset, acknowledge low from %0d",
                        label, first - reset_end, rec.ack_fall));
    for (int p = 0; p < NUM_PORTS; p++)
      if (delay[p] != u_h.poweron_cycles)
        fail($sformatf("%s: port %0d took its first request %0d cycles after reset, func_ready after %0d",
                       label, p, delay[p], u_h.poweron_cycles));
    expect_register(REG_RET_STATUS, 32'h0000_00FF, {label, ": RET_STATUS"});
    u_h.u_pm.clear_history();
  endtask

  static task test_reset_phases();
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.u_pm.ack_rise_delay = 40;
    u_h.u_pm.ramp_cycles = 1000;
    u_h.power_on(1'b0, "power-on");
    ret_config(100, 1, 4000);
    reset_in(0, "reset with the request up and the acknowledge low");
    ret_config(100, 1, 4000);
    reset_in(1, "reset with the request and the acknowledge up");
    ret_config(100, 1, 4000);
    reset_in(2, "reset with the request low and the acknowledge up");
    port_access("after the resets");
  endtask

  // Power-on with the acknowledge low: the flow waits RET_ACK_MAX cycles
  static task test_poweron();
    longint unsigned first;
    logic [31:0] data;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    @(negedge u_h.clk);
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = 1'b0;
    cycles(u_h.RESET_CYCLES);
    u_h.srv_bist = 1'b0;
    u_h.serve(u_h.SRV_PREDICT);
    @(negedge u_h.clk);
    u_h.rst_n = 1'b1;
    u_h.release_cycle = u_h.cycle;
    first_access(10_000, first);
    u_h.wait_ready("power-on");
    if (first == 0) fail("power-on: no array access");
    else if (first < u_h.release_cycle + RET_ACK_MAX || first > u_h.release_cycle + RET_ACK_MAX + 16)
      fail($sformatf("power-on: first array access %0d cycles after the reset, expected %0d to %0d",
                     first - u_h.release_cycle, RET_ACK_MAX, RET_ACK_MAX + 16));
    else note($sformatf("power-on: first array access %0d cycles after the reset",
                        first - u_h.release_cycle));
    if (u_h.u_pm.history.size() != 0 || u_h.u_pm.rec_open) fail("power-on: a supply handshake");
    u_h.reg_read(REG_STATUS, data);
    if (data[ST_RET_ERR]) fail($sformatf("power-on: STATUS %08h", data));
    expect_register(REG_RET_STATUS, 32'h0000_00FF, "power-on: RET_STATUS");
    expect_register(REG_RET_PAUSE, 32'(RET_PAUSE_RESET), "power-on: RET_PAUSE");
    expect_register(REG_RET_LEVEL, 32'h0, "power-on: RET_LEVEL");
    expect_register(REG_RET_TIMEOUT, 32'(RET_TIMEOUT_RESET), "power-on: RET_TIMEOUT");
    port_access("power-on");
  endtask

  // Register writes during a pause and between the first run and its retest,
  // and register reads during a pause. The RUN's copies decide: level 2,
  // pause 200 and a timeout of 400 that a late acknowledge of the retest
  // keeps within, where the written 64 would not.
  static task test_regs_pause();
    localparam int PAUSE = 200;
    int ids[$];
    cnm_pm_bfm_pkg::pm_rec_t rec;
    logic [31:0] data;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.power_on(1'b0, "power-on");
    void'(cnm_fault_pkg::add_stuck_at(0, 12, 30, 0));
    ret_config(PAUSE, 2, 400);
    run_start(0, 1, ALG_RETENTION);

    // first pause: reads, then writes
    wait_screens(1, 1'b0, "first pause");
    while (u_h.ret_ack !== 1'b1) @(posedge u_h.clk);
    cycles(4);
    expect_register(REG_ID, REG_ID_VALUE, "read during a pause");
    u_h.reg_read(REG_STATUS, data);
    if (!data[ST_BUSY]) fail($sformatf("STATUS %08h during a pause", data));
    u_h.reg_read(REG_RET_STATUS, data);
    if (!data[RS_REQ_BIT] || !data[RS_ACK_BIT] || !data[RS_NOT_NOMINAL_BIT] || data[RS_HOLD_ACK_BIT])
      fail($sformatf("RET_STATUS %08h during a pause", data));
    expect_register(REG_RET_LEVEL, 32'h2, "read during a pause");
    u_h.reg_write(REG_RET_PAUSE, pause_register(600));
    u_h.reg_write(REG_RET_LEVEL, 32'h0);
    u_h.reg_write(REG_RET_TIMEOUT, 32'h10);
    expect_register(REG_RET_PAUSE, pause_register(600), "written during a pause");
    expect_register(REG_RET_LEVEL, 32'h0, "written during a pause");
    expect_register(REG_RET_TIMEOUT, timeout_readback(32'h10), "written during a pause");

    // between the first run and the retest
    wait_screens(2, 1'b1, "first run");
    u_h.reg_write(REG_RET_LEVEL, 32'h3);
    u_h.reg_write(REG_RET_PAUSE, pause_register(30));
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_LATE;
    u_h.u_pm.late_delay = 100;
    wait_status(ST_RUN_DONE, "RUN with register writes");
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;

    u_h.reg_read(REG_STATUS, data);
    if (data[ST_RET_ERR]) fail($sformatf("STATUS %08h: the RUN used a written register", data));
    if (screens_closed() != 4)
      fail($sformatf("%0d screen handshakes, 4 expected with the retest", screens_closed()));
    for (int n = 0; n < screens_closed(); n++) begin
      rec = screen_record(n);
      if (rec.level != 2) fail($sformatf("pause %0d at level %0d, expected 2", n, rec.level));
      if (rec.req_fall != rec.ack_rise + 3 + PAUSE)
        fail($sformatf("pause %0d: acknowledge from %0d, request fell in %0d, expected %0d", n,
                       rec.ack_rise, rec.req_fall, rec.ack_rise + 3 + PAUSE));
    end
    expect_register(REG_RET_PAUSE, pause_register(30), "after the RUN");
    expect_register(REG_RET_LEVEL, 32'h3, "after the RUN");
    ids = '{0, 1};
    predict_screen(ids, 2, PAUSE);
    u_h.check_arrays(ids, "RUN with register writes");
    func_forget(0, NUM_ALL_ARRAYS - 1);
    wait_func_ready("RUN with register writes");
    port_access("RUN with register writes");
  endtask

  // Hold: during a RUN, a RUN and a RELOAD while held, and a withdrawn hold
  static task test_hold_run();
    int ids[$];
    logic [31:0] data;
    longint unsigned first;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.power_on(1'b0, "power-on");
    ids = '{0, 1, 2, 3};

    // acknowledged only after the RUN
    u_h.predict_run(ids, ALG_MATS_PLUS);
    run_start(0, 3, ALG_MATS_PLUS, 16);
    watch_run_done();
    cycles(200);
    u_h.u_pm.hold_raise();
    wait_status(ST_RUN_DONE, "hold during a RUN");
    u_h.u_pm.hold_request(1);
    check_after_run(last_record(cnm_pm_bfm_pkg::HS_HOLD), "hold during a RUN");
    u_h.check_arrays(ids, "hold during a RUN");
    if (u_h.func_ready !== 1'b0) fail("hold: ports ready while held");
    expect_register(REG_ID, REG_ID_VALUE, "read while held");

    // a RUN accepted while held waits for the release
    u_h.predict_run(ids, ALG_MATS_PLUS);
    run_start(0, 3, ALG_MATS_PLUS, 16);
    u_h.reg_read(REG_STATUS, data);
    if (!data[ST_BUSY] || data[ST_CMD_ERR]) fail($sformatf("RUN while held: STATUS %08h", data));
    first_access(600, first);
    if (first != 0) fail($sformatf("RUN while held: array access in cycle %0d", first));
    u_h.u_pm.hold_release();
    wait_status(ST_RUN_DONE, "RUN after the hold");
    u_h.check_arrays(ids, "RUN after the hold");
    wait_func_ready("RUN after the hold");

    // a RELOAD while held runs, the ports stay down until the release
    u_h.u_pm.hold_request(3);
    u_h.reg_write(REG_STATUS, 32'(1) << ST_RUN_DONE);
    u_h.reg_write(REG_CTRL, 32'(1) << CTRL_RELOAD);
    func_forget(0, NUM_ALL_ARRAYS - 1);
    wait_status(ST_RUN_DONE, "RELOAD while held");
    cycles(200);
    if (u_h.func_ready !== 1'b0) fail("RELOAD while held: ports up before the release");
    u_h.u_pm.hold_release();
    wait_func_ready("RELOAD after the hold");
    port_access("after the hold");

    // a hold withdrawn before its acknowledge
    u_h.predict_run(ids, ALG_MATS_PLUS);
    run_start(0, 3, ALG_MATS_PLUS, 16);
    cycles(100);
    u_h.u_pm.hold_raise();
    cycles(300);
    u_h.u_pm.hold_withdraw();
    wait_status(ST_RUN_DONE, "withdrawn hold");
    cycles(100);
    rec = last_record(cnm_pm_bfm_pkg::HS_HOLD);
    if (!rec.withdrawn || rec.hold_ack_rise != 0 || u_h.pm_hold_ack !== 1'b0)
      fail($sformatf("withdrawn hold: acknowledged in cycle %0d", rec.hold_ack_rise));
    u_h.check_arrays(ids, "withdrawn hold");
    wait_func_ready("withdrawn hold");
    port_access("withdrawn hold");
  endtask

  // Hold during a screen: acknowledged after the RUN, never with the request
  static task test_hold_screen();
    int ids[$];
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.power_on(1'b0, "power-on");
    ret_config(100, 1, 1000);
    ids = '{0, 1};
    run_start(0, 1, ALG_RETENTION);
    watch_run_done();
    wait_screens(1, 1'b0, "hold during a screen");
    while (u_h.ret_ack !== 1'b1) @(posedge u_h.clk);
    u_h.u_pm.hold_raise();
    wait_status(ST_RUN_DONE, "hold during a screen");
    u_h.u_pm.hold_request(2);
    check_after_run(last_record(cnm_pm_bfm_pkg::HS_HOLD), "hold during a screen");
    if (screens_closed() != 2) fail($sformatf("hold during a screen: %0d pauses", screens_closed()));
    predict_screen(ids, 1, 100);
    u_h.check_arrays(ids, "hold during a screen");
    func_forget(0, NUM_ALL_ARRAYS - 1);
    cycles(300);
    u_h.u_pm.hold_release();
    wait_func_ready("after the hold");
    port_access("after the hold");
  endtask

  // Hold in phases of an online slice and in a migration's copy. Reads of
  // the way return the last write, and the engine goes on after the release.
  static task test_hold_online();
    int bank;
    int way;
    int phases[$];
    longint unsigned took;
    string label;
    bank = 2;
    way = 7;
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.power_on(1'b0, "power-on");
    online_tests::fill_way(bank, way);
    online_tests::traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
    online_tests::onl_configure('{dat_id(bank, way)}, ALG_MARCH_CM);
    online_tests::onl_enable(1'b1);
    phases = '{4, 5, 4, 5};
    foreach (phases[k]) begin
      label = $sformatf("hold in state %0d", phases[k]);
      online_tests::wait_state(phases[k], 400_000, label);
      u_h.u_pm.hold_request(1);
      if (u_h.u_lock.open_locks() != 0) fail($sformatf("%s: a lock is held", label));
      if (u_h.func_ready !== 1'b0) fail($sformatf("%s: ports ready while held", label));
      cycles(200);
      u_h.u_pm.hold_release();
      online_tests::wait_slices(1, 400_000, label, took);
    end
    online_tests::traffic_stop();
    online_tests::onl_stop("hold in a slice");
    online_tests::read_way(bank, way);
  endtask

  static task test_hold_migration();
    int bank;
    int way;
    int id;
    string label;
    bank = 2;
    way = 3;
    id = dat_id(bank, way);
    u_h.u_efuse.erase_all();
    pm_defaults();
    migrate_tests::power_on("power-on");
    migrate_tests::fill_way(bank, way);
    migrate_tests::onl_setup('{}, ALG_MARCH_CM);
    label = "hold in a migration's copy";
    migrate_tests::start_traffic(bank, '1, ~(NUM_WAYS'(1) << way), 30);
    migrate_tests::migrate(bank, way);
    migrate_tests::wait_state(STATE_COPY, 200_000, label);
    u_h.u_pm.hold_request(1);
    if (u_h.u_lock.open_locks() != 0) fail($sformatf("%s: a lock is held", label));
    cycles(200);
    u_h.u_pm.hold_release();
    migrate_tests::stop_traffic();
    migrate_tests::wait_migration_end(label);
    migrate_tests::expect_log(LOG_KIND_MIGRATE_STOPPED, id, 2, label);
    migrate_tests::read_way(bank, way, label);
  endtask

  // A screen accepted during an online slice starts after the slice
  static task test_screen_in_slice();
    int bank;
    int way;
    logic [31:0] data;
    longint unsigned accept;
    longint unsigned ports_down;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    bank = 5;
    way = 0;
    u_h.u_efuse.erase_all();
    pm_defaults();
    u_h.power_on(1'b0, "power-on");
    ret_config(80, 1, 1000);
    online_tests::fill_way(bank, way);
    online_tests::traffic(bank, '1, ~NUM_WAYS'(1), 30);
    online_tests::onl_configure('{dat_id(bank, way)}, ALG_MARCH_CM);
    online_tests::onl_enable(1'b1);
    online_tests::wait_state(STATE_TEST, 400_000, "screen during a slice");
    online_tests::traffic_stop();
    run_start(0, 1, ALG_RETENTION);
    accept = u_h.cycle;
    // every array is undefined after a screen, the way under test included
    func_forget(0, NUM_ALL_ARRAYS - 1);
    online_tests::onl_enable(1'b0);
    while (u_h.func_ready === 1'b1) @(posedge u_h.clk);
    ports_down = u_h.cycle;
    wait_status(ST_RUN_DONE, "screen during a slice");
    rec = screen_record(0);
    if (rec.req_rise == 0 || rec.req_rise < ports_down)
      fail($sformatf("screen during a slice: request in cycle %0d, ports down in %0d", rec.req_rise,
                     ports_down));
    note($sformatf("screen during a slice: accepted by %0d, ports down %0d, first request %0d",
                   accept, ports_down, rec.req_rise));
    online_tests::onl_read(ONL_STATUS, data);
    if (data[STATUS_IN_SLICE]) fail($sformatf("ONL_STATUS %08h after the screen", data));
    predict_screen('{0, 1}, 1, 80);
    u_h.check_arrays('{0, 1}, "screen during a slice");
    func_forget(0, NUM_ALL_ARRAYS - 1);
    wait_func_ready("screen during a slice");
    port_access("screen during a slice");
  endtask

endclass
