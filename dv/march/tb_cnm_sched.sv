// Scheduler unit test with behavioural March, lane, analysis, fuse and chain responders
module tb_cnm_sched;
  import cnm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int N_ARRAYS = 180;
  localparam int LAST_ARRAY = N_ARRAYS - 1;
  localparam int N_TYPES = 4;

  // Observed session, spare allocation or chain load
  typedef struct {
    bit chain;
    bit alloc;
    bit [N_ARRAYS-1:0] ids;
    int count;
    bit with_ra;
    bit second;
    bit rerun_final;
    arr_type_e kind;
    march_alg_e alg;
    bit row_fast;
    bit [NUM_BG-1:0] bg;
    bit [NUM_LANES-1:0] retest;
    bit [NUM_LANES-1:0] ovf;
  } sess_t;

  logic clk;
  logic rst_n;
  logic bist_on_reset;
  logic [5:0] budget;
  march_alg_e cfg_alg;
  logic cfg_row_fast;
  logic [NUM_BG-1:0] cfg_bg_mask;
  logic [ARRAY_ID_W-1:0] range_first;
  logic [ARRAY_ID_W-1:0] range_last;
  logic cmd_run;
  logic cmd_reload;
  logic fuse_busy;
  logic func_en;
  act_cmd_t act;
  arr_type_e sess_type;
  logic march_start;
  march_alg_e march_alg;
  logic march_row_fast;
  logic [NUM_BG-1:0] march_bg_mask;
  logic march_busy;
  logic march_done;
  logic lanes_idle;
  logic [NUM_LANES-1:0] lanes_overflow;
  logic run_start;
  logic run_second;
  logic ra_ready;
  logic run_end;
  logic ra_done;
  logic [NUM_LANES-1:0] ra_retest;
  logic rerun_final;
  logic alloc_start;
  logic alloc_done;
  logic img_clear;
  logic img_clear_done;
  logic res_clear;
  logic res_clear_done;
  logic fuse_load;
  logic fuse_load_done;
  logic chain_load;
  logic chain_done;
  logic chain_err;
  logic busy;
  logic poweron_done;
  logic [31:0] poweron_cycles;
  logic run_done;
  logic cmd_err;
  logic onl_stop;
  logic onl_hold;
  logic onl_idle;
  logic sched_reload;
  logic lbist_on_reset;
  logic cmd_lbist;
  logic lbist_cfg_ok;
  logic lbist_accept;
  logic lbist_poweron;
  logic lbist_start;
  logic lbist_done;
  logic lbist_quiet;

  // Screening settings and copies, handshake errors and the hold
  march_elem_t [MAX_ELEMS-1:0] cfg_elems;
  logic [4:0] cfg_num_elems;
  ret_pause_t cfg_ret_pause;
  logic [RET_LEVEL_W-1:0] cfg_ret_level;
  logic [RET_TIMEOUT_W-1:0] cfg_ret_timeout;
  ret_pause_t run_ret_pause;
  logic [RET_LEVEL_W-1:0] run_ret_level;
  logic [RET_TIMEOUT_W-1:0] run_ret_timeout;
  logic screen_run;
  logic not_nominal;
  logic ret_err;
  logic [ARRAY_ID_W-1:0] ret_id;
  logic march_abort;
  logic session_drop;
  logic hold_req;
  logic hold_ack;
  logic hold_ready;
  logic func_mode;

  cnm_sched dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_bist_on_reset  (bist_on_reset),
    .i_lbist_on_reset (lbist_on_reset),
    .i_budget         (budget),
    .i_alg            (cfg_alg),
    .i_row_fast       (cfg_row_fast),
    .i_bg_mask        (cfg_bg_mask),
    .i_range_first    (range_first),
    .i_range_last     (range_last),
    .i_cmd_run        (cmd_run),
    .i_cmd_reload     (cmd_reload),
    .i_cmd_lbist      (cmd_lbist),
    .i_fuse_busy      (fuse_busy),
    .o_func_en        (func_en),
    .o_func_mode      (func_mode),
    .o_onl_stop       (onl_stop),
    .o_onl_hold       (onl_hold),
    .i_onl_idle       (onl_idle),
    .o_reload         (sched_reload),
    .o_act            (act),
    .o_type           (sess_type),
    .o_march_start    (march_start),
    .o_march_alg      (march_alg),
    .o_march_row_fast (march_row_fast),
    .o_march_bg_mask  (march_bg_mask),
    .i_march_busy     (march_busy),
    .i_march_done     (march_done),
    .i_lanes_idle     (lanes_idle),
    .i_lanes_overflow (lanes_overflow),
    .o_run_start      (run_start),
    .o_run_second     (run_second),
    .i_ra_ready       (ra_ready),
    .o_run_end        (run_end),
    .i_ra_done        (ra_done),
    .i_ra_retest      (ra_retest),
    .o_rerun_final    (rerun_final),
    .o_alloc_start    (alloc_start),
    .i_alloc_done     (alloc_done),
    .o_img_clear      (img_clear),
    .i_img_clear_done (img_clear_done),
    .o_res_clear      (res_clear),
    .i_res_clear_done (res_clear_done),
    .o_fuse_load      (fuse_load),
    .i_fuse_load_done (fuse_load_done),
    .o_chain_load     (chain_load),
    .i_chain_done     (chain_done),
    .i_chain_err      (chain_err),
    .i_lbist_cfg_ok   (lbist_cfg_ok),
    .o_lbist_accept   (lbist_accept),
    .o_lbist_poweron  (lbist_poweron),
    .o_lbist_start    (lbist_start),
    .i_lbist_done     (lbist_done),
    .o_lbist_quiet    (lbist_quiet),
    .o_busy           (busy),
    .o_poweron_done   (poweron_done),
    .o_poweron_cycles (poweron_cycles),
    .o_run_done       (run_done),
    .o_cmd_err        (cmd_err),
    .i_elems          (cfg_elems),
    .i_num_elems      (cfg_num_elems),
    .i_ret_pause      (cfg_ret_pause),
    .i_ret_level      (cfg_ret_level),
    .i_ret_timeout    (cfg_ret_timeout),
    .o_ret_pause      (run_ret_pause),
    .o_ret_level      (run_ret_level),
    .o_ret_timeout    (run_ret_timeout),
    .o_screen_run     (screen_run),
    .i_not_nominal    (not_nominal),
    .i_ret_err        (ret_err),
    .o_ret_id         (ret_id),
    .o_march_abort    (march_abort),
    .o_session_drop   (session_drop),
    .i_hold_req       (hold_req),
    .i_hold_ack       (hold_ack),
    .o_hold_ready     (hold_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  string test_name = "tb_cnm_sched";
  longint cycles = 0;
  int sessions_seen = 0;

  // Responder knobs
  bit realistic = 0;  // March and chain durations of the real units
  int p_retest = 30;  // percent per active lane and first run
  int p_ovf = 8;  // percent per active lane and run
  bit chain_fail = 0;
  bit [N_ARRAYS-1:0] forced_ovf = '0;  // these overflow in sessions of forced_min or more
  int forced_min = 3;
  bit [N_ARRAYS-1:0] forced_rt = '0;  // these always ask for a retest
  int fuse_cycles = 0;  // fuse load duration, when set

  task automatic fail(input string msg);
    errors++;
    if (errors <= 12) $display("ERROR: cycle %0d: %s", cycles, msg);
  endtask

  function automatic arr_type_e type_of(input int id);
    return (id < 128) ? ARR_DAT : (id < 160) ? ARR_TAG : (id < 176) ? ARR_SF : ARR_SPARE;
  endfunction

  function automatic int alg_len(input march_alg_e a);
    case (a)
      ALG_MATS_PLUS: return 5;
      ALG_MARCH_X: return 6;
      ALG_MARCH_CM: return 10;
      ALG_MARCH_B: return 17;
      default: return 1;
    endcase
  endfunction

  function automatic sess_t empty_sess();
    sess_t s;
    s.chain = 0;
    s.alloc = 0;
    s.ids = '0;
    s.count = 0;
    s.with_ra = 0;
    s.second = 0;
    s.rerun_final = 0;
    s.kind = ARR_DAT;
    s.alg = ALG_MATS_PLUS;
    s.row_fast = 0;
    s.bg = '0;
    s.retest = '0;
    s.ovf = '0;
    return s;
  endfunction

  // Lane map and session order, written from the specification. Slot k of
  // bank b is lane b*4 + k. Data position p is bank (p mod 32)/4 and way
  // 4*(p/32) + p mod 4, spare, tag and snoop-filter positions follow id
  // order. Spare p is on lane 8p. Types are walked data, spare, tag, snoop
  // filter.
  function automatic int type_index(input int id);
    return (id < 128) ? 0 : (id < 160) ? 2 : (id < 176) ? 3 : 1;
  endfunction

  function automatic int type_count(input int t);
    return (t == 0) ? 128 : (t == 1) ? 4 : (t == 2) ? 32 : 16;
  endfunction

  function automatic int lane_of(input int id);
    if (id < 128) return 4 * (id / 16) + (id % 16) % 4;
    if (id < 160) return 4 * ((id - 128) / 4) + (id - 128) % 4;
    if (id < 176) return 4 * ((id - 160) / 2) + (id - 160) % 2;
    return 8 * (id - 176);
  endfunction

  function automatic int position_of(input int id);
    if (id < 128) return 32 * ((id % 16) / 4) + 4 * (id / 16) + id % 4;
    if (id < 160) return id - 128;
    if (id < 176) return id - 160;
    return id - 176;
  endfunction

  int array_at[N_TYPES][128];

  initial begin
    for (int id = 0; id < N_ARRAYS; id++) array_at[type_index(id)][position_of(id)] = id;
  end

  // Active lanes as the collars and the analysis would see them
  bit [NUM_LANES-1:0] act_lanes;
  int act_ids[NUM_LANES];
  always @(posedge clk) begin
    if (!rst_n || act.clear) act_lanes <= '0;
    else if (act.valid) begin
      act_lanes[lane_of(int'(act.id))] <= 1'b1;
      act_ids[lane_of(int'(act.id))] <= int'(act.id);
    end
  end

  // March engine and fail lanes
  int march_cnt;
  int idle_cnt;
  always @(posedge clk) begin
    if (!rst_n) begin
      march_busy <= 1'b0;
      march_done <= 1'b0;
      lanes_idle <= 1'b1;
      march_cnt <= 0;
      idle_cnt <= 0;
    end else begin
      march_done <= 1'b0;
      if (march_start) begin
        int n;
        n = (sess_type == ARR_DAT || sess_type == ARR_SPARE) ? 516 : 132;
        march_busy <= 1'b1;
        lanes_idle <= 1'b0;
        march_cnt <= realistic ? alg_len(march_alg) * n + 1 : $urandom_range(1, 40);
      end else if (march_busy && march_abort) begin
        march_busy <= 1'b0;
        idle_cnt <= $urandom_range(0, LANE_LATENCY + 2);
      end else if (march_busy) begin
        march_cnt <= march_cnt - 1;
        if (march_cnt == 1) begin
          march_busy <= 1'b0;
          march_done <= 1'b1;
          idle_cnt <= realistic ? LANE_LATENCY + 2 : $urandom_range(0, 20);
        end
      end else if (!lanes_idle) begin
        if (idle_cnt == 0) lanes_idle <= 1'b1;
        else idle_cnt <= idle_cnt - 1;
      end
    end
  end

  // Redundancy analysis
  int ready_cnt;
  int ra_cnt;
  bit ra_pending;
  always @(posedge clk) begin
    if (!rst_n) begin
      ra_ready <= 1'b0;
      ra_done <= 1'b0;
      ra_retest <= '0;
      lanes_overflow <= '0;
      ready_cnt <= 0;
      ra_cnt <= 0;
      ra_pending <= 0;
    end else begin
      ra_done <= 1'b0;
      ra_retest <= NUM_LANES'($urandom());
      if (run_start) begin
        bit [NUM_LANES-1:0] o;
        ra_ready <= 1'b0;
        ready_cnt <= realistic ? 2 * $countones(act_lanes) + 4 : $urandom_range(1, 30);
        for (int l = 0; l < NUM_LANES; l++) begin
          o[l] = act_lanes[l] && ($urandom_range(99) < p_ovf);
          if (act_lanes[l] && forced_ovf[act_ids[l]] && $countones(act_lanes) >= forced_min) o[l] = 1'b1;
        end
        // Noise on inactive lanes, which the scheduler must ignore
        if ($urandom_range(3) == 0) o = o | (NUM_LANES'($urandom()) & ~act_lanes);
        lanes_overflow <= o;
      end else if (!ra_ready && ready_cnt > 0) begin
        ready_cnt <= ready_cnt - 1;
        if (ready_cnt == 1) ra_ready <= 1'b1;
      end
      if (run_end) begin
        ra_pending <= 1;
        ra_cnt <= realistic ? 3 * $countones(act_lanes) + 10 : $urandom_range(1, 30);
      end else if (ra_pending) begin
        ra_cnt <= ra_cnt - 1;
        if (ra_cnt == 1) begin
          bit [NUM_LANES-1:0] r;
          for (int l = 0; l < NUM_LANES; l++) begin
            r[l] = act_lanes[l] && ($urandom_range(99) < p_retest || forced_rt[act_ids[l]]);
          end
          if ($urandom_range(3) == 0) r = r | (NUM_LANES'($urandom()) & ~act_lanes);
          ra_pending <= 0;
          ra_done <= 1'b1;
          ra_retest <= r;
        end
      end
    end
  end

  // Result file, repair image, fuses and chain
  int img_cnt;
  int res_cnt;
  int fuse_cnt;
  int chain_cnt;
  int alloc_cnt;
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_done <= 1'b0;
      alloc_cnt <= 0;
      img_clear_done <= 1'b0;
      res_clear_done <= 1'b0;
      fuse_load_done <= 1'b0;
      chain_done <= 1'b0;
      chain_err <= 1'b0;
      img_cnt <= 0;
      res_cnt <= 0;
      fuse_cnt <= 0;
      chain_cnt <= 0;
    end else begin
      img_clear_done <= 1'b0;
      res_clear_done <= 1'b0;
      fuse_load_done <= 1'b0;
      chain_done <= 1'b0;
      chain_err <= 1'b0;
      alloc_done <= 1'b0;
      if (alloc_start) alloc_cnt <= realistic ? 4 * 16 : $urandom_range(1, 50);
      else if (alloc_cnt > 0) begin
        alloc_cnt <= alloc_cnt - 1;
        if (alloc_cnt == 1) alloc_done <= 1'b1;
      end
      if (img_clear) img_cnt <= realistic ? NUM_IMG_WORDS : $urandom_range(1, 60);
      else if (img_cnt > 0) begin
        img_cnt <= img_cnt - 1;
        if (img_cnt == 1) img_clear_done <= 1'b1;
      end
      if (res_clear) res_cnt <= realistic ? N_ARRAYS : $urandom_range(1, 60);
      else if (res_cnt > 0) begin
        res_cnt <= res_cnt - 1;
        if (res_cnt == 1) res_clear_done <= 1'b1;
      end
      if (fuse_load) begin
        if (fuse_cycles != 0) fuse_cnt <= fuse_cycles;
        else fuse_cnt <= realistic ? 128 * 4 + N_ARRAYS : $urandom_range(1, 200);
      end else if (fuse_cnt > 0) begin
        fuse_cnt <= fuse_cnt - 1;
        if (fuse_cnt == 1) fuse_load_done <= 1'b1;
      end
      if (chain_load) chain_cnt <= realistic ? 2 * CHAIN_LEN + 8 : $urandom_range(1, 80);
      else if (chain_cnt > 0) begin
        chain_cnt <= chain_cnt - 1;
        if (chain_cnt == 1) begin
          chain_done <= 1'b1;
          chain_err <= chain_fail;
        end
      end
    end
  end

  // Monitor: protocol order and session records
  sess_t events[$];
  sess_t cur;
  bit open;
  bit ids_started;
  bit run_started;
  bit ready_seen;
  bit march_started;
  bit march_finished;
  bit run_ended;
  bit clears_done_img;
  bit clears_done_res;
  bit fuse_loaded;
  bit fuse_requested;
  bit clear_requested;
  bit poweron_flow;
  longint func_en_rise_count;
  bit func_en_risen;
  int cmd_err_count;
  int run_done_count;
  bit dropped;
  bit stop_expected;
  int dropped_sessions;

  task automatic monitor_reset();
    events.delete();
    open = 0;
    ids_started = 0;
    run_started = 0;
    ready_seen = 0;
    march_started = 0;
    march_finished = 0;
    run_ended = 0;
    clears_done_img = 0;
    clears_done_res = 0;
    fuse_loaded = 0;
    fuse_requested = 0;
    clear_requested = 0;
    cmd_err_count = 0;
    run_done_count = 0;
    dropped = 0;
    stop_expected = 0;
  endtask

  // Power-on count: cycles with rst_n high up to the one in which func_en rises
  always @(posedge clk) begin
    if (!rst_n) begin
      func_en_risen <= 0;
      func_en_rise_count <= 0;
    end else if (!func_en_risen) begin
      if (func_en) func_en_risen <= 1;
      else func_en_rise_count <= func_en_rise_count + 1;
    end
  end

  // Logic BIST controller stand-in. o_done comes lbist_len cycles after
  // cycle 0, in the last cycle of the controller reset pulse (R x T_run +
  // RST_LEN). Cycle numbers here count falling edges.
  int lbist_len = 40;
  bit lbist_running;
  longint lb_cycle = 0;
  longint lb_start_cycle = -1;
  longint lb_done_cycle = -1;
  longint lb_accept_cycle = -1;
  longint lb_first_clear = -1;
  longint lb_img_clear_cycle = -1;
  longint lb_fuse_done_cycle = -1;
  int lbist_accepts = 0;
  int lbist_poweron_accepts = 0;
  int lbist_starts = 0;
  int lbist_dones = 0;
  int lbist_quiet_cycles = 0;

  initial begin
    lbist_done = 1'b0;
    lbist_cfg_ok = 1'b1;
    lbist_on_reset = 1'b0;
    cmd_lbist = 1'b0;
  end

  // Acceptance is combinational, so it is counted on the rising edge
  always @(posedge clk) begin
    if (rst_n && lbist_accept) begin
      lbist_accepts++;
      lb_accept_cycle = lb_cycle;
      if (lbist_poweron) begin
        lbist_poweron_accepts++;
        if (!fuse_loaded) fail("power-on logic BIST session before the fuse load ended");
      end else begin
        if (!cmd_lbist || cmd_run || cmd_reload || fuse_busy || !lbist_cfg_ok || busy) begin
          fail("logic BIST session accepted against the command rules");
        end
        if (!onl_hold) fail("online engine not held in the acceptance cycle");
      end
    end
  end

  always @(negedge clk) begin
    bit quiet_expected;
    lb_cycle++;
    lbist_done = 1'b0;
    if (!rst_n) begin
      lbist_running = 0;
      lb_done_cycle = -1;
      lb_first_clear = -1;
      lb_img_clear_cycle = -1;
      lb_fuse_done_cycle = -1;
    end else begin
      if (img_clear && lb_img_clear_cycle < 0) lb_img_clear_cycle = lb_cycle;
      if (fuse_load_done) lb_fuse_done_cycle = lb_cycle;
      if (act.clear && lb_first_clear < 0) lb_first_clear = lb_cycle;
      if (lbist_start) begin
        if (lbist_running) fail("logic BIST start during a session");
        if (func_en || !busy) fail("logic BIST start with the ports up or BUSY low");
        lbist_running = 1;
        lb_start_cycle = lb_cycle;
        lbist_starts++;
      end
      if (lbist_running && lb_cycle == lb_start_cycle + lbist_len) begin
        lbist_done = 1'b1;
        lbist_running = 0;
        lb_done_cycle = lb_cycle;
        lbist_dones++;
      end
      if (lbist_running && (act.valid || act.clear || march_start || run_start || run_end ||
                            chain_load || fuse_load || img_clear || res_clear || func_en)) begin
        fail("offline step or ports up during a logic BIST session");
      end
      if (act.clear && poweron_flow && lbist_on_reset && lb_done_cycle < 0) begin
        fail("session before the power-on logic BIST session ended");
      end

      // Quiet from cycle 0 to the cycle in which the results are set
      quiet_expected = lbist_running || (lb_done_cycle >= 0 && lb_cycle <= lb_done_cycle + 1);
      if (lbist_quiet != quiet_expected) begin
        fail($sformatf("logic BIST quiet %0d, expected %0d", lbist_quiet, quiet_expected));
      end
      if (lbist_quiet) lbist_quiet_cycles++;
    end
  end

  always @(negedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
    if (rst_n) begin
      if (cmd_err) cmd_err_count++;
      if (run_done) run_done_count++;

      // Power-on order
      if (img_clear || res_clear) begin
        if (!(img_clear && res_clear)) fail("result file and image clears not issued together");
        clear_requested = 1;
      end
      if (img_clear_done) clears_done_img = 1;
      if (res_clear_done) clears_done_res = 1;
      if (fuse_load) begin
        if (!(clears_done_img && clears_done_res)) fail("fuse load before the clears completed");
        fuse_requested = 1;
      end
      if (fuse_load_done) fuse_loaded = 1;

      if ((act.valid || act.clear || march_start || chain_load) && func_en) begin
        fail("offline activity with func_en high");
      end

      // Session steps
      if (act.clear) begin
        if (open) fail("activation clear inside an open session");
        if (poweron_flow && bist_on_reset && !fuse_loaded) fail("session before the fuse load with BIST");
        if (!clear_requested) fail("session before the clears were requested");
        open = 1;
        dropped = 0;
        ids_started = 0;
        run_started = 0;
        ready_seen = 0;
        march_started = 0;
        march_finished = 0;
        run_ended = 0;
        cur = empty_sess();
        cur.kind = sess_type;
      end
      if (act.valid) begin
        if (!open || run_started || march_started) fail("activation id outside the activation step");
        if (act.id >= N_ARRAYS) fail($sformatf("activation of id %0d", act.id));
        else begin
          if (cur.ids[act.id]) fail($sformatf("id %0d activated twice", act.id));
          cur.ids[act.id] = 1;
          cur.count++;
          if (type_of(act.id) != sess_type) fail($sformatf("id %0d in a session of type %0d", act.id, sess_type));
        end
        ids_started = 1;
      end
      if (run_start) begin
        if (!open || !ids_started || run_started || march_started) fail("run start out of order");
        run_started = 1;
        cur.with_ra = 1;
        cur.second = run_second;
        cur.rerun_final = rerun_final;
      end
      if (ra_ready && run_started && !march_started) ready_seen = 1;
      if (march_start) begin
        if (!open || !ids_started || march_started) fail("march start out of order");
        if (run_started && !ready_seen) fail("march start before the analysis was ready");
        march_started = 1;
        cur.alg = march_alg;
        cur.row_fast = march_row_fast;
        cur.bg = march_bg_mask;
        if (sess_type != cur.kind) fail("session type changed");
      end
      if (session_drop) begin
        if (!open || !run_started || !stop_expected) fail("session dropped outside a stopped run");
        dropped = 1;
      end
      if (march_done) begin
        if (dropped) fail("March run of a dropped session ended");
        march_finished = 1;
        if (!cur.with_ra) begin
          sessions_seen++;
          events.push_back(cur);
          open = 0;
        end
      end
      if (run_end) begin
        if ((!march_finished && !dropped) || !lanes_idle || march_busy || run_ended) begin
          fail("run end out of order");
        end
        run_ended = 1;
        if (run_second != cur.second) fail("run_second changed during the run");
      end
      if (ra_done && open && run_ended && dropped) begin
        dropped_sessions++;
        open = 0;
      end else if (ra_done && open && run_ended) begin
        cur.retest = ra_retest;
        cur.ovf = lanes_overflow;
        sessions_seen++;
        events.push_back(cur);
        open = 0;
      end
      if (run_started && !run_ended && rerun_final != cur.rerun_final) begin
        fail("rerun_final changed during the run");
      end
      // A session cut by a handshake error before its run started ends here
      if ((alloc_start || chain_load) && open && !run_started && stop_expected) open = 0;
      if (alloc_start) begin
        sess_t c;
        if (open) fail("spare allocation inside a session");
        if (!fuse_loaded) fail("spare allocation before the fuse load");
        c = empty_sess();
        c.alloc = 1;
        events.push_back(c);
      end
      if (chain_load) begin
        sess_t c;
        if (open) fail("chain load inside a session");
        if (!fuse_loaded) fail("chain load before the fuse load");
        c = empty_sess();
        c.chain = 1;
        events.push_back(c);
      end
    end
  end

  function automatic bit [N_ARRAYS-1:0] lanes_to_ids(input sess_t s, input bit [NUM_LANES-1:0] lanes);
    bit [N_ARRAYS-1:0] r;
    r = '0;
    for (int id = 0; id < N_ARRAYS; id++) if (s.ids[id] && lanes[lane_of(id)]) r[id] = 1;
    return r;
  endfunction

  function automatic string idlist(input bit [N_ARRAYS-1:0] ids);
    string s;
    s = "";
    for (int i = 0; i < N_ARRAYS; i++) if (ids[i]) s = {s, $sformatf("%0d ", i)};
    return s;
  endfunction

  function automatic bit [N_ARRAYS-1:0] id_set(input int ids[$]);
    bit [N_ARRAYS-1:0] r;
    r = '0;
    foreach (ids[i]) r[ids[i]] = 1;
    return r;
  endfunction

  function automatic bit in_range(input int id, input int first, input int last);
    return id >= first && id <= last;
  endfunction

  int stat_retests;
  int stat_reruns;
  longint first_clear_delay = -1;
  int cross_window_pairs = 0;
  int lane_checks = 0;

  // Sessions of the last flow, in order, for directed checks
  bit [N_ARRAYS-1:0] first_runs[$];
  bit [N_ARRAYS-1:0] retests[$];
  bit [N_ARRAYS-1:0] reruns[$];

  // Screening monitors: March starts and port enables off the nominal supply,
  // array work or ports up while the hold is ready, and step counts
  bit nn_prev = 0;
  int starts_off_nominal = 0;
  int ports_off_nominal = 0;
  int hold_work = 0;
  int n_march_start = 0;
  int n_run_start = 0;
  int n_act_clear = 0;
  int n_alloc = 0;
  int n_chain = 0;
  int n_run_done = 0;
  int n_drop_cycles = 0;
  int n_abort_cycles = 0;
  int first_act_id = -1;
  int onl_en_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      nn_prev <= 0;
    end else begin
      nn_prev <= not_nominal;
      if (march_start && nn_prev) starts_off_nominal++;
      if (func_en && (not_nominal || hold_ack)) ports_off_nominal++;
      // The ports may come back in the cycle in which the acknowledge has fallen
      if (hold_ready && ((func_en && (hold_req || hold_ack)) || march_busy || march_start || run_start ||
                         act.valid)) begin
        hold_work++;
      end
      if (march_start) n_march_start++;
      if (run_start) n_run_start++;
      if (act.clear) begin
        n_act_clear++;
        first_act_id <= -1;
      end else if (act.valid && first_act_id < 0) begin
        first_act_id <= int'(act.id);
      end
      if (alloc_start) n_alloc++;
      if (chain_load) n_chain++;
      if (run_done) n_run_done++;
      if (session_drop) n_drop_cycles++;
      if (march_abort) n_abort_cycles++;
      // The ports are never up without the online engine's enable
      if (func_en && !func_mode) onl_en_errors++;
    end
  end

  // Power controller stand-in for the hold: it acknowledges a few cycles
  // after the hold is ready and drops the acknowledge a few cycles after the
  // request falls
  bit pm_auto = 1;
  int pm_wait = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      hold_ack = 1'b0;
      pm_wait = 0;
    end else if (pm_auto) begin
      if (!hold_ack && hold_req && hold_ready) begin
        pm_wait++;
        if (pm_wait >= 3) begin
          hold_ack = 1'b1;
          pm_wait = 0;
        end
      end else if (hold_ack && !hold_req) begin
        pm_wait++;
        if (pm_wait >= 4) begin
          hold_ack = 1'b0;
          pm_wait = 0;
        end
      end else begin
        pm_wait = 0;
      end
    end
  end

  // Test steps are static methods of a class, so that Verilator builds each
  // body once instead of inlining it at every call
  class sched_steps;

    // Reference of one flow, consuming the observed sessions in order
    static task next_event(output sess_t s);
      int waited;
      waited = 0;
      while (events.size() == 0) begin
        @(negedge clk);
        waited++;
        if (waited > 1_000_000) begin
          fail("no session or chain load arrived");
          s = empty_sess();
          s.chain = 1;
          return;
        end
      end
      s = events.pop_front();
    endtask

    static task check_cfg(input sess_t s, input march_alg_e a, input bit rf, input bit [NUM_BG-1:0] bg,
                          input bit with_ra, input string ctx);
      if (s.chain || s.alloc) begin
        fail({ctx, ": chain load or spare allocation instead of a session"});
        return;
      end
      if (s.alg != a || s.row_fast != rf || s.bg != bg) begin
        fail($sformatf("%s: config alg %0d rf %0d bg %h, expected %0d %0d %h", ctx, s.alg, s.row_fast,
                       s.bg, a, rf, bg));
      end
      if (s.with_ra != with_ra) fail($sformatf("%s: with_ra %0d", ctx, s.with_ra));
    endtask

    static task check_lanes(input sess_t s, input int bud, input string ctx);
      bit [NUM_LANES-1:0] used;
      used = '0;
      for (int id = 0; id < N_ARRAYS; id++) begin
        if (!s.ids[id]) continue;
        if (used[lane_of(id)]) fail($sformatf("%s: two arrays on lane %0d in %s", ctx, lane_of(id), idlist(s.ids)));
        used[lane_of(id)] = 1;
      end
      if (s.count > bud) fail($sformatf("%s: %0d arrays at budget %0d", ctx, s.count, bud));
      lane_checks++;
    endtask

    // One expected session and, with the analysis, its retest. Returns the
    // arrays that overflowed in either run.
    static task expect_session(input bit [N_ARRAYS-1:0] want, input int bud, input bit with_ra,
                               input march_alg_e a, input bit rf, input bit [NUM_BG-1:0] bg,
                               input string ctx, output bit [N_ARRAYS-1:0] ovf, input bit rerun = 0);
      sess_t s;
      sess_t r;
      bit [N_ARRAYS-1:0] rt;
      bit final_ovf;
      ovf = '0;
      next_event(s);
      check_cfg(s, a, rf, bg, with_ra, ctx);
      if (s.chain || s.alloc) return;
      if (s.ids != want) fail($sformatf("%s: ids %s expected %s", ctx, idlist(s.ids), idlist(want)));
      if (s.second) fail({ctx, ": first run marked second"});
      check_lanes(s, bud, ctx);
      if (!with_ra) return;

      // An overflow is final only in a rerun of one array
      final_ovf = rerun && $countones(want) == 1;
      if (s.rerun_final != final_ovf) fail($sformatf("%s: rerun_final %0d", ctx, s.rerun_final));
      ovf = lanes_to_ids(s, s.ovf);
      rt = lanes_to_ids(s, s.retest) & ~ovf;
      if (rt != '0) begin
        stat_retests++;
        retests.push_back(rt);
        next_event(r);
        check_cfg(r, a, rf, bg, 1, {ctx, " retest"});
        if (r.ids != rt) fail($sformatf("%s retest: ids %s expected %s", ctx, idlist(r.ids), idlist(rt)));
        if (!r.second) fail({ctx, ": retest not marked second"});
        if (r.rerun_final != final_ovf) fail($sformatf("%s retest: rerun_final %0d", ctx, r.rerun_final));
        check_lanes(r, bud, {ctx, " retest"});
        ovf |= lanes_to_ids(r, r.ovf);
      end
    endtask

    // Reference of one flow, consuming the observed sessions in order
    static task ref_flow(input int first, input int last, input int bud, input bit with_ra,
                         input march_alg_e a, input bit rf, input bit [NUM_BG-1:0] bg);
      int pending[$];
      bit [N_ARRAYS-1:0] ovf;
      bit [N_ARRAYS-1:0] walked;
      sess_t s;
      first_runs.delete();
      retests.delete();
      reruns.delete();
      walked = '0;

      // First runs: consecutive positions of the range, at most the budget and
      // less than 32 positions from the session's first array
      for (int t = 0; t < N_TYPES; t++) begin
        int p;
        p = 0;
        forever begin
          int start;
          int n;
          bit [N_ARRAYS-1:0] want;
          while (p < type_count(t) && !in_range(array_at[t][p], first, last)) p++;
          if (p >= type_count(t)) break;
          start = p;
          n = 0;
          want = '0;
          while (p < type_count(t) && p - start < NUM_LANES && n < bud) begin
            if (in_range(array_at[t][p], first, last)) begin
              want[array_at[t][p]] = 1;
              n++;
            end
            p++;
          end
          first_runs.push_back(want);
          if ((walked & want) != '0) fail($sformatf("walk takes %s twice", idlist(walked & want)));
          walked |= want;
          expect_session(want, bud, with_ra, a, rf, bg, $sformatf("session at type %0d position %0d", t, start),
                         ovf);
          for (int id = 0; id < N_ARRAYS; id++) if (ovf[id]) pending.push_back(id);
        end
      end

      // Overflow reruns in session order. The first pending array pairs with
      // the next pending one of its type on another lane, if the budget allows.
      // Members of a pair that overflow again then run alone, first one first.
      pending.sort() with (type_index(item) * 1000 + position_of(item));
      while (with_ra && pending.size() != 0) begin
        int lead;
        int partner;
        bit [N_ARRAYS-1:0] want;
        lead = pending.pop_front();
        partner = -1;
        if (bud >= 2) begin
          foreach (pending[i]) begin
            if (type_index(pending[i]) == type_index(lead) && lane_of(pending[i]) != lane_of(lead)) begin
              partner = pending[i];
              pending.delete(i);
              break;
            end
          end
        end
        want = '0;
        want[lead] = 1;
        if (partner >= 0) begin
          want[partner] = 1;
          if (position_of(lead) / NUM_LANES != position_of(partner) / NUM_LANES) cross_window_pairs++;
        end
        stat_reruns++;
        reruns.push_back(want);
        expect_session(want, bud, 1, a, rf, bg, $sformatf("rerun of %s", idlist(want)), ovf, 1);
        if (partner >= 0) begin
          int order[2];
          order = '{lead, partner};
          foreach (order[i]) begin
            bit [N_ARRAYS-1:0] again;
            bit [N_ARRAYS-1:0] lost;
            if (!ovf[order[i]]) continue;
            again = '0;
            again[order[i]] = 1;
            stat_reruns++;
            reruns.push_back(again);
            expect_session(again, bud, 1, a, rf, bg, $sformatf("lone rerun of %0d", order[i]), lost, 1);
          end
        end
      end

      for (int id = 0; id < N_ARRAYS; id++) begin
        if (walked[id] != in_range(id, first, last)) fail($sformatf("walk: array %0d taken %0d", id, walked[id]));
      end

      // A pass with the analysis allocates the spare arrays before the chain load
      if (with_ra) begin
        next_event(s);
        if (!s.alloc) fail($sformatf("expected the spare allocation, got a session of %s", idlist(s.ids)));
      end
      next_event(s);
      if (!s.chain) fail($sformatf("expected the chain load, got a session of %s", idlist(s.ids)));
    endtask

    // Flow end: func_en, busy and status
    static task wait_idle(input string ctx);
      int waited;
      waited = 0;
      while (busy) begin
        @(negedge clk);
        waited++;
        if (waited > 2_000_000) begin
          fail({ctx, ": flow did not end"});
          return;
        end
      end
      @(negedge clk);
      if (events.size() != 0) fail($sformatf("%s: %0d unexpected sessions after the flow", ctx, events.size()));
    endtask

    static task do_reset(input bit bist, input int bud, input bit lbist = 0);
      @(negedge clk);
      rst_n = 1'b0;
      bist_on_reset = bist;
      lbist_on_reset = lbist;
      cmd_lbist = 0;
      budget = 6'(bud);
      cmd_run = 0;
      cmd_reload = 0;
      fuse_busy = 0;
      repeat (3) @(negedge clk);
      monitor_reset();
      poweron_flow = 1;
      rst_n = 1'b1;
    endtask

    static task poweron(input bit bist, input int bud, input string ctx, input bit lbist = 0);
      int t0;
      int sessions_before;
      int accepts_before;
      int poweron_accepts_before;
      int starts_before;
      int dones_before;
      longint start_pass;
      sessions_before = sessions_seen;
      accepts_before = lbist_accepts;
      poweron_accepts_before = lbist_poweron_accepts;
      starts_before = lbist_starts;
      dones_before = lbist_dones;
      stat_retests = 0;
      stat_reruns = 0;
      do_reset(bist, bud, lbist);
      if (!busy || func_en || poweron_done) fail({ctx, ": state in the first cycle after reset"});
      ref_flow(0, LAST_ARRAY, bud, bist, bist ? ALG_MARCH_CM : ALG_INIT, 1'b0, NUM_BG'(1));
      wait_idle(ctx);

      // One power-on logic BIST session with the strap, none without, and
      // the pass starts in the cycle after its results are set. Without the
      // session the pass starts in cycle 0 without BIST and in the cycle
      // after the fuse load with it, and the steps to the first activation
      // take the same time in every case.
      if (lbist_accepts - accepts_before != int'(lbist) ||
          lbist_poweron_accepts - poweron_accepts_before != int'(lbist) ||
          lbist_starts - starts_before != int'(lbist) || lbist_dones - dones_before != int'(lbist)) begin
        fail($sformatf("%s: %0d logic BIST sessions accepted, %0d at power-on, %0d started, %0d done", ctx,
                       lbist_accepts - accepts_before, lbist_poweron_accepts - poweron_accepts_before,
                       lbist_starts - starts_before, lbist_dones - dones_before));
      end
      if (lbist && lb_start_cycle != lb_accept_cycle + 1) fail({ctx, ": start not in the cycle after acceptance"});
      if (lbist) start_pass = lb_done_cycle + 2;
      else if (bist) start_pass = lb_fuse_done_cycle + 1;
      else start_pass = lb_img_clear_cycle - 1;
      if (first_clear_delay < 0) first_clear_delay = lb_first_clear - start_pass;
      else if (lb_first_clear - start_pass != first_clear_delay) begin
        fail($sformatf("%s: first activation %0d cycles after the pass start, %0d in other flows", ctx,
                       lb_first_clear - start_pass, first_clear_delay));
      end
      poweron_flow = 0;
      if (!poweron_done) fail({ctx, ": poweron_done low"});
      if (run_done_count != 0) fail({ctx, ": run_done during power-on"});
      if (func_en != !chain_fail) fail($sformatf("%s: func_en %0d with chain error %0d", ctx, func_en, chain_fail));
      if (!chain_fail && poweron_cycles != 32'(func_en_rise_count)) begin
        fail($sformatf("%s: poweron cycles %0d, counted %0d", ctx, poweron_cycles, func_en_rise_count));
      end
      t0 = poweron_cycles;
      repeat (5) @(negedge clk);
      if (poweron_cycles != 32'(t0)) fail({ctx, ": power-on count moved"});
      $display("%s: power-on %0d cycles, %0d sessions, %0d retests, %0d reruns", ctx, poweron_cycles,
               sessions_seen - sessions_before, stat_retests, stat_reruns);
    endtask

    // Command pulse, with its error expectation
    static task command(input bit run, input bit reload, input bit expect_err, input string ctx,
                        input bit only_if_busy = 0, input bit lbist = 0);
      int err_before;
      int accepts_before;
      err_before = cmd_err_count;
      accepts_before = lbist_accepts;
      @(negedge clk);
      if (only_if_busy && !busy) return;
      cmd_run = run;
      cmd_reload = reload;
      cmd_lbist = lbist;
      @(negedge clk);
      cmd_run = 0;
      cmd_reload = 0;
      cmd_lbist = 0;
      @(negedge clk);
      if (lbist && (run || reload || expect_err) && lbist_accepts != accepts_before) begin
        fail({ctx, ": logic BIST session accepted"});
      end
      if (expect_err && cmd_err_count != err_before + 1) fail({ctx, ": no command error"});
      if (!expect_err && cmd_err_count != err_before) fail({ctx, ": unexpected command error"});
    endtask

    // An online slice that ends hold cycles after the command: the ports stay
    // up and further commands are refused until then, and they stop in the
    // cycle after the engine reports the slice ended
    static task hold_online(input int hold, input bit reload, input string ctx);
      repeat (hold) begin
        if (!func_en || !busy || !onl_stop) fail({ctx, ": ports or stop dropped while the slice ends"});
        if (sched_reload != reload) fail({ctx, ": reload flag"});
        @(negedge clk);
      end
      command(1, 0, 1, {ctx, " second run"});
      command(0, 1, 1, {ctx, " second reload"});
      command(0, 0, 1, {ctx, " logic BIST session"}, 0, 1);
      if (!func_en || !onl_stop) fail({ctx, ": ports stopped before the slice ended"});
      if (events.size() != 0) fail({ctx, ": session before the slice ended"});
      onl_idle = 1'b1;
      @(negedge clk);
      if (func_en || onl_stop) fail({ctx, ": ports not stopped the cycle after the slice ended"});
    endtask

    static task on_demand(input int first, input int last, input int bud, input march_alg_e a,
                          input bit rf, input bit [NUM_BG-1:0] bg, input string ctx,
                          input bit with_reload = 0, input int hold = 0, input bit with_lbist = 0);
      int done_before;
      @(negedge clk);
      range_first = 8'(first);
      range_last = 8'(last);
      budget = 6'(bud);
      cfg_alg = a;
      cfg_row_fast = rf;
      cfg_bg_mask = bg;
      done_before = run_done_count;
      if (hold > 0) onl_idle = 1'b0;
      command(1, with_reload, with_lbist, ctx, 0, with_lbist);
      if (hold > 0) hold_online(hold, 1'b0, ctx);
      if (func_en || !busy) fail({ctx, ": run did not start"});
      // Registers change during the run, the scheduler must keep its copy
      range_first = 8'($urandom());
      range_last = 8'($urandom());
      budget = 6'($urandom());
      cfg_alg = march_alg_e'(3'($urandom_range(4)));
      cfg_bg_mask = NUM_BG'($urandom());
      cfg_row_fast = 1'($urandom());
      fork
        ref_flow(first, last, (bud == 0) ? 1 : (bud > 32) ? 32 : bud, 1'b1, a, rf, bg);
        begin
          repeat ($urandom_range(5, 200)) @(negedge clk);
          command(1, 0, 1, {ctx, " run while busy"}, 1);
          command(0, 1, 1, {ctx, " reload while busy"}, 1);
          command(0, 0, 1, {ctx, " logic BIST session while busy"}, 1, 1);
        end
      join
      wait_idle(ctx);
      if (func_en != !chain_fail) fail({ctx, ": func_en after the run"});
      if (run_done_count != done_before + 1) fail({ctx, ": run_done count"});
    endtask

    static task reload(input string ctx, input int hold = 0, input bit with_lbist = 0);
      sess_t s;
      int done_before;
      done_before = run_done_count;
      if (hold > 0) onl_idle = 1'b0;
      command(0, 1, with_lbist, ctx, 0, with_lbist);
      if (hold > 0) hold_online(hold, 1'b1, ctx);
      if (func_en || !busy) fail({ctx, ": reload did not start"});
      next_event(s);
      if (!s.chain) fail({ctx, ": session during a reload"});
      wait_idle(ctx);
      if (func_en != !chain_fail) fail({ctx, ": func_en after the reload"});
      if (run_done_count != done_before + 1) fail({ctx, ": run_done count after a reload"});
    endtask

    // An accepted logic BIST session of len cycles from cycle 0 to o_done,
    // optionally held by an online slice that ends hold cycles after the
    // command. Cycle 0 is the cycle after acceptance, or the cycle after the
    // slice has ended. BUSY falls and the ports come back as they were in the
    // cycle after o_done, and the quiet span ends with that cycle.
    static task lbist_session(input int len, input int hold, input string ctx,
                              input bit refuse_inside = 1);
      bit func_before;
      int err_before;
      int accepts_before;
      int done_before;
      int events_before;
      lbist_len = len;
      func_before = func_en;
      err_before = cmd_err_count;
      accepts_before = lbist_accepts;
      done_before = run_done_count;
      events_before = sessions_seen;
      if (busy) fail({ctx, ": scheduler busy before the session"});
      if (hold > 0) onl_idle = 1'b0;
      @(negedge clk);
      cmd_lbist = 1;
      #1;
      if (!lbist_accept || lbist_poweron || !onl_hold) begin
        fail($sformatf("%s: acceptance cycle shows accept %0d poweron %0d hold %0d", ctx, lbist_accept,
                       lbist_poweron, onl_hold));
      end
      @(negedge clk);
      cmd_lbist = 0;
      if (!busy) fail({ctx, ": BUSY low in the cycle after acceptance"});
      if (hold > 0) begin
        if (lbist_start || lbist_quiet || func_en != func_before) fail({ctx, ": session started under a slice"});
        // A session keeps the array contents, as a reload does
        hold_online(hold, 1'b1, ctx);
      end

      // Cycle 0
      if (!lbist_start || func_en || !busy || !lbist_quiet) begin
        fail($sformatf("%s: cycle 0 shows start %0d func_en %0d busy %0d quiet %0d", ctx, lbist_start,
                       func_en, busy, lbist_quiet));
      end

      // Cycles 1 to len, with the other commands refused inside
      fork
        for (int k = 1; k <= len; k++) begin
          @(negedge clk);
          if (lbist_start || func_en || !busy || !lbist_quiet) begin
            fail($sformatf("%s: cycle %0d shows start %0d func_en %0d busy %0d quiet %0d", ctx, k,
                           lbist_start, func_en, busy, lbist_quiet));
          end
        end
        if (refuse_inside) begin
          repeat (2) @(negedge clk);
          command(1, 0, 1, {ctx, ": run during the session"});
          command(0, 1, 1, {ctx, ": reload during the session"});
          command(0, 0, 1, {ctx, ": second session"}, 0, 1);
        end
      join

      // Results set, BUSY down, ports back
      @(negedge clk);
      if (lb_done_cycle != lb_start_cycle + len) fail({ctx, ": o_done not in the expected cycle"});
      if (busy || func_en != func_before || !lbist_quiet) begin
        fail($sformatf("%s: cycle after o_done shows busy %0d func_en %0d quiet %0d", ctx, busy, func_en,
                       lbist_quiet));
      end
      @(negedge clk);
      if (lbist_quiet || busy) fail({ctx, ": quiet or BUSY two cycles after o_done"});
      if (lbist_accepts != accepts_before + 1) fail({ctx, ": session not accepted once"});
      if (cmd_err_count != err_before + (refuse_inside ? 3 : 0) + (hold > 0 ? 3 : 0)) begin
        fail({ctx, ": command error count"});
      end
      if (run_done_count != done_before) fail({ctx, ": RUN_DONE after a logic BIST session"});
      if (sessions_seen != events_before) fail({ctx, ": March session during a logic BIST session"});
    endtask

    // A refused session changes nothing
    static task lbist_refused(input string ctx);
      bit func_before;
      int accepts_before;
      int starts_before;
      func_before = func_en;
      accepts_before = lbist_accepts;
      starts_before = lbist_starts;
      command(0, 0, 1, ctx, 0, 1);
      repeat (2) @(negedge clk);
      if (busy || func_en != func_before || lbist_accepts != accepts_before ||
          lbist_starts != starts_before || lbist_quiet) begin
        fail({ctx, ": refused session changed the scheduler"});
      end
    endtask


    // RUN pulse without the reference flow, for the screening cases
    static task start_run(input int first, input int last, input int bud, input march_alg_e a);
      @(negedge clk);
      range_first = 8'(first);
      range_last = 8'(last);
      budget = 6'(bud);
      cfg_alg = a;
      cmd_run = 1'b1;
      @(negedge clk);
      cmd_run = 1'b0;
    endtask

    static task wait_not_busy(input string ctx);
      int waited;
      waited = 0;
      while (busy) begin
        @(negedge clk);
        waited++;
        if (waited > 200_000) begin
          fail({ctx, ": RUN did not end"});
          return;
        end
      end
      @(negedge clk);
      events.delete();
    endtask

    static task wait_for(input int cycles, ref logic sig, input string ctx);
      int waited;
      waited = 0;
      while (!sig) begin
        @(negedge clk);
        waited++;
        if (waited > cycles) begin
          fail({ctx, ": timed out"});
          return;
        end
      end
    endtask

    // One-cycle handshake error, checked in its own cycle
    static task pulse_err(input bit in_march, input int want_id, input string ctx);
      ret_err = 1'b1;
      #1;
      if (in_march && !march_abort) fail({ctx, ": March engine not aborted in the error cycle"});
      if (int'(ret_id) != want_id) fail($sformatf("%s: RET_STATUS id %0d, expected %0d", ctx, ret_id, want_id));
      @(negedge clk);
      ret_err = 1'b0;
    endtask

    // After an error in a RUN: no later session, then allocation, chain and RUN_DONE
    static task check_stopped(input string ctx, input int starts, input int clears, input int allocs,
                              input int chains, input int dones);
      wait_not_busy(ctx);
      if (n_march_start != starts || n_act_clear != clears) begin
        fail($sformatf("%s: %0d March starts and %0d sessions after the error", ctx, n_march_start - starts,
                       n_act_clear - clears));
      end
      if (n_alloc != allocs + 1 || n_chain != chains + 1 || n_run_done != dones + 1) begin
        fail($sformatf("%s: %0d allocations, %0d chain loads, %0d RUN_DONE", ctx, n_alloc - allocs,
                       n_chain - chains, n_run_done - dones));
      end
      if (!func_en || session_drop || march_abort) fail({ctx, ": state after the stopped RUN"});
      stop_expected = 0;
    endtask

    static task check_screen_flag(input march_alg_e a, input bit want, input string ctx);
      start_run(5, 5, 1, a);
      if (!busy || screen_run != want) fail($sformatf("%s: screen flag %0d, expected %0d", ctx, screen_run, want));
      while (busy) begin
        if (screen_run != want) fail({ctx, ": screen flag moved during the RUN"});
        @(negedge clk);
      end
      if (screen_run) fail({ctx, ": screen flag after the RUN"});
      wait_not_busy(ctx);
    endtask

    static task screen_tests();
      ret_pause_t pause_a;
      int starts;
      int clears;
      int allocs;
      int chains;
      int dones;
      int want_id;
      march_elem_t lv_pause;
      march_elem_t plain_pause;
      march_elem_t read_one;

      p_ovf = 0;
      p_retest = 0;

      // The power-on flow waits for the nominal supply before its first
      // March run, and the ports stay down while it is not nominal
      not_nominal = 1'b1;
      do_reset(1'b0, 16);
      repeat (400) begin
        @(negedge clk);
        if (march_start || march_busy || func_en) fail("power-on: March run or ports while settling");
      end
      not_nominal = 1'b0;
      wait_not_busy("power-on after settling");
      poweron_flow = 0;
      if (!poweron_done || !func_en || n_march_start == 0) fail("power-on after settling did not complete");

      // Not nominal while idle takes the ports down at once, and leaves the
      // online engine enabled
      @(negedge clk);
      not_nominal = 1'b1;
      #1;
      if (func_en || !func_mode) fail("ports up or online engine disabled while not nominal");
      @(negedge clk);
      not_nominal = 1'b0;
      #1;
      if (!func_en) fail("ports not back with the nominal supply");

      // Copies at RUN accept: writes after acceptance change neither the
      // pause, the level nor the timeout of the RUN, and the timeout copy
      // follows the register while BUSY is low
      pause_a = '{prescale: 2'd1, count: 24'd1234};
      cfg_ret_pause = pause_a;
      cfg_ret_level = 2'd2;
      cfg_ret_timeout = 24'd777;
      repeat (2) @(negedge clk);
      if (run_ret_timeout != 24'd777) fail("timeout copy does not follow the register while idle");
      cfg_ret_timeout = 24'd5000;
      start_run(0, 19, 16, ALG_RETENTION);
      cfg_ret_pause = '{prescale: 2'd0, count: 24'd7};
      cfg_ret_level = 2'd1;
      cfg_ret_timeout = 24'd100;
      if (!busy || !screen_run) fail("ALGO 4 RUN: BUSY or screen flag low");
      while (busy) begin
        if (run_ret_pause != pause_a || run_ret_level != 2'd2 || run_ret_timeout != 24'd5000) begin
          fail("screening copies moved during the RUN");
          break;
        end
        @(negedge clk);
      end
      wait_not_busy("ALGO 4 RUN");
      if (run_ret_timeout != 24'd100) fail("timeout copy does not follow the register after the RUN");

      // The screen flag: ALGO 4, or a table with a low-voltage pause among
      // its first ALGO.num_elems elements
      lv_pause = '0;
      lv_pause.pause = 1'b1;
      lv_pause.pause_len = 14'd20;
      lv_pause[ELEM_LV_BIT] = 1'b1;
      plain_pause = lv_pause;
      plain_pause[ELEM_LV_BIT] = 1'b0;
      read_one = '0;
      read_one.num_ops = 3'd1;
      read_one[ELEM_LV_BIT] = 1'b1;
      cfg_elems = '0;
      cfg_elems[2] = lv_pause;
      cfg_num_elems = 5'd3;
      check_screen_flag(ALG_TABLE, 1'b1, "table with a low-voltage pause last");
      cfg_num_elems = 5'd2;
      check_screen_flag(ALG_TABLE, 1'b0, "table ending before its low-voltage pause");
      cfg_elems = '0;
      cfg_elems[0] = read_one;
      cfg_elems[1] = plain_pause;
      cfg_num_elems = 5'd16;
      check_screen_flag(ALG_TABLE, 1'b0, "table with bit 6 outside a pause");
      cfg_elems[0] = lv_pause;
      check_screen_flag(ALG_TABLE, 1'b1, "table with a low-voltage pause first");
      check_screen_flag(ALG_MARCH_CM, 1'b0, "March C-");
      check_screen_flag(ALG_RETENTION, 1'b1, "ALGO 4");
      cfg_elems = '0;
      cfg_num_elems = 5'd0;

      // Error in the March run of a session whose arrays all ask for a
      // retest, which must not run
      p_retest = 100;
      starts = n_march_start;
      start_run(0, LAST_ARRAY, 16, ALG_RETENTION);
      while (n_march_start < starts + 3 || !march_busy) @(negedge clk);
      stop_expected = 1;
      starts = n_march_start;
      clears = n_act_clear;
      allocs = n_alloc;
      chains = n_chain;
      dones = n_run_done;
      want_id = first_act_id;
      pulse_err(1'b1, want_id, "error in a first run");
      if (n_drop_cycles == 0) fail("error in a first run: session not dropped");
      check_stopped("error in a first run", starts, clears, allocs, chains, dones);
      p_retest = 0;

      // Error in a retest
      forced_rt = '0;
      forced_rt[0] = 1;
      start_run(0, 40, 16, ALG_MARCH_CM);
      while (!(run_second && march_busy)) @(negedge clk);
      stop_expected = 1;
      starts = n_march_start;
      clears = n_act_clear;
      allocs = n_alloc;
      chains = n_chain;
      dones = n_run_done;
      pulse_err(1'b1, 0, "error in a retest");
      check_stopped("error in a retest", starts, clears, allocs, chains, dones);
      forced_rt = '0;

      // Error while the analysis gets ready for a session
      start_run(0, 40, 16, ALG_MARCH_CM);
      while (!run_start) @(negedge clk);
      stop_expected = 1;
      starts = n_march_start;
      clears = n_act_clear;
      allocs = n_alloc;
      chains = n_chain;
      dones = n_run_done;
      pulse_err(1'b0, first_act_id, "error before the March run");
      check_stopped("error before the March run", starts, clears, allocs, chains, dones);

      // Error in the cycle in which the RUN is accepted
      starts = n_march_start;
      clears = n_act_clear;
      allocs = n_alloc;
      chains = n_chain;
      dones = n_run_done;
      @(negedge clk);
      range_first = 8'd0;
      range_last = 8'(LAST_ARRAY);
      cmd_run = 1'b1;
      stop_expected = 1;
      pulse_err(1'b0, RET_NO_ARRAY, "error in the acceptance cycle");
      cmd_run = 1'b0;
      check_stopped("error in the acceptance cycle", starts, clears, allocs, chains, dones);

      // Error outside a RUN changes nothing
      dones = n_run_done;
      pulse_err(1'b0, RET_NO_ARRAY, "error outside a RUN");
      repeat (20) begin
        if (busy || !func_en) fail("error outside a RUN: BUSY or ports changed");
        @(negedge clk);
      end
      if (n_run_done != dones) fail("error outside a RUN: RUN_DONE");

      // Hold while idle, a RUN accepted during it waits, and the ports come
      // back when the acknowledge falls
      hold_req = 1'b1;
      repeat (2) @(negedge clk);
      if (!hold_ready || func_en || !onl_hold) fail("hold while idle: not ready, ports up or engine free");
      wait_for(20, hold_ack, "hold acknowledge");
      if (!func_mode) fail("hold dropped the online engine's enable, which clears its initialized vector");
      starts = n_march_start;
      clears = n_act_clear;
      start_run(0, 40, 16, ALG_MARCH_CM);
      repeat (200) begin
        if (!busy || func_en) fail("RUN during the hold: BUSY low or ports up");
        @(negedge clk);
      end
      if (n_march_start != starts || n_act_clear != clears) fail("RUN during the hold started a session");
      if (!func_mode || !onl_hold) fail("online engine enable low or engine free while a RUN waits for the hold");
      hold_req = 1'b0;
      while (hold_ack) begin
        if (func_en) fail("ports up before the hold acknowledge fell");
        @(negedge clk);
      end
      wait_not_busy("RUN after a hold");
      if (n_march_start == starts) fail("RUN after a hold ran no session");
      if (!func_en || hold_ready) fail("ports not back after the hold");

      // Hold during an online slice: the slice is ended with the ports up
      onl_idle = 1'b0;
      @(negedge clk);
      hold_req = 1'b1;
      repeat (30) begin
        @(negedge clk);
        if (!onl_stop || !func_en || hold_ready) fail("hold during a slice: slice not ended as for a RUN");
      end
      onl_idle = 1'b1;
      repeat (2) @(negedge clk);
      if (!hold_ready || func_en || onl_stop) fail("hold after the slice: not ready or ports up");
      wait_for(20, hold_ack, "hold acknowledge after a slice");
      hold_req = 1'b0;
      while (hold_ack) @(negedge clk);
      @(negedge clk);
      if (!func_en) fail("ports not back after the hold of a slice");

      // Hold during a RUN is ready only once the RUN has ended, and the ports
      // stay down in between
      start_run(0, 40, 16, ALG_MARCH_CM);
      repeat (50) @(negedge clk);
      hold_req = 1'b1;
      while (busy) begin
        if (hold_ready) fail("hold ready during a RUN");
        @(negedge clk);
      end
      events.delete();
      repeat (2) begin
        if (func_en) fail("ports up between the RUN and the hold");
        @(negedge clk);
      end
      if (!hold_ready) fail("hold not ready after the RUN");
      wait_for(20, hold_ack, "hold acknowledge after a RUN");

      // RELOAD during the hold runs and leaves the ports down
      chains = n_chain;
      @(negedge clk);
      cmd_reload = 1'b1;
      @(negedge clk);
      cmd_reload = 1'b0;
      wait_not_busy("reload during the hold");
      if (n_chain != chains + 1 || func_en) fail("reload during the hold: no chain load or ports up");
      hold_req = 1'b0;
      while (hold_ack) @(negedge clk);
      @(negedge clk);
      if (!func_en) fail("ports not back after the hold with a reload");

      // A hold request withdrawn before the acknowledge
      pm_auto = 0;
      hold_req = 1'b1;
      repeat (5) @(negedge clk);
      if (!hold_ready || func_en) fail("withdrawn hold: not ready");
      hold_req = 1'b0;
      repeat (2) @(negedge clk);
      if (hold_ready || !func_en) fail("withdrawn hold: ports not back");
      pm_auto = 1;

      if (onl_en_errors != 0) fail($sformatf("%0d cycles of the online engine's enable against the flows", onl_en_errors));
      if (starts_off_nominal != 0 || ports_off_nominal != 0 || hold_work != 0) begin
        fail($sformatf("%0d March starts and %0d port cycles off the nominal supply, %0d cycles of work in the hold",
                       starts_off_nominal, ports_off_nominal, hold_work));
      end
      $display("screening: %0d dropped sessions, %0d drop cycles, %0d abort cycles", dropped_sessions,
               n_drop_cycles, n_abort_cycles);
      if (dropped_sessions < 3) fail("fewer than three dropped sessions");
    endtask

    // Logic BIST sessions that end under an acknowledged hold and while the
    // supply is not nominal. BUSY falls as usual, and the ports stay down
    // until the hold or the flag ends.
    static task lbist_hold_tests();
      poweron(1'b0, 16, "power-on before the logic BIST sessions");
      lbist_len = 400;

      @(negedge clk);
      cmd_lbist = 1'b1;
      @(negedge clk);
      cmd_lbist = 1'b0;
      repeat (200) @(negedge clk);
      hold_req = 1'b1;
      wait_for(40, hold_ack, "hold acknowledge in a logic BIST session");
      if (!lbist_running) fail("hold: session ended before the acknowledge");
      while (lbist_running) @(negedge clk);
      repeat (2) @(negedge clk);
      if (busy) fail("hold: BUSY after the session");
      repeat (50) begin
        if (func_en || !func_mode) fail("hold: ports up or func_mode low after the session");
        @(negedge clk);
      end
      hold_req = 1'b0;
      while (hold_ack) begin
        if (func_en) fail("hold: ports up before the acknowledge fell");
        @(negedge clk);
      end
      @(negedge clk);
      if (!func_en) fail("hold: ports not back after the hold");

      @(negedge clk);
      cmd_lbist = 1'b1;
      @(negedge clk);
      cmd_lbist = 1'b0;
      repeat (200) @(negedge clk);
      not_nominal = 1'b1;
      while (lbist_running) @(negedge clk);
      repeat (2) @(negedge clk);
      if (busy) fail("flag: BUSY after the session");
      repeat (30) begin
        if (func_en || !func_mode) fail("flag: ports up or func_mode low after the session");
        @(negedge clk);
      end
      not_nominal = 1'b0;
      @(negedge clk);
      if (!func_en) fail("flag: ports not back after the flag fell");
      if (lbist_dones != 2) fail($sformatf("%0d logic BIST sessions ended, expected 2", lbist_dones));
    endtask
  endclass

  // Flow steps by their short names for the test program below
  task automatic do_reset(input bit bist, input int bud, input bit lbist = 0);
    sched_steps::do_reset(bist, bud, lbist);
  endtask

  task automatic poweron(input bit bist, input int bud, input string ctx, input bit lbist = 0);
    sched_steps::poweron(bist, bud, ctx, lbist);
  endtask

  task automatic command(input bit run, input bit reload, input bit expect_err, input string ctx,
                         input bit only_if_busy = 0, input bit lbist = 0);
    sched_steps::command(run, reload, expect_err, ctx, only_if_busy, lbist);
  endtask

  task automatic on_demand(input int first, input int last, input int bud, input march_alg_e a,
                           input bit rf, input bit [NUM_BG-1:0] bg, input string ctx,
                           input bit with_reload = 0, input int hold = 0, input bit with_lbist = 0);
    sched_steps::on_demand(first, last, bud, a, rf, bg, ctx, with_reload, hold, with_lbist);
  endtask

  task automatic reload(input string ctx, input int hold = 0, input bit with_lbist = 0);
    sched_steps::reload(ctx, hold, with_lbist);
  endtask

  task automatic lbist_session(input int len, input int hold, input string ctx,
                               input bit refuse_inside = 1);
    sched_steps::lbist_session(len, hold, ctx, refuse_inside);
  endtask

  task automatic lbist_refused(input string ctx);
    sched_steps::lbist_refused(ctx);
  endtask

  initial begin
    int seed;
    int budgets[9];
    budgets = '{1, 5, 16, 32, 3, 7, 12, 20, 27};
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("TEST=%s", test_name));
    rst_n = 1'b0;
    bist_on_reset = 1'b1;
    budget = 6'd16;
    cfg_alg = ALG_MARCH_CM;
    cfg_row_fast = 1'b0;
    cfg_bg_mask = NUM_BG'(1);
    range_first = '0;
    range_last = 8'(LAST_ARRAY);
    cmd_run = 0;
    cmd_reload = 0;
    fuse_busy = 0;
    onl_idle = 1'b1;
    poweron_flow = 0;
    cfg_elems = '0;
    cfg_num_elems = '0;
    cfg_ret_pause = '{prescale: '0, count: RET_PAUSE_RESET};
    cfg_ret_level = '0;
    cfg_ret_timeout = RET_TIMEOUT_RESET;
    not_nominal = 1'b0;
    ret_err = 1'b0;
    hold_req = 1'b0;
    monitor_reset();

    if (test_name == "sched_screen") begin
      sched_steps::screen_tests();
    end else if (test_name == "sched_lbist_hold") begin
      sched_steps::lbist_hold_tests();
    end else if ($test$plusargs("measure")) begin
      // Power-on at budget 16 with the real unit durations and a few faulty arrays
      realistic = 1;
      if (!$value$plusargs("p_retest=%d", p_retest)) p_retest = 4;
      if (!$value$plusargs("p_ovf=%d", p_ovf)) p_ovf = 1;
      poweron(1'b1, 16, "measured power-on");
      if (poweron_cycles > 150_000) fail($sformatf("power-on took %0d cycles", poweron_cycles));
    end else begin
      // Power-on with and without BIST at budgets that divide 32 and some
      // that do not
      foreach (budgets[i]) begin
        poweron(1'b1, budgets[i], $sformatf("bist power-on budget %0d", budgets[i]));
        poweron(1'b0, budgets[i], $sformatf("init power-on budget %0d", budgets[i]));
      end
      poweron(1'b1, $urandom_range(2, 31), "bist power-on random budget");

      // A budget-16 data session holds ways 0 to 3 of banks 0 to 3
      poweron(1'b0, 16, "init power-on budget 16 again");
      if (first_runs.size() != 12 || first_runs[0] != id_set('{0, 1, 2, 3, 16, 17, 18, 19, 32, 33, 34, 35,
                                                                   48, 49, 50, 51})) begin
        fail($sformatf("budget 16: %0d sessions, first %s", first_runs.size(), idlist(first_runs[0])));
      end

      // A fuse load that outlasts the write sweep holds back the chain load
      fuse_cycles = 5000;
      poweron(1'b0, 16, "init power-on with a slow fuse load");
      fuse_cycles = 0;

      // Retests of failing arrays at positions 0 and 33 (ids 0 and 5) follow
      // their own sessions
      p_ovf = 0;
      p_retest = 0;
      forced_rt = '0;
      forced_rt[0] = 1;
      forced_rt[5] = 1;
      forced_rt[179] = 1;
      poweron(1'b1, 16, "retests at positions 0 and 33 and of spare 3");
      if (retests.size() != 3 || retests[0] != id_set('{0}) || retests[1] != id_set('{5}) ||
          retests[2] != id_set('{179})) begin
        fail($sformatf("retests at positions 0 and 33 and of spare 3: %0d retest sessions", retests.size()));
      end
      forced_rt = '0;

      // Heavy overflow, and commands while the power-on flow is busy
      p_ovf = 40;
      p_retest = 60;
      fork
        poweron(1'b1, 16, "overflow-heavy power-on");
        begin
          repeat (300) @(negedge clk);
          command(1, 0, 1, "run during power-on");
          command(0, 0, 1, "logic BIST session during power-on", 0, 1);
        end
      join
      p_ovf = 8;
      p_retest = 30;

      // Overflow at positions 0 and 64 (ids 0 and 8, both lane 0) and 65
      // (id 9): 0 pairs with 9 across two windows and 8 runs alone. Tag
      // arrays 150 and 151 pair and snoop-filter array 170 runs alone.
      begin
        int pairs_before;
        p_ovf = 0;
        p_retest = 0;
        forced_ovf = '0;
        forced_ovf[0] = 1;
        forced_ovf[8] = 1;
        forced_ovf[9] = 1;
        forced_ovf[150] = 1;
        forced_ovf[151] = 1;
        forced_ovf[170] = 1;
        forced_ovf[177] = 1;
        forced_ovf[178] = 1;
        pairs_before = cross_window_pairs;
        poweron(1'b1, 16, "forced overflow power-on");
        if (reruns.size() != 5 || reruns[0] != id_set('{0, 9}) || reruns[1] != id_set('{8}) ||
            reruns[2] != id_set('{177, 178}) || reruns[3] != id_set('{150, 151}) ||
            reruns[4] != id_set('{170})) begin
          fail($sformatf("forced overflow: %0d rerun sessions, first %s", reruns.size(),
                         (reruns.size() != 0) ? idlist(reruns[0]) : ""));
        end
        if (cross_window_pairs != pairs_before + 1) fail("forced overflow: no pair across windows");

        // Positions 5 and 66 (ids 17 and 10) pair across an empty window. The
        // pair overflows again, so both run alone, id 17 first, though id 10
        // is on the lower lane.
        forced_ovf = '0;
        forced_ovf[17] = 1;
        forced_ovf[10] = 1;
        forced_min = 2;
        poweron(1'b1, 16, "pair that overflows again");
        if (reruns.size() != 3 || reruns[0] != id_set('{10, 17}) || reruns[1] != id_set('{17}) ||
            reruns[2] != id_set('{10})) begin
          fail($sformatf("pair that overflows again: %0d rerun sessions", reruns.size()));
        end

        // At budget 1 every rerun runs alone
        forced_ovf = '0;
        forced_ovf[0] = 1;
        forced_ovf[8] = 1;
        forced_ovf[9] = 1;
        forced_ovf[150] = 1;
        forced_ovf[151] = 1;
        forced_ovf[170] = 1;
        forced_min = 1;
        poweron(1'b1, 1, "forced overflow at budget 1");
        if (reruns.size() != 6 || reruns[0] != id_set('{0}) || reruns[1] != id_set('{8}) ||
            reruns[2] != id_set('{9}) || reruns[5] != id_set('{170})) begin
          fail($sformatf("forced overflow at budget 1: %0d rerun sessions", reruns.size()));
        end
        forced_min = 3;
        forced_ovf = '0;
        p_ovf = 8;
        p_retest = 30;
      end

      // Command errors
      range_first = 8'd20;
      range_last = 8'd10;
      command(1, 0, 1, "first above last");
      range_first = 8'd0;
      range_last = 8'd180;
      command(1, 0, 1, "last above 179");
      range_last = 8'd255;
      command(1, 0, 1, "last 255");
      range_last = 8'(LAST_ARRAY);
      fuse_busy = 1;
      command(1, 0, 1, "run while fuse programming");
      command(0, 1, 1, "reload while fuse programming");
      fuse_busy = 0;
      if (!func_en) fail("func_en dropped by a refused command");

      // On-demand runs
      on_demand(0, LAST_ARRAY, 16, ALG_MARCH_B, 1'b1, 13'h0F3, "full range march b");
      on_demand(100, 170, 32, ALG_TABLE, 1'b0, 13'h1FFF, "table across types budget 32");
      on_demand(5, 5, 1, ALG_MATS_PLUS, 1'b0, 13'h1, "single array");

      // Budget fields of 0 and above 32 act as 1 and 32
      on_demand(150, 175, 0, ALG_MATS_PLUS, 1'b0, 13'h1, "budget 0, tag and snoop filter");
      on_demand(0, 127, 40, ALG_MATS_PLUS, 1'b0, 13'h1, "budget 40, data");

      // Ids 0 to 19 are four arrays on each of lanes 0 to 3 and one on each
      // of lanes 4 to 7, so they take four sessions
      p_ovf = 0;
      p_retest = 0;
      on_demand(0, 19, 16, ALG_MARCH_CM, 1'b0, 13'h1, "sparse range");
      if (first_runs.size() != 4 || first_runs[0] != id_set('{0, 1, 2, 3, 16, 17, 18, 19}) ||
          first_runs[1] != id_set('{4, 5, 6, 7}) || first_runs[3] != id_set('{12, 13, 14, 15})) begin
        fail($sformatf("sparse range: %0d sessions", first_runs.size()));
      end

      // Spare walk at budgets that cut the data positions anywhere, over the
      // whole range and from id 4. The spares are one session from budget 4
      // up, and sessions of consecutive spares below.
      begin
        int walk_budgets[10];
        int walk_firsts[2];
        walk_budgets = '{1, 3, 4, 12, 16, 20, 24, 28, 30, 32};
        walk_firsts = '{0, 4};
        foreach (walk_budgets[b]) begin
          foreach (walk_firsts[f]) begin
            int spare_sessions;
            string ctx;
            ctx = $sformatf("spare walk budget %0d from %0d", walk_budgets[b], walk_firsts[f]);
            on_demand(walk_firsts[f], LAST_ARRAY, walk_budgets[b], ALG_MATS_PLUS, 1'b0, 13'h1, ctx);
            spare_sessions = 0;
            foreach (first_runs[i]) begin
              bit [N_ARRAYS-1:0] spares;
              spares = first_runs[i] & id_set('{176, 177, 178, 179});
              if (spares == '0) continue;
              if (spares != first_runs[i]) fail({ctx, ": spare session with other arrays"});
              spare_sessions++;
              if (walk_budgets[b] >= 4 && spares != id_set('{176, 177, 178, 179})) fail({ctx, ": spares split"});
              if (walk_budgets[b] == 3 && spare_sessions == 1 && spares != id_set('{176, 177, 178})) begin
                fail({ctx, ": first spare session"});
              end
            end
            if (spare_sessions != ((walk_budgets[b] >= 4) ? 1 : (walk_budgets[b] == 3) ? 2 : 4)) begin
              fail($sformatf("%s: %0d spare sessions", ctx, spare_sessions));
            end
          end
        end
      end

      p_ovf = 8;
      p_retest = 30;
      on_demand(10, 140, 7, ALG_MARCH_X, 1'b0, 13'h1, "range across types, budget 7");
      on_demand(170, LAST_ARRAY, 2, ALG_MARCH_X, 1'b0, 13'h1, "snoop filter and spares, budget 2");
      on_demand(60, 75, 8, ALG_MARCH_X, 1'b0, 13'h1, "run and reload together", 1'b1);
      for (int i = 0; i < 6; i++) begin
        int f;
        int l;
        f = $urandom_range(LAST_ARRAY);
        l = $urandom_range(f, LAST_ARRAY);
        on_demand(f, l, $urandom_range(0, 40), march_alg_e'(3'($urandom_range(4))), 1'($urandom()),
                  NUM_BG'($urandom()), $sformatf("random run %0d", i));
      end
      reload("reload");

      // Commands while an online slice runs
      on_demand(20, 60, 16, ALG_MARCH_X, 1'b0, 13'h1, "run held by an online slice", 1'b0, 37);
      reload("reload held by an online slice", 12);

      // Logic BIST sessions, alone and held by an online slice
      lbist_session(25, 0, "logic BIST session");
      lbist_session(3, 0, "shortest logic BIST session", 0);
      lbist_session(60, 23, "logic BIST session held by an online slice");
      lbist_session(18, 1, "logic BIST session held for one cycle");

      // Refusals: settings, fuse programming, and a write that also starts a
      // RUN or RELOAD, which goes ahead by its own rules
      lbist_cfg_ok = 1'b0;
      lbist_refused("session with settings that fail the checks");
      lbist_cfg_ok = 1'b1;
      fuse_busy = 1;
      lbist_refused("session while fuse programming");
      fuse_busy = 0;
      range_first = 8'd20;
      range_last = 8'd10;
      command(1, 0, 1, "session with a refused run", 0, 1);
      range_first = 8'd0;
      range_last = 8'(LAST_ARRAY);
      if (busy || !func_en) fail("session with a refused run: scheduler not idle");
      on_demand(30, 45, 8, ALG_MARCH_X, 1'b0, 13'h1, "session with a run", 1'b0, 0, 1'b1);
      reload("session with a reload", 0, 1'b1);
      on_demand(60, 75, 8, ALG_MARCH_X, 1'b0, 13'h1, "session with a run and a reload", 1'b1, 0,
                1'b1);
      lbist_session($urandom_range(14, 300), 0, "random logic BIST session");
      on_demand(0, 40, 16, ALG_MATS_PLUS, 1'b0, 13'h1, "run after a logic BIST session");
      lbist_session($urandom_range(14, 100), $urandom_range(2, 30), "random held logic BIST session");

      // Chain check failure keeps the ports off until a good reload
      chain_fail = 1;
      on_demand(128, 140, 4, ALG_MARCH_X, 1'b0, 13'h1, "run with chain error");
      chain_fail = 0;
      lbist_session(20, 0, "logic BIST session with the ports off after a chain error");
      reload("reload after chain error");
      chain_fail = 1;
      poweron(1'b0, 16, "power-on with chain error");
      chain_fail = 0;
      reload("reload after power-on chain error");

      // Reset in mid-flow, then a clean power-on
      for (int i = 0; i < 4; i++) begin
        do_reset(1'($urandom()), 16);
        repeat ($urandom_range(1, 3000)) @(negedge clk);
        poweron(1'($urandom()), budgets[i], $sformatf("power-on after mid-flow reset %0d", i));
      end
      // Power-on logic BIST session before the initialization sweep and before
      // March C-, with commands refused during it
      lbist_len = 150;
      poweron(1'b0, 16, "init power-on with a logic BIST session", 1'b1);
      lbist_len = 1000;
      poweron(1'b1, 16, "bist power-on with a logic BIST session", 1'b1);
      lbist_len = 400;
      fork
        poweron(1'b1, 7, "power-on session with commands", 1'b1);
        begin
          do @(negedge clk); while (!lbist_running);
          repeat (20) @(negedge clk);
          command(0, 0, 1, "session during the power-on session", 0, 1);
          command(1, 0, 1, "run during the power-on session");
          command(0, 1, 1, "reload during the power-on session");
        end
      join
      fuse_cycles = 5000;
      lbist_len = 40;
      poweron(1'b0, 16, "power-on session after a slow fuse load", 1'b1);
      fuse_cycles = 0;
      lbist_session(30, 0, "logic BIST session after a power-on session");

      // Reset in a power-on session and in a command session: the session
      // ends and the next power-on has none
      lbist_len = 600;
      do_reset(1'b1, 16, 1'b1);
      do @(negedge clk); while (!lbist_running);
      repeat ($urandom_range(1, 500)) @(negedge clk);
      poweron(1'b0, 16, "power-on after a reset in a power-on session");
      @(negedge clk);
      cmd_lbist = 1'b1;
      @(negedge clk);
      cmd_lbist = 1'b0;
      repeat ($urandom_range(1, 500)) @(negedge clk);
      if (!lbist_quiet || !lbist_running) fail("command session not running before the reset");
      poweron(1'b1, 16, "power-on after a reset in a command session");
      lbist_len = 40;

      p_ovf = 20;
      on_demand(0, LAST_ARRAY, 16, ALG_MARCH_CM, 1'b0, 13'h1, "run before a mid-run reset");
      range_first = 8'd0;
      range_last = 8'(LAST_ARRAY);
      command(1, 0, 0, "run cut by reset", 0);
      repeat ($urandom_range(100, 2000)) @(negedge clk);
      poweron(1'b1, 16, "power-on after a mid-run reset");
    end

    if (test_name != "sched_screen" && test_name != "sched_lbist_hold") begin
      if (!$test$plusargs("measure") && cross_window_pairs == 0) fail("no rerun pair across windows");
      if (lane_checks == 0) fail("no session checked");
    end
    if (errors == 0) begin
      $display("PASS %s (%0d sessions, %0d rerun pairs across windows, %0d cycles)", test_name, sessions_seen,
               cross_window_pairs, cycles);
    end else begin
      $error("%0d errors", errors);
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
