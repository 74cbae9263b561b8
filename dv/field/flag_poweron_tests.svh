// Acknowledge pulses that no request asked for, met by the power-on flow

class flag_poweron_tests;

  localparam int POWERON_BUDGET = 16;
  localparam int MARGIN = 32;
  localparam int WAIT_EXTRA = 8;
  localparam longint unsigned PLACE_LIMIT = 20_000;
  localparam int WORDS_JUDGED = NUM_BANKS * (NUM_WAYS * DAT_ROWS + TAGS_PER_BANK * TAG_ROWS +
                                             SFS_PER_BANK * SF_ROWS);

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  // Array accesses at the macros, merged into runs of one set of arrays as
  // cnm_fault_pkg::activity merges them, with the first and last cycle of
  // each run. An access taken at a rising edge was presented in the cycle
  // that the edge ends.
  static bit monitor_on = 1'b0;
  static id_set_t run_ids[$];
  static longint unsigned run_first[$];
  static longint unsigned run_last[$];
  static longint unsigned run_ops[$];
  static longint unsigned flag_first = 0;
  static longint unsigned flag_last = 0;
  static int flag_accesses = 0;

  static task monitor_start();
    run_ids.delete();
    run_first.delete();
    run_last.delete();
    run_ops.delete();
    flag_first = 0;
    flag_last = 0;
    flag_accesses = 0;
    cnm_fault_pkg::activity_start();
    monitor_on = 1'b1;
    fork
      begin
        realtime edge_time;
        longint unsigned at;
        while (monitor_on) begin
          @(posedge u_h.clk);
          edge_time = $realtime;
          #0.5ns;
          if (cnm_fault_pkg::cycle_time != edge_time || cnm_fault_pkg::cycle_set == '0) continue;
          at = u_h.cycle - 1;
          if (flag_first != 0 && at >= flag_first && at <= flag_last) flag_accesses++;
          if (run_ids.size() != 0 && run_ids[$] == cnm_fault_pkg::cycle_set) begin
            run_last[$] = at;
            run_ops[$]++;
          end else begin
            run_ids.push_back(cnm_fault_pkg::cycle_set);
            run_first.push_back(at);
            run_last.push_back(at);
            run_ops.push_back(1);
          end
        end
      end
    join_none
  endtask

  static task monitor_stop();
    cnm_fault_pkg::activity_stop($realtime);
    repeat (2) @(posedge u_h.clk);
    monitor_on = 1'b0;
    repeat (2) @(posedge u_h.clk);
  endtask

  static function void all_ids(output int ids[$]);
    ids.delete();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) ids.push_back(id);
  endfunction

  static function longint unsigned run_cycles(input int index);
    return run_last[index] - run_first[index] + 1;
  endfunction

  // Operations of one session of the power-on plan
  static function longint unsigned planned_ops(input int session, input int alg);
    march_elem_t none[MAX_ELEMS];
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    return session_ops(first_activated(plan[session].ids), alg, NUM_BG'(1), none, 0);
  endfunction

  // Outcome of the last flow
  static int pulse_session;
  static longint unsigned pulse_rise;
  static int pulse_length;
  static longint unsigned flow_release;
  static logic [31:0] poweron_count;
  static longint unsigned session_cycles[$];

  // Raises the acknowledge for `length` cycles, with no request, inside a
  // session of type `kind`, from `earliest` cycles after the reset on. The
  // session has run MARGIN operations and keeps at least MARGIN more after
  // the flag, so the pulse meets its accesses and no session boundary.
  static task pulse_in_session(input longint unsigned earliest, input int kind, input int length,
                               input int alg, input string label);
    int index;
    longint unsigned start;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    pulse_session = -1;
    pulse_rise = 0;
    pulse_length = length;
    while (u_h.cycle < flow_release + earliest) @(posedge u_h.clk);
    start = u_h.cycle;
    forever begin
      @(posedge u_h.clk);
      #1ns;
      if (u_h.cycle - start > PLACE_LIMIT) break;
      index = run_ids.size() - 1;
      if (index < 0 || index >= plan.size() || run_ids[index] != plan[index].ids) continue;
      if (run_last[index] != u_h.cycle - 1) continue;
      if (kind_of(first_activated(plan[index].ids)) != kind) continue;
      // the flag rises four cycles after this one
      if (run_ops[index] < MARGIN ||
          run_ops[index] + 4 + length + MARGIN > planned_ops(index, alg))
        continue;
      pulse_session = index;
      pulse_rise = u_h.cycle + 1;
      flag_first = spurious_flag_first(pulse_rise);
      flag_last = spurious_flag_last(pulse_rise + length);
      u_h.u_pm.spurious_ack(length);
      break;
    end
    if (pulse_session < 0) begin
      fail($sformatf("%s: no session of type %0d within %0d cycles of cycle %0d", label, kind,
                     PLACE_LIMIT, earliest));
      return;
    end
    rec = supply_tests::last_record(cnm_pm_bfm_pkg::HS_SPURIOUS);
    if (rec.ack_rise != pulse_rise || rec.ack_fall != pulse_rise + length)
      fail($sformatf("%s: acknowledge high in cycles %0d to %0d, planned %0d to %0d", label,
                     rec.ack_rise, rec.ack_fall - 1, pulse_rise, pulse_rise + length - 1));
    note($sformatf("%s: acknowledge high for %0d cycles from cycle %0d of the flow, in session %0d %s",
                   label, length, pulse_rise - flow_release, pulse_session,
                   set_string(plan[pulse_session].ids)));
  endtask

  // One power-on flow with the acknowledge pulse of `length` cycles, none
  // when 0. The RET_ERR interrupt is enabled early in the flow, so that
  // irq_cycle is the cycle of the error.
  static task flow(input bit bist, input int kind, input int length,
                   input longint unsigned earliest, input string label);
    int alg;
    string msg;
    string text;
    march_elem_t none[MAX_ELEMS];
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    alg = bist ? ALG_MARCH_CM : ALG_INIT;
    supply_tests::pm_defaults();
    pulse_session = -1;
    pulse_rise = 0;
    pulse_length = 0;
    monitor_start();
    @(negedge u_h.clk);
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = bist;
    repeat (u_h.RESET_CYCLES) @(negedge u_h.clk);
    u_h.srv_bist = bist;
    u_h.serve(u_h.SRV_PREDICT);
    u_h.rst_n = 1'b1;
    u_h.release_cycle = u_h.cycle;
    flow_release = u_h.cycle;
    irq_cycle = 0;
    fork
      begin
        cycles(100);
        u_h.reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_RET_ERR);
        if (length != 0) pulse_in_session(earliest, kind, length, alg, label);
      end
      u_h.wait_ready(label);
    join
    monitor_stop();
    u_h.reg_read(REG_POWERON, poweron_count);
    note($sformatf("%s: POWERON %0d, %0d sessions at the macros", label, poweron_count,
                   run_ids.size()));

    // Sessions as planned, every operation done once
    msg = check_sessions(cnm_fault_pkg::activity, alg, NUM_BG'(1), none, 0);
    if (msg != "") fail($sformatf("%s: %s", label, msg));
    session_cycles.delete();
    foreach (run_ids[i]) session_cycles.push_back(run_cycles(i));
    text = "";
    foreach (session_cycles[i])
      text = {text, (i == 0) ? "" : " ", $sformatf("%0d", session_cycles[i])};
    note($sformatf("%s: sessions took %s cycles", label, text));
    if (flag_accesses != 0)
      fail($sformatf("%s: %0d array accesses in cycles %0d to %0d, while the flag is set", label,
                     flag_accesses, flag_first, flag_last));
  endtask

  // Registers after a flow: only the error is left of the pulse
  static task check_registers(input string label);
    logic [31:0] want;
    ret_error_t e;
    want = 32'(1) << ST_FUNC_READY | 32'(1) << ST_POWERON_DONE;
    if (pulse_length != 0) want |= 32'(1) << ST_RET_ERR;
    supply_tests::expect_register(REG_STATUS, want, {label, ": STATUS"});
    want = 32'(1) << IRQ_POWERON_DONE;
    if (pulse_length != 0) want |= 32'(1) << IRQ_RET_ERR;
    supply_tests::expect_register(REG_IRQ_STATUS, want, {label, ": IRQ_STATUS"});
    if (pulse_length == 0) begin
      supply_tests::expect_register(REG_RET_STATUS, 32'(RET_NO_ARRAY), {label, ": RET_STATUS"});
      if (irq_cycle != 0) fail($sformatf("%s: interrupt in cycle %0d", label, irq_cycle));
      return;
    end
    if (pulse_session < 0) return;
    e = flow_error(RET_CAUSE_SPURIOUS, pulse_session);
    supply_tests::expect_register(REG_RET_STATUS, 32'(status_fields(e)), {label, ": RET_STATUS"});
    supply_tests::check_irq(pin_irq(pulse_rise), label);
  endtask

  // Every word of every array through the ports, each judged by the model
  static task read_every_word(input string label);
    int checked;
    int wrong;
    checked = u_h.reads_checked;
    wrong = u_h.read_errors;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < NUM_WAYS; w++) for (int r = 0; r < DAT_ROWS; r++) post_read(b, w, r);
      for (int s = 0; s < TAG_ROWS; s++)
        void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_TAG, b, 1'b0, 0, s, '0)));
      for (int s = 0; s < SF_ROWS; s++)
        void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_SF, b, 1'b0, 0, s, '0)));
    end
    u_h.u_cache.wait_idle();
    cycles(2);
    if (u_h.reads_checked - checked != WORDS_JUDGED)
      fail($sformatf("%s: %0d of %0d words judged", label, u_h.reads_checked - checked,
                     WORDS_JUDGED));
    note($sformatf("%s: %0d words read, %0d wrong", label, u_h.reads_checked - checked,
                   u_h.read_errors - wrong));
  endtask

  // Every word of every array written through the ports, never 0, so that a
  // word the next flow leaves alone shows. Before the first flow the words
  // hold the SRAM models' random start values.
  static task fill_every_word();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < NUM_WAYS; w++)
        for (int r = 0; r < DAT_ROWS; r++) post_write(b, w, r, online_tests::random_word() | 1'b1);
      for (int s = 0; s < TAG_ROWS; s++)
        for (int t = 0; t < TAGS_PER_BANK; t++)
          void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_TAG, b, 1'b1, t, s,
                                                     online_tests::random_word() | 1'b1)));
      for (int s = 0; s < SF_ROWS; s++)
        for (int t = 0; t < SFS_PER_BANK; t++)
          void'(u_h.u_cache.post(u_h.u_cache.new_txn(PORT_SF, b, 1'b1, t, s,
                                                     online_tests::random_word() | 1'b1)));
    end
    u_h.u_cache.wait_idle();
    cycles(2);
  endtask

  // The pulse may lengthen its session and the flow by the flag's cycles
  // and at most WAIT_EXTRA more
  static function void check_extra(input longint signed extra, input string what,
                                   input string label);
    if (extra < pulse_length || extra > pulse_length + WAIT_EXTRA)
      fail($sformatf("%s: %s %0d cycles longer with a flag of %0d cycles, expected %0d to %0d",
                     label, what, extra, pulse_length, pulse_length, pulse_length + WAIT_EXTRA));
    else
      note($sformatf("%s: %s %0d cycles longer with a flag of %0d cycles", label, what, extra,
                     pulse_length));
  endfunction

  // A flow with a pulse, judged against the flow without one when there is
  // one (have_base), else its session against the session before it
  static task pulsed_flow(input bit bist, input int kind, input int length,
                          input longint unsigned earliest, input bit have_base,
                          input longint unsigned base_cycles[$], input logic [31:0] base_count,
                          input string label);
    int ids[$];
    all_ids(ids);
    if (u_h.func_ready === 1'b1) fill_every_word();
    flow(bist, kind, length, earliest, label);
    check_registers(label);
    u_h.check_arrays(ids, label);
    if (pulse_session > 0 && pulse_session < session_cycles.size()) begin
      if (have_base && pulse_session < base_cycles.size())
        check_extra(longint'(session_cycles[pulse_session]) - longint'(base_cycles[pulse_session]),
                    "its session is", label);
      else
        check_extra(longint'(session_cycles[pulse_session]) -
                    longint'(session_cycles[pulse_session-1]),
                    "its session is, against the one before,", label);
    end
    if (have_base)
      check_extra(longint'(poweron_count) - longint'(base_count), "POWERON is", label);
    read_every_word(label);
  endtask

  static task base_flow(input bit bist, input string label, output longint unsigned base_cycles[$],
                        output logic [31:0] base_count);
    int ids[$];
    all_ids(ids);
    flow(bist, ARR_DAT, 0, 0, label);
    check_registers(label);
    u_h.check_arrays(ids, label);
    base_cycles = session_cycles;
    base_count = poweron_count;
  endtask

  // Pulses of 2 to 8 cycles in the initialization sweep of a flow without
  // BIST: the sweep waits, every word reads 0, and the flow is longer by the
  // flag's time
  static task test_sweep(input int rounds);
    longint unsigned base_cycles[$];
    logic [31:0] base_count;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    plan_run(0, NUM_ALL_ARRAYS - 1, POWERON_BUDGET, '0, '0);
    base_flow(1'b0, "sweep without a pulse", base_cycles, base_count);
    for (int r = 0; r < rounds; r++)
      pulsed_flow(1'b0, ARR_DAT, $urandom_range(2, 8), $urandom_range(1300, 3600), 1'b1,
                  base_cycles, base_count, $sformatf("sweep with pulse %0d", r + 1));
  endtask

  // Pulses of 2 or 3 cycles in the spare session of March C-. With `full`
  // a flow without a pulse comes first, and each round also has a pulse of
  // 4 to 12 cycles in a data session. Without the plain flow the pulsed
  // session is compared with the data session before it, which has the same
  // depth and operations.
  static task test_bist(input bit full, input int rounds);
    longint unsigned base_cycles[$];
    logic [31:0] base_count;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    plan_run(0, NUM_ALL_ARRAYS - 1, POWERON_BUDGET, '0, '0);
    if (full) base_flow(1'b1, "March C- without a pulse", base_cycles, base_count);
    for (int r = 0; r < rounds; r++) begin
      pulsed_flow(1'b1, ARR_SPARE, $urandom_range(2, 3), $urandom_range(49_000, 50_000), full,
                  base_cycles, base_count,
                  $sformatf("March C- with pulse %0d in the spare session", r + 1));
      if (full)
        pulsed_flow(1'b1, ARR_DAT, $urandom_range(4, 12), $urandom_range(8_000, 40_000), 1'b1,
                    base_cycles, base_count,
                    $sformatf("March C- with pulse %0d in a data session", r + 1));
    end
  endtask

endclass
