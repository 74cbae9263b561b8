// STATUS read over the TAP in every cycle around the end of RUN, RELOAD and FUSE_PROG

class status_tests;

  localparam int unsigned TCK_CLKS = 8;
  localparam realtime CLK_PERIOD = 2.5ns;
  localparam logic [31:0] STICKY_BITS = 32'h0000_7F7C;
  localparam int unsigned POLL_LIMIT = 400;
  localparam int unsigned PROBE_LIMIT = 14;
  localparam int unsigned SHORT_TAG = 133;

  typedef enum int {
    CMD_RUN,
    CMD_RELOAD,
    CMD_FUSE_PROG
  } command_e;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function string command_name(input command_e command);
    case (command)
      CMD_RUN: return "RUN";
      CMD_RELOAD: return "RELOAD";
      default: return "FUSE_PROG";
    endcase
  endfunction

  static function logic [31:0] command_bits(input command_e command);
    case (command)
      CMD_RUN: return 32'h1 << CTRL_RUN;
      CMD_RELOAD: return 32'h1 << CTRL_RELOAD;
      default: return 32'h1 << CTRL_FUSE_PROG;
    endcase
  endfunction

  static function logic [31:0] idle_status();
    return 32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE;
  endfunction

  static function logic [31:0] ended_status(input command_e command);
    if (command == CMD_FUSE_PROG) return idle_status() | 32'h1 << ST_FUSE_DONE;
    return idle_status() | 32'h1 << ST_RUN_DONE;
  endfunction

  // func_ready at the pin, from the posedge of each cycle
  static longint ready_fall;
  static longint ready_rise;
  static int unsigned watch_id = 0;

  static task watch_ready();
    ready_fall = -1;
    ready_rise = -1;
    watch_id++;
    fork
      begin
        int unsigned id;
        id = watch_id;
        while (watch_id == id) begin
          @(posedge u_h.clk);
          if (ready_fall < 0 && u_h.func_ready !== 1'b1) ready_fall = longint'(u_h.cycle);
          else if (ready_fall >= 0 && ready_rise < 0 && u_h.func_ready === 1'b1)
            ready_rise = longint'(u_h.cycle);
        end
      end
    join_none
  endtask

  static task stop_watch();
    watch_id++;
    @(posedge u_h.clk);
  endtask

  // One REGACC scan that is taken at its update. A scan that captured busy
  // was ignored, so it is repeated as it was.
  static task scan(input logic write, input logic [REG_ADDR_W-1:0] addr, input logic [31:0] wdata,
                   output logic [TAP_STATUS_W-1:0] status, output logic [31:0] rdata);
    int unsigned tries;
    tries = 0;
    do begin
      u_h.tap_scan(write, addr, wdata, status, rdata);
      tries++;
    end while (status[TAP_ST_BUSY] === 1'b1 && tries < 50);
    if (status[TAP_ST_BUSY] !== 1'b0) fail($sformatf("TAP access busy after %0d scans", tries));
  endtask

  static function void check_done(input logic [TAP_STATUS_W-1:0] status, input string what);
    if (status !== 3'b001) fail($sformatf("%s: TAP status %03b, expected done", what, status));
  endfunction

  // Results of the last trial. Offsets are in clk cycles from the base: the
  // rise of func_ready after RUN and RELOAD, the CTRL write after FUSE_PROG.
  // A read is placed by the cycle in which its scan returns, which is a
  // fixed number of cycles after its Update-DR.
  static longint issue_cycle;
  static longint base_cycle;
  static longint first_gap;
  static longint poll_period;
  static longint offsets[$];
  static bit running[$];
  static logic [31:0] values[$];
  static int unsigned trials;
  static int unsigned reads_checked;

  // Every read from the write of CTRL on must show the command in progress
  // or ended, and an ended command stays ended
  static function void check_reads(input command_e command, input string label);
    bit ended_seen;
    bit stopped_seen;
    bit in_progress;
    bit ended;
    ended_seen = 1'b0;
    stopped_seen = 1'b0;
    foreach (values[i]) begin
      reads_checked++;
      in_progress = (command == CMD_FUSE_PROG) ? values[i][ST_FUSE_BUSY] : values[i][ST_BUSY];
      ended = (command == CMD_FUSE_PROG) ? values[i][ST_FUSE_DONE] : values[i][ST_RUN_DONE];
      if ($isunknown(values[i])) begin
        fail($sformatf("%s: read %0d at offset %0d returned STATUS %08h", label, i, offsets[i],
                       values[i]));
        continue;
      end
      if (!in_progress && !ended)
        fail($sformatf("%s: read %0d at offset %0d returned STATUS %08h, neither in progress nor ended",
                       label, i, offsets[i], values[i]));
      if (ended_seen && !ended)
        fail($sformatf("%s: read %0d at offset %0d returned STATUS %08h after a read with the done bit",
                       label, i, offsets[i], values[i]));
      if (stopped_seen && in_progress)
        fail($sformatf("%s: read %0d at offset %0d returned STATUS %08h, in progress again", label, i,
                       offsets[i], values[i]));
      if (values[i][ST_CMD_ERR])
        fail($sformatf("%s: read %0d returned STATUS %08h, the command refused", label, i, values[i]));
      ended_seen |= ended;
      stopped_seen |= !in_progress;
    end
    if (values.size() == 0 || values[values.size()-1] !== ended_status(command))
      fail($sformatf("%s: STATUS %08h at the end, expected %08h", label,
                     values.size() ? values[values.size()-1] : 32'hx, ended_status(command)));
  endfunction

  // Clears the sticky bits, writes CTRL and reads STATUS back to back until
  // the command has stopped, the first read coming `delay` clk cycles later
  // than it could. The delay is whole TCK cycles in Run-Test/Idle and a TCK
  // low phase stretched by the remaining clk cycles.
  static task trial(input command_e command, input int unsigned delay, input string label);
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] data;
    longint issued[$];
    int index;
    bit stopped;
    trials++;
    offsets.delete();
    running.delete();
    values.delete();
    watch_ready();

    // Sticky bits cleared, then the command
    scan(1'b1, REG_STATUS, STICKY_BITS, status, data);
    scan(1'b0, REG_STATUS, '0, status, data);
    check_done(status, {label, ": STATUS write"});
    scan(1'b1, REG_CTRL, command_bits(command), status, data);
    check_done(status, {label, ": STATUS read"});
    if (data !== idle_status())
      fail($sformatf("%s: STATUS %08h before the command, expected %08h", label, data,
                     idle_status()));
    issue_cycle = longint'(u_h.cycle);

    // Polls
    if (delay % TCK_CLKS != 0) u_h.u_tap.tck_stretch_low((delay % TCK_CLKS) * CLK_PERIOD);
    if (delay / TCK_CLKS != 0) u_h.tap_idle(delay / TCK_CLKS);
    scan(1'b0, REG_STATUS, '0, status, data);
    check_done(status, {label, ": CTRL write"});
    issued.push_back(longint'(u_h.cycle));
    stopped = 1'b0;
    index = 0;
    while (index < issued.size() && index < POLL_LIMIT) begin
      scan(1'b0, stopped ? REG_ID : REG_STATUS, '0, status, data);
      check_done(status, $sformatf("%s: STATUS read %0d", label, index));
      if (!stopped) issued.push_back(longint'(u_h.cycle));
      values.push_back(data);
      running.push_back((command == CMD_FUSE_PROG) ? data[ST_FUSE_BUSY] : data[ST_BUSY]);
      if (!running[index]) stopped = 1'b1;
      index++;
    end
    stop_watch();
    if (!stopped) fail($sformatf("%s: still in progress after %0d reads", label, POLL_LIMIT));

    // Offsets
    if (command == CMD_FUSE_PROG) begin
      base_cycle = issue_cycle;
      if (ready_fall >= 0) fail($sformatf("%s: func_ready fell during fuse programming", label));
    end else begin
      base_cycle = ready_rise;
      if (ready_fall < 0 || ready_rise < 0)
        fail($sformatf("%s: func_ready did not fall and rise again", label));
    end
    foreach (values[i]) offsets.push_back(issued[i] - base_cycle);
    first_gap = issued[0] - issue_cycle - longint'(delay);
    if (issued.size() > 1) poll_period = issued[1] - issued[0];
    check_reads(command, label);
  endtask

  // Model and checks around one command
  static int unsigned range_id;
  static march_elem_t no_elems[MAX_ELEMS];
  static int unsigned programs_before;

  static task before_command(input command_e command);
    if (command == CMD_RUN) begin
      top_tests::run_first = int'(range_id);
      top_tests::run_last = int'(range_id);
      top_tests::set_session_params(int'(range_id), int'(range_id), 16, ALG_INIT, NUM_BG'(1), 1'b0,
                                    no_elems, 0);
      top_tests::model_run();
      cnm_fault_pkg::activity_start();
    end
    programs_before = u_h.u_efuse.prog_count;
  endtask

  static task after_command(input command_e command, input string label);
    if (command == CMD_RUN) begin
      cnm_fault_pkg::activity_stop($realtime);
      top_tests::check_session_log(label);
    end
    if (u_h.u_efuse.prog_count != programs_before)
      fail($sformatf("%s: %0d fuse bits programmed", label, u_h.u_efuse.prog_count - programs_before));
  endtask

  // Bounds of the end, as offsets: the latest read that showed the command
  // in progress and the earliest that showed it stopped, over all trials
  static longint last_busy;
  static longint first_idle;
  static bit busy_seen;
  static bit covered[longint];
  static logic [31:0] read_at[longint];

  static function void note_trial(input string label);
    foreach (offsets[i]) begin
      covered[offsets[i]] = 1'b1;
      read_at[offsets[i]] = values[i];
      if (running[i]) begin
        if (!busy_seen || offsets[i] > last_busy) last_busy = offsets[i];
        busy_seen = 1'b1;
      end else if (offsets[i] < first_idle) begin
        first_idle = offsets[i];
      end
    end
    if (busy_seen && last_busy >= first_idle)
      fail($sformatf("%s: in progress at offset %0d but stopped at %0d in another trial", label,
                     last_busy, first_idle));
  endfunction

  // Delay that puts a read at the offset, or -1 when no read can be that early
  static function longint delay_for(input longint target, input longint duration);
    longint span;
    span = target + duration - first_gap;
    if (span < 0) return -1;
    return span % poll_period;
  endfunction

  // Finds the first offset at which a read shows the command stopped, one
  // read per trial, then puts a read on every offset from `below` cycles
  // before it to `above` cycles after it
  static task sweep(input command_e command, input int below, input int above, input string label);
    longint duration;
    longint target;
    longint step;
    longint delay;
    longint boundary;
    longint first_target;
    int unsigned probes;
    int unsigned start_trials;
    longint start_cycle;
    string name;
    name = $sformatf("%s %s", label, command_name(command));
    covered.delete();
    read_at.delete();
    busy_seen = 1'b0;
    first_idle = 64'sh7FFF_FFFF_FFFF;
    start_trials = trials;
    start_cycle = longint'(u_h.cycle);

    // Trial without delay
    before_command(command);
    trial(command, 0, $sformatf("%s, delay 0", name));
    after_command(command, name);
    note_trial(name);
    duration = base_cycle - issue_cycle;
    if (!busy_seen) begin
      fail($sformatf("%s: the first read, %0d cycles after the CTRL write, already shows the end",
                     name, first_gap + duration));
      return;
    end

    // The write of CTRL lowers func_ready after the same crossing as a read,
    // so the end is looked for first where the fall puts it. FUSE_PROG leaves
    // no mark at the pins and is halved.
    if (command == CMD_FUSE_PROG) target = (last_busy + first_idle) / 2;
    else target = issue_cycle - ready_fall;
    if (target <= last_busy || target >= first_idle) target = (last_busy + first_idle) / 2;
    first_target = target;
    step = 1;
    probes = 0;
    while (first_idle - last_busy > 1 && probes < PROBE_LIMIT) begin
      delay = delay_for(target, duration);
      if (delay < 0) begin
        fail($sformatf("%s: no read can reach offset %0d", name, target));
        return;
      end
      before_command(command);
      trial(command, int'(delay), $sformatf("%s, delay %0d", name, delay));
      after_command(command, name);
      note_trial(name);
      probes++;
      if (first_idle - last_busy <= 1) break;
      if (command == CMD_FUSE_PROG) target = (last_busy + first_idle) / 2;
      else if (target >= first_idle) target = first_idle - step;
      else target = last_busy + step;
      if (target <= last_busy || target >= first_idle) target = (last_busy + first_idle) / 2;
      step *= 2;
    end
    if (first_idle - last_busy != 1) begin
      fail($sformatf("%s: end not found in %0d trials, between offsets %0d and %0d", name, probes,
                     last_busy, first_idle));
      return;
    end
    boundary = first_idle;

    // A read on every offset of the window
    for (int m = -below; m <= above; m++) begin
      probes = 0;
      while (!covered.exists(boundary + m) && probes < 3) begin
        delay = delay_for(boundary + m, duration);
        if (delay < 0) break;
        before_command(command);
        trial(command, int'(delay), $sformatf("%s, delay %0d", name, delay));
        after_command(command, name);
        note_trial(name);
        probes++;
      end
      if (!covered.exists(boundary + m))
        fail($sformatf("%s: no read landed on offset %0d", name, boundary + m));
    end
    $display("%s: stopped from offset %0d (first looked for at %0d), read there %08h, offsets %0d to %0d read in %0d trials of about %0d cycles to the end, %0d cycles in all",
             name, boundary, first_target, read_at[boundary], boundary - below, boundary + above,
             trials - start_trials, duration + (command == CMD_FUSE_PROG ? first_idle : 0),
             longint'(u_h.cycle) - start_cycle);
  endtask

  // Power-on without BIST, RANGE one array, ALGO 5, then the three sweeps
  static task sweep_array(input int unsigned id, input int below, input int above, input bit all);
    logic [31:0] data;
    logic [31:0] records[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    int ids[$];
    int count;
    string label;
    label = $sformatf("array %0d", id);
    range_id = id;
    top_tests::reg_write(REG_RANGE, 32'(id << RANGE_LAST_LSB | id << RANGE_FIRST_LSB));
    top_tests::reg_write(REG_ALGO, 32'(ALG_INIT));

    sweep(CMD_RUN, below, above, label);
    top_tests::check_arrays(int'(id), int'(id), {label, " after RUN"});
    if (!all) return;

    sweep(CMD_RELOAD, below, above, label);
    top_tests::check_arrays(int'(id), int'(id), {label, " after RELOAD"});

    ids = '{int'(id)};
    top_tests::read_array_list(ids, results, images);
    count = program_records(images, records);
    program_map_records(img_map, records, count);
    if (count != 0) fail($sformatf("%s: the model expects %0d fuse records", label, count));
    sweep(CMD_FUSE_PROG, below, above, label);
    top_tests::reg_read(REG_FUSE, data);
    if (data !== 32'(fuse_bad << 8 | fuse_used))
      fail($sformatf("%s: FUSE %08h after FUSE_PROG, expected used %0d bad %0d", label, data,
                     fuse_used, fuse_bad));
  endtask

  static task test_end(input bit short_form);
    int unsigned seed;
    int unsigned ids[$];
    longint start_cycle;
    foreach (no_elems[e]) no_elems[e] = '0;
    trials = 0;
    reads_checked = 0;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    top_tests::power_on(1'b0, "power-on without BIST");
    start_cycle = longint'(u_h.cycle);
    if (short_form) begin
      sweep_array(SHORT_TAG, 1, 1, 1'b1);
    end else begin
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      void'($urandom(seed));
      ids = '{TAG_ID_BASE + $urandom_range(NUM_TAG_ARRAYS - 1), $urandom_range(NUM_DAT_ARRAYS - 1),
              SF_ID_BASE + $urandom_range(NUM_SF_ARRAYS - 1)};
      foreach (ids[i]) sweep_array(ids[i], 3, 3, i == 0);
    end
    $display("%0d trials, %0d STATUS reads checked, %0d cycles after the power-on", trials,
             reads_checked, longint'(u_h.cycle) - start_cycle);
  endtask

  static task run(input string name);
    release_tests::begin_test();
    case (name)
      "status_end_short": test_end(1'b1);
      "status_end_sweep", "status_end_sweep_seed2": test_end(1'b0);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

endclass
