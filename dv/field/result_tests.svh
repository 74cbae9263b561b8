// Result entries after a supply handshake error, and retired spares in the result

class result_field_tests;

  localparam int unsigned PAUSE = 100;
  localparam int unsigned TIMEOUT = 200;
  localparam int unsigned SPURIOUS_CYCLES = 3;
  localparam int unsigned FIRST_TAG = 138;
  localparam int unsigned SECOND_TAG = 139;
  localparam int unsigned RETIRED_ID = 121;
  localparam int unsigned RETIRED_ROW = 3;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static function id_set_t id_set(input int ids[$]);
    id_set_t set;
    set = '0;
    foreach (ids[i]) set[ids[i]] = 1'b1;
    return set;
  endfunction

  // (w0) LV (r1), in which every read of a run fails
  static function int failing_table(output march_elem_t elems[MAX_ELEMS]);
    foreach (elems[e]) elems[e] = '0;
    elems[0] = elem(1, DIR_EITHER, OP_W0);
    elems[1] = lv_pause();
    elems[2] = elem(1, DIR_UP, OP_R1);
    return 3;
  endfunction

  static task check_kept(input int ids[$], ref result_t before_results[NUM_ALL_ARRAYS],
                         ref img_entry_t before_images[NUM_ALL_ARRAYS], input string label);
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    u_h.read_entries(ids, results, images);
    foreach (ids[i])
      if (results[ids[i]] !== before_results[ids[i]] || images[ids[i]] !== before_images[ids[i]])
        fail($sformatf("%s: array %0d changed: result %08h image %016h, before %08h %016h", label,
                       ids[i], results[ids[i]], images[ids[i]], before_results[ids[i]],
                       before_images[ids[i]]));
  endtask

  // Tag arrays first to last get RESULT 0x00000001 from a clean RUN. A RUN
  // of them with the failing table sends each to a retest or an overflow
  // rerun, whose request is never acknowledged. The rise timeout stops the
  // RUN, and every array keeps its entry.
  static task test_keep(input int first, input int last, input int budget, input string label);
    int ids[$];
    march_elem_t elems[MAX_ELEMS];
    int len;
    int session;
    id_set_t range;
    id_set_t running;
    id_set_t overflowed;
    ret_error_t e;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    result_t before_results[NUM_ALL_ARRAYS];
    img_entry_t before_images[NUM_ALL_ARRAYS];

    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    supply_tests::pm_defaults();
    u_h.power_on(1'b0, "power-on");
    supply_tests::ret_config(PAUSE, 1, TIMEOUT);
    for (int id = first; id <= last; id++) ids.push_back(id);
    range = id_set(ids);

    // clean RUN
    u_h.predict_run(ids, ALG_MATS_PLUS);
    supply_tests::run_start(first, last, ALG_MATS_PLUS, budget);
    supply_tests::wait_status(ST_RUN_DONE, {label, ", clean RUN"});
    u_h.check_arrays(ids, {label, ", clean RUN"});
    u_h.read_entries(ids, before_results, before_images);
    foreach (ids[i])
      if (32'(before_results[ids[i]]) !== 32'h0000_0001)
        fail($sformatf("%s: array %0d reads RESULT %08h after a clean RUN", label, ids[i],
                       before_results[ids[i]]));
    supply_tests::wait_func_ready(label);

    // failing screen, second request never acknowledged
    len = failing_table(elems);
    for (int k = 0; k < len; k++) u_h.reg_write(REG_ELEM0 + REG_ADDR_W'(k), 32'(elems[k]));
    u_h.u_pm.clear_history();
    cnm_fault_pkg::activity_start();
    supply_tests::run_start(first, last, ALG_TABLE | (len << ALGO_NUM_ELEMS_LSB), budget);
    supply_tests::wait_screens(1, 1'b1, label);
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_NO_ACK;
    supply_tests::wait_screens(2, 1'b1, label);
    rec = supply_tests::screen_record(1);
    supply_tests::wait_status(ST_RUN_DONE, label);
    u_h.u_pm.mode = cnm_pm_bfm_pkg::PM_KEEP;
    cnm_fault_pkg::activity_stop($realtime);
    if (cnm_fault_pkg::activity.size() == 0) begin
      fail($sformatf("%s: no array access seen", label));
      return;
    end

    // The session in progress is the last one seen at the macros. A retest
    // holds the arrays that did not overflow, and with none left the rerun
    // takes them. A lone array that overflows is not rerun.
    running = cnm_fault_pkg::activity[$].ids;
    overflowed = range & ~running;
    if (ids.size() > 1 && running == range) overflowed = range;
    plan_run(first, last, budget, range, overflowed);
    session = session_of_pause(1, lv_pauses(ALG_TABLE, elems, len), NUM_BG'(1));
    e = run_error(RET_CAUSE_RISE, first, last, session);
    if (session < 0 || plan[session].ids != running)
      fail($sformatf("%s: %s ran at the second request, planned session %0d", label,
                     set_string(running), session));
    else note($sformatf("%s: the second request belongs to the %s of %s", label,
                        plan[session].kind.name(), set_string(running)));
    if (e.written != '0)
      fail($sformatf("%s: model: %s would keep first-run results", label, set_string(e.written)));

    supply_tests::check_irq(rise_timeout_irq(rec.req_rise, TIMEOUT), label);
    supply_tests::check_ret_status(e, label);
    if (supply_tests::screens_seen() != 2)
      fail($sformatf("%s: %0d screen requests, the RUN should stop at 2", label,
                     supply_tests::screens_seen()));
    supply_tests::wait_func_ready(label);
    check_kept(ids, before_results, before_images, label);
    func_forget(0, NUM_ALL_ARRAYS - 1);
  endtask

  // The cycle whose ending edge takes the setup phase of a CTRL write with RUN
  static task wait_run_setup(output longint unsigned setup);
    do @(posedge u_h.clk);
    while (!(u_h.apb_req.psel && !u_h.apb_req.penable && u_h.apb_req.pwrite &&
             u_h.apb_req.paddr == {REG_CTRL, 2'b00} && u_h.apb_req.pwdata[CTRL_RUN]));
    setup = u_h.cycle;
  endtask

  // Cycles with an array access at the macros within the next `span` cycles
  static task record_accesses(input longint unsigned span, output longint unsigned cycles[$]);
    realtime last;
    cycles.delete();
    last = cnm_fault_pkg::last_access_time;
    repeat (span) begin
      @(negedge u_h.clk);
      if (cnm_fault_pkg::last_access_time != last) begin
        last = cnm_fault_pkg::last_access_time;
        cycles.push_back(u_h.cycle - 1);
      end
    end
  endtask

  // RUN of two tag arrays at BUDGET 1 with ALGO 5 after a power-on without
  // BIST, and a spurious acknowledge of 3 cycles first at the pin `offset`
  // cycles after the setup cycle of the CTRL write. The session that
  // RET_STATUS names gives no result and no later session runs. With 255
  // the first session had ended and keeps its result.
  static task spurious_between(input int offset);
    int ids[$];
    int written_ids[$];
    int kept_ids[$];
    int named;
    longint unsigned setup;
    longint unsigned pulse;
    longint unsigned cycles[$];
    id_set_t seen;
    ret_error_t e;
    cnm_pm_bfm_pkg::pm_rec_t rec;
    result_t before_results[NUM_ALL_ARRAYS];
    img_entry_t before_images[NUM_ALL_ARRAYS];
    logic [31:0] data;
    string label;

    label = $sformatf("spurious acknowledge at %0d", offset);
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    supply_tests::pm_defaults();
    u_h.power_on(1'b0, "power-on");
    ids = '{FIRST_TAG, SECOND_TAG};
    u_h.check_arrays(ids, {label, ", power-on"});
    u_h.read_entries(ids, before_results, before_images);
    plan_run(FIRST_TAG, SECOND_TAG, 1, '0, '0);

    cnm_fault_pkg::activity_start();
    fork
      supply_tests::run_start(FIRST_TAG, SECOND_TAG, ALG_INIT, 1);
      begin
        wait_run_setup(setup);
        fork
          record_accesses(offset + 600, cycles);
          begin
            pulse = setup + offset;
            do @(posedge u_h.clk); while (u_h.cycle + 2 < pulse);
            u_h.u_pm.spurious_ack(SPURIOUS_CYCLES);
          end
        join
      end
    join
    rec = supply_tests::last_record(cnm_pm_bfm_pkg::HS_SPURIOUS);
    if (rec.ack_rise != pulse)
      fail($sformatf("%s: testbench: the acknowledge rose in cycle %0d, wanted %0d", label,
                     rec.ack_rise, pulse));
    foreach (cycles[i]) begin
      if (i == 0 || cycles[i] != cycles[i-1] + 1)
        note($sformatf("%s: array accesses from setup + %0d", label, cycles[i] - setup));
      if (i + 1 == cycles.size() || cycles[i+1] != cycles[i] + 1)
        note($sformatf("%s: array accesses to setup + %0d", label, cycles[i] - setup));
    end
    supply_tests::wait_status(ST_RUN_DONE, label);
    cnm_fault_pkg::activity_stop($realtime);
    supply_tests::wait_func_ready(label);

    u_h.reg_read(REG_RET_STATUS, data);
    named = int'(data[7:0]);
    if (named == FIRST_TAG) e = run_error(RET_CAUSE_SPURIOUS, FIRST_TAG, SECOND_TAG, 0);
    else if (named == SECOND_TAG) e = run_error(RET_CAUSE_SPURIOUS, FIRST_TAG, SECOND_TAG, 1);
    else e = between_error(RET_CAUSE_SPURIOUS, FIRST_TAG, SECOND_TAG, 1);
    supply_tests::check_irq(pin_irq(rec.ack_rise), label);
    supply_tests::check_ret_status(e, label);

    // no session after the one in progress
    seen = '0;
    foreach (cnm_fault_pkg::activity[i]) seen |= cnm_fault_pkg::activity[i].ids;
    if (named != SECOND_TAG && seen[SECOND_TAG])
      fail($sformatf("%s: array %0d ran after the error", label, SECOND_TAG));

    supply_tests::ids_of(e.written, written_ids);
    supply_tests::ids_of(e.kept, kept_ids);
    note($sformatf("%s: RET_STATUS names %0d, results of %s kept, of %s written", label, named,
                   set_string(e.kept), set_string(e.written)));
    if (written_ids.size() != 0) begin
      u_h.predict_run(written_ids, ALG_INIT);
      u_h.check_arrays(written_ids, label);
    end
    check_kept(kept_ids, before_results, before_images, label);
    func_forget(0, NUM_ALL_ARRAYS - 1);
  endtask

  static task test_spurious_sweep(input int from, input int to);
    for (int offset = from; offset <= to; offset++) spurious_between(offset);
  endtask

  // Sealed retire records of spare row 3 (whole) and of the spare I/O, then
  // a clean MATS+ RUN of the array alone. A retired spare is not bad.
  static task test_retired_spares();
    int ids[$];
    logic [31:0] data;
    string label;
    label = "retired spares";
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    supply_tests::pm_defaults();
    u_h.u_efuse.preset(0, fuse_record(FREC_RETIRE, RETIRED_ID, RETIRED_ROW, 0));
    u_h.u_efuse.preset(1, fuse_record(FREC_RETIRE, RETIRED_ID, 0, 9'h100));
    u_h.power_on(1'b0, "power-on from the retire records");
    if (!img_start[RETIRED_ID].retired[RETIRED_ROW] || !img_start[RETIRED_ID].spio_retired)
      fail("model: the retire records were not loaded");
    ids = '{RETIRED_ID};
    u_h.check_arrays(ids, {label, ", power-on"});

    u_h.predict_run(ids, ALG_MATS_PLUS);
    supply_tests::run_start(RETIRED_ID, RETIRED_ID, ALG_MATS_PLUS, 1);
    supply_tests::wait_status(ST_RUN_DONE, label);
    u_h.reg_read(REG_STATUS, data);
    if (data[ST_RET_ERR] || data[ST_CMD_ERR] || data[ST_UNREPAIRABLE])
      fail($sformatf("%s: STATUS %08h after the RUN", label, data));
    u_h.check_arrays(ids, label);
    u_h.reg_write(REG_SEL, 32'(RETIRED_ID));
    u_h.reg_read(REG_RESULT, data);
    if (data !== 32'h0000_0001)
      fail($sformatf("%s: RESULT %08h, expected 00000001", label, data));
    supply_tests::wait_func_ready(label);
  endtask

  static task run(input string name);
    case (name)
      "field_result_rise_retest": test_keep(133, 133, 1, "rise timeout in the retest");
      "field_result_rise_rerun": test_keep(136, 137, 2, "rise timeout in the rerun");
      "field_result_spurious_between": spurious_between(186);
      "field_result_spurious_sweep_a": test_spurious_sweep(166, 186);
      "field_result_spurious_sweep_b": test_spurious_sweep(187, 206);
      "field_result_retired_spares": test_retired_spares();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

endclass
