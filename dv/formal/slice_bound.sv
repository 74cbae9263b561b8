// Slice bound proof of the online engine on 2-word ways, against any port
// traffic and any lock responder that keeps the handshake rules
module cnm_fml_slice_bound
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic func_en,
    input logic poweron_done,
    input logic fuse_busy,
    input logic stop,
    input logic hold,
    input logic reload,
    input reg_req_t reg_req,
    input onl_rsp_t rsp,
    input logic lock_gnt,
    input logic img_gnt,
    input logic [IMG_W-1:0] img_rdata,
    input spare_map_t [NUM_SPARE_ARRAYS-1:0] spare_map,
    input spare_entry_t [NUM_SPARE_ARRAYS-1:0][NUM_SPARE_ROWS-1:0] spare_entries,
    input logic [NUM_SPARE_ARRAYS-1:0] spare_usable,
    output logic env_ok,
    output logic bound_ok,
    output logic lemmas_ok
);

  // Settings up to these limits keep every wait of the engine shorter than
  // PLACE_CYCLES, which the progress rank below relies on. They include the
  // reset values of ONL_STARVE and ONL_RETRY, not that of ONL_TIMEOUT.
  localparam int unsigned DEPTH = 2;
  localparam logic [7:0] MAX_STARVE = 8'd8;
  localparam logic [3:0] MAX_RETRY = 4'd3;
  localparam logic [23:0] MAX_TIMEOUT = 24'd6;

  // Design
  logic idle;
  reg_rsp_t reg_rsp;
  onl_cmd_t cmd;
  lock_req_t [NUM_BANKS-1:0] lock_req;
  entry_load_t entry_load;
  img_req_t img_req;
  img_rsp_t img_rsp;
  logic irq_repair;
  logic irq_error;

  cnm_online #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_func_en     (func_en),
      .i_poweron_done(poweron_done),
      .i_fuse_busy   (fuse_busy),
      .i_not_nominal (1'b0),
      .i_stop        (stop),
      .i_hold        (hold),
      .i_reload      (reload),
      .o_idle        (idle),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .o_cmd         (cmd),
      .i_rsp         ({NUM_BANKS{rsp}}),
      .o_lock_req    (lock_req),
      .i_lock_gnt    ({NUM_BANKS{lock_gnt}}),
      .i_spare_map   (spare_map),
      .i_spare_entries(spare_entries),
      .i_spare_usable(spare_usable),
      .o_entry_load  (entry_load),
      .o_img_req     (img_req),
      .i_img_rsp     (img_rsp),
      .o_irq_repair  (irq_repair),
      .o_irq_error   (irq_error)
  );

  logic started = 1'b0;
  logic lock_req_q;
  logic lock_gnt_q;
  logic [7:0] wait_count;
  logic [1:0] img_wait;
  logic [IMG_RD_LATENCY-1:0] img_read;
  onl_cfg_t cfg_q;
  logic stop_q;
  logic in_slice_q;
  spare_map_t [NUM_SPARE_ARRAYS-1:0] spare_map_q;

  assign img_rsp.gnt = img_gnt;
  assign img_rsp.rvalid = img_read[IMG_RD_LATENCY-1];
  assign img_rsp.rdata = img_rdata;

  always @(posedge clk) begin
    started <= 1'b1;
    lock_req_q <= u_dut.lock_req;
    lock_gnt_q <= lock_gnt;
    cfg_q <= u_dut.cfg;
    stop_q <= stop;
    in_slice_q <= u_dut.in_slice;
    spare_map_q <= spare_map;
    img_read <= {img_read[IMG_RD_LATENCY-2:0], img_req.valid && !img_req.write && img_gnt};
    if (!cmd.op_valid || rsp.done) wait_count <= '0;
    else wait_count <= wait_count + 1'b1;
    if (!img_req.valid || img_gnt) img_wait <= '0;
    else if (img_wait != 2'd3) img_wait <= img_wait + 1'b1;
  end

  // Environment. The engine's own modules carry assertions that the proof
  // reader does not take, so the script reads without assertions and turns
  // env_ok into the assumption and bound_ok and lemmas_ok into assertions.
  always @(*) begin
    env_ok = 1'b1;
    if (!started) env_ok &= !rst_n;

    // Settings: fixed, and within the reduced limits
    if (started) env_ok &= u_dut.cfg == cfg_q;
    env_ok &= u_dut.cfg.starve != '0 && u_dut.cfg.starve <= MAX_STARVE;
    env_ok &= u_dut.cfg.retry <= MAX_RETRY;
    env_ok &= u_dut.cfg.timeout != '0 && u_dut.cfg.timeout <= MAX_TIMEOUT;

    // An offline command that asks the slice to end waits until it has
    if (started && stop_q && in_slice_q) env_ok &= stop;

    // Port: an operation is taken at the latest after the starvation
    // interval, a write hit or cancel only with a functional write, and no
    // write reaches the way while the grant is high
    if (rsp.done) env_ok &= cmd.op_valid;
    if (rsp.dropped) env_ok &= rsp.done && cmd.op_write;
    if (cmd.op_valid && wait_count >= u_dut.cfg.starve) env_ok &= rsp.done;
    if (rsp.wr_current) env_ok &= rsp.wr_hit;
    if (u_dut.lock_req && lock_gnt) env_ok &= !rsp.wr_hit;

    // Lock responder: the grant rises only on a request, stays up while the
    // request does, and drops in the cycle after the request drops
    if (started && !lock_gnt_q && lock_gnt) env_ok &= lock_req_q;
    if (started && lock_gnt_q && lock_req_q) env_ok &= lock_gnt;
    if (started && !lock_req_q) env_ok &= !lock_gnt;

    // No migration. Software never writes ONL_MIGRATE and no spare is
    // usable, so a soft repair that gives up ends the slice. The maps change
    // only by the migration's own loads, so they stay as they are.
    if (reg_req.valid && reg_req.write) env_ok &= reg_req.addr[UNIT_REG_W-1:0] != ONL_MIGRATE;
    env_ok &= spare_usable == '0;
    if (started) env_ok &= spare_map == spare_map_q;

    // Repair image: only requests are granted, a read waits only for fuse
    // programming, and nothing else waits more than one cycle
    if (img_gnt) env_ok &= img_req.valid && !(fuse_busy && !img_req.write);
    if (img_req.valid && img_wait != '0 && !(fuse_busy && !img_req.write)) env_ok &= img_gnt;
  end

  // The slice bound of the engine, counted as the engine does it
  localparam longint OP_CYCLES = 256 + 8;
  localparam longint ATTEMPT_CYCLES = longint'(DEPTH) * (32 * OP_CYCLES + 8) + 64;
  localparam longint RESTORE_CYCLES = longint'(DEPTH) * (3 * OP_CYCLES + 4) + 64;
  localparam longint REPAIR_CYCLES = NUM_SPARE_ROWS * (5 * OP_CYCLES + 64) + 256;

  logic in_slice;
  logic [19:0] slice_cycles;
  logic [19:0] slice_bound;

  assign in_slice = u_dut.in_slice;
  assign slice_bound = 20'((longint'(u_dut.cfg.retry) + 4) * (ATTEMPT_CYCLES + RESTORE_CYCLES) +
      2 * longint'(u_dut.cfg.timeout) + REPAIR_CYCLES + 2 * OP_CYCLES);

  always @(posedge clk) begin
    if (!rst_n || !in_slice) slice_cycles <= '0;
    else if (!(u_dut.state_r == ONL_REPAIR && fuse_busy)) slice_cycles <= slice_cycles + 1'b1;
  end

  // Progress of the slice as one rank that grows with every step the
  // engine takes: the attempt (aborts plus runs), the phase of the attempt,
  // and the place of the sequencer or of the soft repair within the phase.
  // No place is held for PLACE_CYCLES counted cycles, so the slice has
  // lasted at most PLACE_CYCLES times its rank plus the time in its place.
  localparam int unsigned PLACE_CYCLES = 11;
  localparam int unsigned STAGES = 7;
  localparam int unsigned WORD_SPAN = 1 + MAX_OPS * STAGES;
  localparam int unsigned PASS_SPAN = 8 * DEPTH * WORD_SPAN;
  localparam int unsigned RWORD_SPAN = 1 + 2 * STAGES;
  localparam int unsigned RESTORE_SPAN = DEPTH * RWORD_SPAN;
  localparam int unsigned LOOP_SPAN = 20;
  localparam int unsigned REPAIR_SPAN = 6 + (NUM_SPARE_ROWS + 1) * LOOP_SPAN + 3;
  localparam int unsigned AT_LOCK = RESTORE_SPAN;
  localparam int unsigned AT_BEGIN = AT_LOCK + 1;
  localparam int unsigned AT_PIN = AT_BEGIN + 1;
  localparam int unsigned AT_PRED = AT_PIN + 4;
  localparam int unsigned AT_TEST = AT_PRED + PASS_SPAN;
  localparam int unsigned AT_RESTORE = AT_TEST + PASS_SPAN;
  localparam int unsigned AT_CHECK = AT_RESTORE + RESTORE_SPAN;
  localparam int unsigned AT_REPAIR = AT_CHECK + 1;
  localparam int unsigned AT_END = AT_REPAIR + REPAIR_SPAN;
  localparam int unsigned AT_END_PIN = AT_END + 1;
  localparam int unsigned AT_RELEASE = AT_END_PIN + 4;
  localparam int unsigned ATTEMPT_SPAN = AT_RELEASE + 1;

  logic [2:0] stage;
  logic [19:0] place;
  logic [19:0] rank;
  logic [19:0] rank_q;
  logic [4:0] attempt;
  logic [4:0] held;
  logic [2:0] bad_count;

  always @(*) begin
    case (u_dut.u_seq.seq_r)
      3'd0: stage = 3'd0;
      3'd1: stage = 3'd1;
      3'd2: stage = 3'd2 + 3'(u_dut.u_seq.readback_r);
      3'd3: stage = 3'd4;
      3'd4: stage = 3'd5;
      default: stage = 3'd6;
    endcase
    bad_count = 3'(u_dut.u_repair.bad_r[0]) + 3'(u_dut.u_repair.bad_r[1]) +
        3'(u_dut.u_repair.bad_r[2]) + 3'(u_dut.u_repair.bad_r[3]);
  end

  function automatic logic [19:0] word_place(input logic [19:0] word, input int unsigned span);
    if (u_dut.u_seq.seq_r == 3'd0) return word * span;
    return word * span + 1 + 20'(u_dut.u_seq.opi_r) * STAGES + 20'(stage);
  endfunction

  function automatic logic [19:0] repair_place();
    logic [19:0] loop_base;
    loop_base = 6 + 20'(bad_count) * LOOP_SPAN;
    case (u_dut.u_repair.state_r)
      4'd0: return u_dut.u_repair.done_r ? 20'(REPAIR_SPAN - 1) : 20'd0;
      4'd1: return 20'd1;
      4'd2: return 20'd2;
      4'd3: return (u_dut.state_r == ONL_LOCK) ? 20'd4 : u_dut.locked ? 20'd5 : 20'd3;
      4'd5: return loop_base;
      4'd6: return loop_base + 1 + 20'(u_dut.u_repair.step_r);
      4'd7: return loop_base + 6;
      4'd8: return loop_base + 7 + 20'(u_dut.u_repair.settle_r);
      4'd9: return loop_base + 10 + 20'(u_dut.u_repair.phase_r) * 5 + 20'(u_dut.u_repair.step_r);
      4'd4: return 20'(REPAIR_SPAN - 3);
      default: return 20'(REPAIR_SPAN - 2);
    endcase
  endfunction

  always @(*) begin
    logic [19:0] word;
    logic [19:0] restore_word;
    word = (20'(u_dut.u_seq.elem_r) * DEPTH) +
        (u_dut.u_seq.tel.down ? 20'(DEPTH - 1) - 20'(u_dut.u_seq.addr_r) : 20'(u_dut.u_seq.addr_r));
    restore_word = 20'(u_dut.u_seq.addr_r);
    attempt = 5'(u_dut.attempts_r) + 5'(u_dut.run_r);
    case (u_dut.state_r)
      ONL_LOCK:
      place = (u_dut.lock_return_r == ONL_REPAIR) ? 20'(AT_REPAIR) + repair_place() : 20'(AT_LOCK);
      ONL_BEGIN: place = AT_BEGIN;
      ONL_PIN_WB:
      place = ((u_dut.wb_return_r == ONL_RELEASE) ? 20'(AT_END_PIN) : 20'(AT_PIN)) +
          20'(u_dut.u_seq.wb_step_r);
      ONL_PRED: place = 20'(AT_PRED) + word_place(word, WORD_SPAN);
      ONL_TEST: place = 20'(AT_TEST) + word_place(word, WORD_SPAN);
      ONL_RESTORE:
      place = ((u_dut.why_r == 1'b0 && !stop) ? 20'd0 : 20'(AT_RESTORE)) +
          word_place(restore_word, RWORD_SPAN);
      ONL_CHECK: place = AT_CHECK;
      ONL_REPAIR: place = 20'(AT_REPAIR) + repair_place();
      ONL_END: place = AT_END;
      default: place = AT_RELEASE;
    endcase
    rank = 20'(attempt) * ATTEMPT_SPAN + place;
  end

  logic counted;
  logic [4:0] held_next;

  assign counted = !(u_dut.state_r == ONL_REPAIR && fuse_busy);
  assign held = (rank != rank_q) ? '0 : held_next;

  always @(posedge clk) begin
    rank_q <= rank;
    if (!rst_n || !in_slice) held_next <= '0;
    else if (held != '1) held_next <= held + 5'(counted);
    else held_next <= held;
  end

  // Lemmas that carry the induction, each a fact of every reachable state
  logic in_attempt;
  logic in_ending;
  logic repair_owned;
  logic progress_ok;
  logic codes_ok;
  logic lock_ok;
  logic seq_ok;
  logic repair_ok;
  logic held_ok;
  logic migrate_ok;

  assign in_attempt = u_dut.state_r == ONL_BEGIN || u_dut.state_r == ONL_PRED ||
      u_dut.state_r == ONL_TEST || u_dut.state_r == ONL_RESTORE || u_dut.state_r == ONL_CHECK ||
      (u_dut.state_r == ONL_PIN_WB && u_dut.wb_return_r == ONL_PRED);
  assign in_ending = u_dut.state_r == ONL_END || u_dut.state_r == ONL_RELEASE ||
      (u_dut.state_r == ONL_PIN_WB && u_dut.wb_return_r == ONL_RELEASE);
  assign repair_owned = u_dut.state_r == ONL_REPAIR ||
      (u_dut.state_r == ONL_LOCK && u_dut.lock_return_r == ONL_REPAIR);
  assign lemmas_ok = !(started && rst_n) ||
      (progress_ok && codes_ok && lock_ok && seq_ok && repair_ok && held_ok && migrate_ok);

  always @(*) begin
    // Progress within the slice
    progress_ok = 1'b1;
    if (func_en && in_slice) begin
      progress_ok = 32'(slice_cycles) <= PLACE_CYCLES * 32'(rank) + 32'(held) &&
          held < PLACE_CYCLES && attempt <= 5'(u_dut.cfg.retry) + 5'd3 && place < ATTEMPT_SPAN;
    end

    // State codes in range
    codes_ok = u_dut.state_r <= ONL_RELEASE && u_dut.u_seq.seq_r <= 3'd5 &&
        u_dut.u_seq.addr_r < ROW_W'(DEPTH) && u_dut.u_seq.opi_r < 3'(MAX_OPS) &&
        u_dut.u_repair.state_r <= 4'd10 && u_dut.u_repair.step_r <= 3'd4 &&
        (u_dut.u_repair.state_r != 4'd8 || u_dut.u_repair.settle_r <= 2'd2) &&
        u_dut.u_lock.quiet_r <= 2'd2 &&
        (u_dut.lock_return_r == ONL_BEGIN || u_dut.lock_return_r == ONL_REPAIR) &&
        (u_dut.wb_return_r == ONL_PRED || u_dut.wb_return_r == ONL_RELEASE) &&
        (!in_attempt || u_dut.lock_return_r == ONL_BEGIN);

    // Migration idle
    migrate_ok = !u_dut.mig_cmd.valid && !u_dut.migrating_r && !u_dut.closing_r &&
        u_dut.u_migrate.state_r == 3'd0 && !u_dut.u_migrate.close_r &&
        !u_dut.u_migrate.load_r && !u_dut.u_migrate.switch_r && !u_dut.u_migrate.done_r &&
        !u_dut.u_migrate.irq_r;

    // Retries and the lock. Without the lock an attempt starts only below
    // the retry limit, and a request without the lock is only waited for or
    // being ended.
    lock_ok = (u_dut.attempts_r <= u_dut.cfg.retry || !func_en) &&
        (!u_dut.locked || (lock_gnt_q && lock_req_q && u_dut.u_lock.req_r)) &&
        (u_dut.locked || u_dut.attempts_r < u_dut.cfg.retry ||
         !((in_attempt && u_dut.state_r != ONL_RESTORE) ||
           (u_dut.state_r == ONL_RESTORE && u_dut.why_r))) &&
        (!u_dut.u_lock.req_r || u_dut.locked || u_dut.state_r == ONL_LOCK || in_ending) &&
        (in_slice || (!u_dut.u_lock.req_r && !u_dut.locked));

    // Sequencer within a pass, a restore and a write-back
    seq_ok = 1'b1;
    if (u_dut.u_seq.seq_r != 3'd0) begin
      if (u_dut.state_r == ONL_RESTORE) seq_ok &= u_dut.u_seq.opi_r <= 3'd1;
      if (u_dut.state_r == ONL_PRED || u_dut.state_r == ONL_TEST) begin
        seq_ok &= u_dut.u_seq.opi_r < u_dut.u_seq.tel.num_ops;
      end
    end
    if (u_dut.state_r == ONL_PIN_WB && u_dut.wb_return_r == ONL_PRED) begin
      seq_ok &= u_dut.u_seq.seq_r == 3'd0 && u_dut.u_seq.elem_r == '0 &&
          u_dut.u_seq.addr_r == '0 && !u_dut.u_seq.readback_r;
    end
    if (u_dut.state_r == ONL_PRED) begin
      seq_ok &= !u_dut.u_seq.readback_r && !(u_dut.u_seq.seq_r == 3'd2 && cmd.op_write);
    end

    // Soft repair: idle in an attempt, or finishing an abandoned repair,
    // and in its own states only while the slice is in a repair
    repair_ok = 1'b1;
    if (in_attempt || (u_dut.state_r == ONL_LOCK && u_dut.lock_return_r == ONL_BEGIN)) begin
      repair_ok &= u_dut.u_repair.state_r == 4'd0 ||
          (u_dut.u_repair.state_r == 4'd10 && u_dut.u_repair.abandoned_r);
    end
    if (!in_slice || in_ending) begin
      repair_ok &= u_dut.u_repair.state_r == 4'd0 || u_dut.u_repair.state_r == 4'd3 ||
          u_dut.u_repair.state_r == 4'd10;
    end
    if (u_dut.state_r == ONL_LOCK && u_dut.lock_return_r == ONL_REPAIR) begin
      repair_ok &= u_dut.u_repair.state_r == 4'd3;
    end
    if (u_dut.state_r == ONL_REPAIR && u_dut.u_repair.state_r == 4'd0) begin
      repair_ok &= u_dut.repair_start_r || u_dut.u_repair.done_r;
    end
    if (repair_owned && !(u_dut.state_r == ONL_REPAIR && u_dut.repair_start_r)) begin
      repair_ok &= !u_dut.u_repair.abandoned_r;
    end
    if (u_dut.u_repair.state_r >= 4'd6 && u_dut.u_repair.state_r <= 4'd9) begin
      repair_ok &= !u_dut.u_repair.bad_r[u_dut.u_repair.new_r];
    end
  end

  // Places that wait: for the port, the image, the lock or the release
  logic seq_wait;
  logic repair_wait;
  logic dwell_ok;

  assign seq_wait = (u_dut.u_seq.seq_r == 3'd2 &&
                     (u_dut.state_r == ONL_PRED || u_dut.state_r == ONL_TEST ||
                      u_dut.state_r == ONL_RESTORE)) ||
      (u_dut.state_r == ONL_PIN_WB && u_dut.u_seq.wb_step_r == 2'd2);
  assign repair_wait = u_dut.state_r == ONL_REPAIR &&
      ((u_dut.u_repair.state_r == 4'd6 && u_dut.u_repair.step_r == 3'd1) ||
       (u_dut.u_repair.state_r == 4'd9 &&
        (u_dut.u_repair.step_r == 3'd1 || u_dut.u_repair.step_r == 3'd2)));

  always @(*) begin
    dwell_ok = 1'b1;
    if (in_slice) begin
      if (seq_wait) dwell_ok = 5'(wait_count) >= held && cmd.op_valid;
      if (repair_wait) begin
        dwell_ok = (cmd.op_valid && 5'(wait_count) + 5'd1 >= held) ||
            (u_dut.repair_op.valid && held == '0);
      end
      if (seq_wait && u_dut.state_r != ONL_PIN_WB && u_dut.u_seq.readback_r) begin
        dwell_ok = dwell_ok && !cmd.op_write;
      end
      if (u_dut.state_r == ONL_REPAIR && u_dut.u_repair.state_r == 4'd1) begin
        dwell_ok = img_req.valid && !img_req.write && held <= 5'd1;
      end
      if (u_dut.state_r == ONL_REPAIR && u_dut.u_repair.state_r == 4'd2) begin
        dwell_ok = img_read != '0 && held <= 5'd1;
      end
      if (u_dut.state_r == ONL_REPAIR && u_dut.u_repair.state_r == 4'd10) begin
        dwell_ok = (held == '0 ||
                   (img_req.valid && img_req.write && (held == 5'd1 || img_wait != '0))) &&
            held <= 5'd2;
      end
      if (u_dut.state_r == ONL_LOCK) begin
        dwell_ok = u_dut.u_lock.req_r ? held <= 5'd4 + 5'(u_dut.u_lock.cnt_r) &&
            u_dut.u_lock.cnt_r < u_dut.cfg.timeout : held <= 5'd3;
      end
      if (u_dut.state_r == ONL_RELEASE) dwell_ok = held <= 5'd2;
      if (u_dut.state_r == ONL_BEGIN || u_dut.state_r == ONL_CHECK || u_dut.state_r == ONL_END) begin
        dwell_ok = held == '0;
      end
    end
  end

  assign held_ok = wait_count <= u_dut.cfg.starve && dwell_ok;

  assign bound_ok = !(started && rst_n && func_en) || slice_cycles <= slice_bound;

endmodule
