// Online test engine of the field build, shared by all banks. It takes one
// data array at a time from the enable mask, runs a prediction pass and a
// transparent March test pass through that bank's online port, and compares
// the two MISR signatures. A located failure is retested twice, and a hard
// one is soft-repaired under the way lock by the soft repair sequencer. Write
// hits abort and restore the slice, and after the retry limit the way lock
// keeps the device's writes away. A way that soft repair cannot save, or one
// that software names, migrates to its pair's spare array: the spare is
// tested, the way copied into it under the lock, and the map switched.
module cnm_online
  import cnm_pkg::*;
  import cnm_online_pkg::*;
#(
    parameter int unsigned DEPTH = DAT_ROWS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Subsystem state
    input logic i_func_en,
    input logic i_poweron_done,
    input logic i_fuse_busy,
    input logic i_not_nominal,

    // Offline command waiting for the end of the slice
    input  logic i_stop,
    input  logic i_hold,
    input  logic i_reload,
    output logic o_idle,

    // Register block
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Online ports of the banks
    output onl_cmd_t                 o_cmd,
    input  onl_rsp_t [NUM_BANKS-1:0] i_rsp,

    // Way lock
    output lock_req_t [NUM_BANKS-1:0] o_lock_req,
    input  logic      [NUM_BANKS-1:0] i_lock_gnt,

    // Soft repair and migration
    input  spare_map_t  [NUM_SPARE_ARRAYS-1:0] i_spare_map,
    input  spare_entry_t [NUM_SPARE_ARRAYS-1:0][NUM_SPARE_ROWS-1:0] i_spare_entries,
    input  logic        [NUM_SPARE_ARRAYS-1:0] i_spare_usable,
    output entry_load_t                        o_entry_load,
    output img_req_t                           o_img_req,
    input  img_rsp_t                           i_img_rsp,

    // Interrupt events, one-cycle pulses
    output logic o_irq_repair,
    output logic o_irq_error
);

  typedef enum logic [1:0] {
    RUN_MAIN    = 2'd0,
    RUN_LOCATE  = 2'd1,
    RUN_RETEST1 = 2'd2,
    RUN_RETEST2 = 2'd3
  } run_e;

  typedef enum logic {
    WHY_ABORT = 1'b0,
    WHY_STOP  = 1'b1
  } restore_why_e;

  // Register block
  onl_cfg_t cfg;
  logic [NUM_DAT_ARRAYS-1:0] init;
  logic [15:0] status;
  logic slice_done_r;
  logic abort_pulse_r;
  logic log_valid_r;
  log_entry_t log_r;
  mig_cmd_t mig_cmd;
  logic mig_take;
  logic [2:0] mig_status;

  cnm_online_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (i_reg_req),
      .o_reg_rsp     (o_reg_rsp),
      .o_cfg         (cfg),
      .i_status      (status),
      .i_slice_done  (slice_done_r),
      .i_abort       (abort_pulse_r),
      .i_log_valid   (log_valid_r),
      .i_log         (log_r),
      .o_mig_cmd     (mig_cmd),
      .i_mig_take    (mig_take),
      .i_mig_status  (mig_status),
      .i_poweron_done(i_poweron_done),
      .i_func_en     (i_func_en),
      .i_reload      (i_reload),
      .o_init        (init)
  );

  // Slice state
  onl_state_e state_r;
  onl_state_e lock_return_r;
  onl_state_e wb_return_r;
  run_e run_r;
  restore_why_e why_r;
  logic [BANK_W-1:0] bank_r;
  logic [WAY_W-1:0] way_r;
  logic [DAT_ARRAY_W-1:0] cand_r;
  logic [23:0] interval_cnt_r;
  logic [1:0] alg_r;

  // Pinned word. The same registers hold the true word of an engine write
  // until its read-back compares (held_r), so reads of that word never see
  // cells that did not take the write.
  logic pin_valid_r;
  logic held_r;
  logic [ROW_W-1:0] pin_addr_r;
  logic [DAT_BITS-1:0] pin_r;
  logic held_open;

  // Results of the runs
  logic located_r;
  logic [ROW_W-1:0] fail_addr_r;
  logic [ROW_W-1:0] retest_addr_r;
  logic [MISR_W-1:0] diff1_r;

  // Retries and lock
  logic [3:0] attempts_r;
  logic lock_req;
  logic locked;
  logic lock_gnt;
  logic timeout;

  // Port bus
  pcmd_t pcmd_r;
  onl_op_t op_r;

  // Soft repair sequencer
  logic repair_start_r;
  logic repair_done;
  logic repair_ok;
  logic repair_lock_wanted;
  logic repair_lock_drop;
  onl_op_t repair_op;
  logic repair_pin;
  logic [DAT_BITS-1:0] repair_pin_data;
  entry_load_t repair_load;
  img_req_t repair_img_req;
  logic repair_irq;

  // Migration
  logic migrating_r;
  logic closing_r;
  logic [1:0] mig_step_r;
  logic [PAIR_W-1:0] pair;
  logic replaced;
  logic can_migrate;
  logic mig_start;
  logic mig_test_load;
  logic mig_switch;
  logic mig_close;
  logic mig_bad;
  logic mig_ready;
  logic [ROW_W-1:0] mig_refuse;
  logic mig_holds;
  logic mig_done;
  entry_load_t mig_load;
  img_req_t mig_img_req;
  logic mig_irq;

  onl_rsp_t rsp;
  logic done;
  logic dropped;
  logic hit_q;
  logic [DAT_BITS-1:0] rd_q;
  logic in_slice;
  logic main_run;
  logic retry_locked;
  logic lock_abandon;
  logic lock_release;

  assign rsp = i_rsp[bank_r];
  assign done = op_r.valid && rsp.done;
  assign dropped = done && rsp.dropped;
  assign in_slice = (state_r != ONL_IDLE) && (state_r != ONL_WAIT);
  assign main_run = (run_r == RUN_MAIN) || (run_r == RUN_LOCATE);
  assign retry_locked = !locked && (attempts_r >= cfg.retry);

  // Held word window, opened by a test-pass or restore write that the port
  // took. A pinned word covers its own address, and a second word is not held.
  assign held_open = (state_r == ONL_TEST || state_r == ONL_RESTORE) && done && !dropped &&
      op_r.write && !pin_valid_r && !held_r;

  // A stop withdraws a lock request unless a soft repair waits for the lock
  assign lock_abandon = i_stop && (lock_return_r != ONL_REPAIR);
  // A soft repair that gave up hands its lock back before the migration
  assign lock_release = state_r == ONL_RELEASE || (state_r == ONL_REPAIR && repair_lock_drop) ||
      (state_r == ONL_LOCK && lock_abandon) || state_r == ONL_MAP;

  // March sequencing of the passes and the restore
  logic seq_pcmd_set;
  pcmd_t seq_pcmd;
  logic seq_op_set;
  onl_op_t seq_op;
  logic seq_op_drop;
  logic seq_pin_set;
  logic [ROW_W-1:0] seq_pin_addr;
  logic [DAT_BITS-1:0] seq_pin_data;
  logic seq_held_end;
  logic seq_rb_fail;
  logic seq_hash_fail;
  logic [ROW_W-1:0] seq_addr;
  logic seq_pass_end;
  logic seq_restore_end;
  logic seq_wb_end;
  logic [MISR_W-1:0] sig_diff;

  cnm_online_seq #(
      .DEPTH(DEPTH)
  ) u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_func_en    (i_func_en),
      .i_state      (state_r),
      .i_stop       (i_stop || closing_r),
      .i_alg        (alg_r),
      .i_main_run   (main_run),
      .i_retest_addr(retest_addr_r),
      .i_pin_valid  (pin_valid_r),
      .i_held_valid (held_r),
      .i_pin_addr   (pin_addr_r),
      .i_pin_data   (pin_r),
      .i_pcmd       (pcmd_r),
      .i_op_write   (op_r.write),
      .i_op_addr    (op_r.addr),
      .i_in_slice   (in_slice),
      .i_wr_hit     (rsp.wr_hit),
      .i_wr_current (rsp.wr_current),
      .i_wr_addr    (rsp.wr_addr),
      .i_port_rdata (rsp.rdata),
      .i_done       (done),
      .i_dropped    (dropped),
      .o_hit        (hit_q),
      .o_rdata      (rd_q),
      .o_pcmd_set   (seq_pcmd_set),
      .o_pcmd       (seq_pcmd),
      .o_op_set     (seq_op_set),
      .o_op         (seq_op),
      .o_op_drop    (seq_op_drop),
      .o_pin_set    (seq_pin_set),
      .o_pin_addr   (seq_pin_addr),
      .o_pin_data   (seq_pin_data),
      .o_held_end   (seq_held_end),
      .o_rb_fail    (seq_rb_fail),
      .o_hash_fail  (seq_hash_fail),
      .o_addr       (seq_addr),
      .o_pass_end   (seq_pass_end),
      .o_restore_end(seq_restore_end),
      .o_wb_end     (seq_wb_end),
      .o_sig_diff   (sig_diff)
  );

  // Way lock
  cnm_online_lock u_lock (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_func_en (i_func_en),
      .i_bank    (bank_r),
      .i_way     (way_r),
      .i_wait    (state_r == ONL_LOCK && !lock_abandon),
      .i_release (lock_release),
      .i_timeout (cfg.timeout),
      .o_req     (lock_req),
      .o_locked  (locked),
      .o_gnt     (lock_gnt),
      .o_timeout (timeout),
      .o_lock_req(o_lock_req),
      .i_lock_gnt(i_lock_gnt)
  );

  // Migration decisions. The way is replaced when its pair's live map names
  // it, and a slice of it then tests the spare. A soft repair that gives up
  // migrates when the pair's spare is unmapped and usable.
  assign pair = bank_r[BANK_W-1:1];
  assign replaced = i_spare_map[pair].valid && i_spare_map[pair].bank == bank_r[0] &&
      i_spare_map[pair].way == way_r;
  assign can_migrate = !i_stop && !i_spare_map[pair].valid && i_spare_usable[pair];
  assign mig_take = i_func_en && mig_cmd.valid && !i_stop && !i_hold && !i_not_nominal &&
      (state_r == ONL_IDLE || state_r == ONL_WAIT);

  always_comb begin
    mig_start = mig_take || (state_r == ONL_REPAIR && repair_done && !repair_ok && can_migrate);
    mig_test_load = 1'b0;
    mig_switch = 1'b0;
    mig_close = 1'b0;
    mig_bad = 1'b0;
    if (!closing_r) begin
      case (state_r)
        ONL_MAP: begin
          mig_close = i_stop || (mig_ready && mig_refuse != '0);
          mig_test_load = !i_stop && mig_ready && mig_refuse == '0;
        end
        ONL_SPARE, ONL_COPY: begin
          mig_bad = !i_stop && seq_pass_end && sig_diff != '0;
          mig_close = i_stop || mig_bad;
          mig_switch = state_r == ONL_COPY && !i_stop && seq_pass_end && sig_diff == '0;
        end
        ONL_LOCK: begin
          mig_close = lock_return_r == ONL_COPY &&
              (lock_abandon || (!(lock_req && lock_gnt) && lock_req && timeout));
        end
        default: ;
      endcase
    end
  end

  cnm_online_migrate u_migrate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n && i_func_en),
      .i_start       (mig_start),
      .i_test_load   (mig_test_load),
      .i_switch      (mig_switch),
      .i_close       (mig_close),
      .i_bad         (mig_bad),
      .i_bank        (bank_r),
      .i_way         (way_r),
      .i_spare_usable(i_spare_usable),
      .i_spare_entries(i_spare_entries[pair]),
      .o_ready       (mig_ready),
      .o_refuse      (mig_refuse),
      .o_holds       (mig_holds),
      .o_done        (mig_done),
      .o_entry_load  (mig_load),
      .o_img_req     (mig_img_req),
      .i_img_rsp     (i_img_rsp),
      .o_irq_repair  (mig_irq)
  );

  // Slice sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_func_en) begin
      state_r <= ONL_IDLE;
      lock_return_r <= ONL_BEGIN;
      wb_return_r <= ONL_PRED;
      run_r <= RUN_MAIN;
      why_r <= WHY_ABORT;
      bank_r <= '0;
      way_r <= '0;
      cand_r <= '0;
      interval_cnt_r <= '0;
      alg_r <= ONL_ALG_RESET;
      pin_valid_r <= 1'b0;
      held_r <= 1'b0;
      located_r <= 1'b0;
      attempts_r <= '0;
      repair_start_r <= 1'b0;
      migrating_r <= 1'b0;
      closing_r <= 1'b0;
      // The last migration's step stays readable through an offline session
      if (!i_rst_n) begin
        mig_step_r <= '0;
      end
      pcmd_r <= port_cmd(i_rst_n ? PCMD_END : PCMD_NONE, '0, 1'b0, 1'b0, 1'b0);
      op_r.valid <= 1'b0;
      log_valid_r <= 1'b0;
      slice_done_r <= 1'b0;
      abort_pulse_r <= 1'b0;
    end else begin
      pcmd_r.cmd <= PCMD_NONE;
      log_valid_r <= 1'b0;
      slice_done_r <= 1'b0;
      abort_pulse_r <= 1'b0;
      repair_start_r <= 1'b0;

      if (done) begin
        op_r.valid <= 1'b0;
      end

      // Held word window
      if (held_open) begin
        held_r <= 1'b1;
        pin_addr_r <= op_r.addr;
        pin_r <= seq_pin_data;
      end
      if (seq_held_end || seq_pin_set) begin
        held_r <= 1'b0;
      end

      // The device's writes keep the pinned or held word current
      if (in_slice && rsp.wr_hit && (pin_valid_r || held_r) && rsp.wr_addr == pin_addr_r) begin
        pin_r <= rsp.wr_data;
      end

      // Requests of the sequencer
      if (seq_pcmd_set) begin
        pcmd_r <= seq_pcmd;
      end
      if (seq_op_set) begin
        op_r <= seq_op;
      end
      if (seq_op_drop) begin
        op_r.valid <= 1'b0;
      end
      // A failed read-back of the held word pins it with the value it holds,
      // which may already be a device write newer than the engine's copy
      if (seq_pin_set) begin
        pin_valid_r <= 1'b1;
        pin_addr_r  <= seq_pin_addr;
        if (!held_r || seq_pin_addr != pin_addr_r) begin
          pin_r <= seq_pin_data;
        end
      end

      // A migration by command starts between slices, with no pinned word
      if (mig_take) begin
        bank_r <= mig_cmd.bank;
        way_r <= mig_cmd.way;
        pin_valid_r <= 1'b0;
        pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
      end
      if (mig_start) begin
        migrating_r <= 1'b1;
        mig_step_r <= '0;
        state_r <= ONL_MAP;
      end

      // Ending steps write the map word back first, and the entry prepared
      // here goes into the log once that write is granted
      if (mig_close) begin
        closing_r <= 1'b1;
      end

      case (state_r)
        ONL_IDLE: begin
          if (cfg.enable && !mig_take) begin
            state_r <= ONL_WAIT;
            interval_cnt_r <= '0;
          end
        end

        // Interval and slice selection, one candidate array per cycle
        ONL_WAIT: begin
          if (interval_cnt_r < cfg.interval) begin
            interval_cnt_r <= interval_cnt_r + 1'b1;
          end
          if (mig_take) begin
            // the migration is taken instead
          end else if (!cfg.enable) begin
            state_r <= ONL_IDLE;
          end else if (!cfg.mask[cand_r]) begin
            cand_r <= cand_r + 1'b1;
          end else if (interval_cnt_r >= cfg.interval && !i_stop && !i_hold && !i_not_nominal) begin
            cand_r <= cand_r + 1'b1;
            interval_cnt_r <= '0;
            bank_r <= cand_r[DAT_ARRAY_W-1-:BANK_W];
            way_r <= cand_r[WAY_W-1:0];
            if (!init[cand_r]) begin
              log_valid_r <= 1'b1;
              log_r <= '{kind: LOG_NOT_INIT, id: cand_r, addr: '0};
            end else begin
              alg_r <= cfg.alg;
              attempts_r <= '0;
              pin_valid_r <= 1'b0;
              run_r <= RUN_MAIN;
              lock_return_r <= ONL_BEGIN;
              state_r <= (cfg.retry == '0) ? ONL_LOCK : ONL_BEGIN;
            end
          end
        end

        // Way lock
        ONL_LOCK: begin
          if (mig_close) begin
            state_r <= ONL_COPY;
            log_r <= '{
                kind: lock_abandon ? LOG_MIGRATE_STOPPED : LOG_LOCK_TIMEOUT,
                id: {bank_r, way_r},
                addr: lock_abandon ? ROW_W'(2) : '0
            };
          end else if (lock_abandon) begin
            state_r <= ONL_END;
          end else if (lock_req && lock_gnt) begin
            state_r <= lock_return_r;
            pcmd_r  <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          end else if (lock_req && timeout) begin
            log_valid_r <= 1'b1;
            log_r <= '{
                kind: LOG_LOCK_TIMEOUT,
                id: {bank_r, way_r},
                addr: (lock_return_r == ONL_REPAIR) ? retest_addr_r : '0
            };
            state_r <= ONL_END;
          end
        end

        // Start of a run: every word in true polarity, signatures cleared
        ONL_BEGIN: begin
          pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          located_r <= located_r && !main_run;
          wb_return_r <= ONL_PRED;
          if (i_stop) begin
            state_r <= ONL_END;
          end else if (!main_run && pin_valid_r) begin
            state_r <= ONL_PIN_WB;
          end else begin
            state_r <= ONL_PRED;
          end
        end

        // Prediction and test passes
        ONL_PRED, ONL_TEST: begin
          if (hit_q) begin
            attempts_r <= attempts_r + 1'b1;
            abort_pulse_r <= 1'b1;
            if (state_r == ONL_TEST) begin
              state_r <= ONL_RESTORE;
              why_r   <= WHY_ABORT;
            end else begin
              state_r <= (!locked && attempts_r + 4'd1 >= cfg.retry) ? ONL_LOCK : ONL_BEGIN;
            end
          end else if (i_stop) begin
            // Stop for an offline command: a test pass is restored first
            state_r <= (state_r == ONL_TEST) ? ONL_RESTORE : ONL_END;
            why_r   <= WHY_ABORT;
          end else if (seq_rb_fail && main_run) begin
            located_r <= 1'b1;
            fail_addr_r <= pin_valid_r ? pin_addr_r : seq_addr;
            state_r <= ONL_RESTORE;
            why_r <= WHY_STOP;
          end else if (seq_hash_fail && !located_r) begin
            located_r   <= 1'b1;
            fail_addr_r <= seq_addr;
          end else if (seq_pass_end) begin
            state_r <= (state_r == ONL_PRED) ? ONL_TEST : ONL_CHECK;
          end
        end

        ONL_RESTORE: begin
          if (seq_restore_end) begin
            if (i_stop) begin
              state_r <= ONL_END;
            end else if (why_r == WHY_ABORT) begin
              state_r <= retry_locked ? ONL_LOCK : ONL_BEGIN;
            end else begin
              state_r <= ONL_CHECK;
            end
          end
        end

        // Signature compare and the decision of each run
        ONL_CHECK: begin
          if (i_stop) begin
            state_r <= ONL_END;
          end else if (main_run && located_r) begin
            retest_addr_r <= fail_addr_r;
            run_r <= RUN_RETEST1;
            state_r <= ONL_BEGIN;
          end else if (run_r == RUN_MAIN && sig_diff != '0) begin
            run_r   <= RUN_LOCATE;
            state_r <= ONL_BEGIN;
          end else if (main_run) begin
            log_valid_r <= (run_r == RUN_LOCATE);
            log_r <= '{kind: LOG_UNLOCATED, id: {bank_r, way_r}, addr: '0};
            state_r <= ONL_END;
          end else if (run_r == RUN_RETEST1) begin
            diff1_r <= sig_diff;
            run_r   <= RUN_RETEST2;
            state_r <= ONL_BEGIN;
          end else if (sig_diff == diff1_r && diff1_r != '0) begin
            state_r <= ONL_REPAIR;
            repair_start_r <= 1'b1;
            pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          end else begin
            log_valid_r <= 1'b1;
            log_r <= '{kind: LOG_TRANSIENT, id: {bank_r, way_r}, addr: retest_addr_r};
            state_r <= ONL_END;
          end
        end

        // Pinned word write-back
        ONL_PIN_WB: begin
          if (seq_wb_end) begin
            state_r <= wb_return_r;
            pin_valid_r <= pin_valid_r && (wb_return_r != ONL_RELEASE);
          end
        end

        ONL_REPAIR: begin
          if (repair_lock_wanted && !locked) begin
            state_r <= ONL_LOCK;
            lock_return_r <= ONL_REPAIR;
          end
          if (repair_op.valid) begin
            op_r <= repair_op;
          end
          if (repair_pin) begin
            pin_valid_r <= 1'b1;
            pin_addr_r <= retest_addr_r;
            pin_r <= repair_pin_data;
          end
          if (repair_done && mig_start) begin
            // the pinned word stays, and no UNREPAIRABLE entry is written
          end else if (repair_done) begin
            log_valid_r <= 1'b1;
            state_r <= ONL_END;
            if (repair_ok) begin
              pin_valid_r <= 1'b0;
              log_r <= '{kind: LOG_REPAIRED, id: {bank_r, way_r}, addr: retest_addr_r};
            end else begin
              log_r <= '{kind: LOG_UNREPAIRABLE, id: {bank_r, way_r}, addr: retest_addr_r};
            end
          end
        end

        // Migration step 0: the map word. The lock of a soft repair that
        // gave up is released here.
        ONL_MAP: begin
          if (closing_r) begin
            if (mig_done) begin
              log_valid_r <= 1'b1;
              closing_r <= 1'b0;
              state_r <= ONL_END;
            end
          end else if (mig_close) begin
            log_r <= '{
                kind: i_stop ? LOG_MIGRATE_STOPPED : LOG_MIGRATE_REFUSED,
                id: {bank_r, way_r},
                addr: i_stop ? '0 : mig_refuse
            };
          end else if (mig_test_load) begin
            state_r <= ONL_SPARE;
            mig_step_r <= 2'd1;
          end
        end

        // Steps 1 and 2: spare test, then the copy under the lock
        ONL_SPARE, ONL_COPY: begin
          if (closing_r) begin
            if (mig_done) begin
              log_valid_r <= 1'b1;
              closing_r <= 1'b0;
              state_r <= ONL_END;
            end
          end else if (mig_close) begin
            log_r <= '{
                kind: i_stop ? LOG_MIGRATE_STOPPED : LOG_SPARE_BAD,
                id: {bank_r, way_r},
                addr: (state_r == ONL_SPARE) ? ROW_W'(1) : ROW_W'(2)
            };
          end else if (mig_switch) begin
            state_r <= ONL_SWITCH;
            mig_step_r <= 2'd3;
            log_r <= '{kind: LOG_MIGRATED, id: {bank_r, way_r}, addr: '0};
          end else if (state_r == ONL_SPARE && seq_pass_end) begin
            state_r <= ONL_LOCK;
            lock_return_r <= ONL_COPY;
            mig_step_r <= 2'd2;
          end
        end

        // Step 3: the switch load, then the map word. The pin goes with the
        // log entry, after the second cycle from the load and under the lock.
        ONL_SWITCH: begin
          if (mig_done) begin
            log_valid_r <= 1'b1;
            pin_valid_r <= 1'b0;
            state_r <= ONL_END;
          end
        end

        // End of the slice: the pinned word goes back, then the lock is
        // released and the port forgets the slice
        ONL_END: begin
          op_r.valid <= 1'b0;
          pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          wb_return_r <= ONL_RELEASE;
          state_r <= pin_valid_r ? ONL_PIN_WB : ONL_RELEASE;
        end

        default: begin  // ONL_RELEASE
          if (!lock_gnt || !lock_req) begin
            pcmd_r <= port_cmd(PCMD_END, '0, 1'b0, 1'b0, 1'b0);
            slice_done_r <= 1'b1;
            migrating_r <= 1'b0;
            state_r <= cfg.enable ? ONL_WAIT : ONL_IDLE;
            interval_cnt_r <= '0;
          end
        end
      endcase
    end
  end


  // Soft repair of the retest address
  cnm_online_repair u_repair (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n && i_func_en),
      .i_active     (state_r == ONL_REPAIR || state_r == ONL_LOCK),
      .i_start      (repair_start_r),
      .i_locked     (locked),
      .i_fuse_busy  (i_fuse_busy),
      .i_bank       (bank_r),
      .i_way        (way_r),
      .i_to_spare   (replaced),
      .i_row        (retest_addr_r),
      .i_pin_valid  (pin_valid_r),
      .i_pin        (pin_r),
      .i_done       (done),
      .i_rdata      (rd_q),
      .o_lock_wanted(repair_lock_wanted),
      .o_lock_drop  (repair_lock_drop),
      .o_done       (repair_done),
      .o_ok         (repair_ok),
      .o_op         (repair_op),
      .o_pin        (repair_pin),
      .o_pin_data   (repair_pin_data),
      .o_entry_load (repair_load),
      .o_img_req    (repair_img_req),
      .i_img_rsp    (i_img_rsp),
      .o_irq_repair (repair_irq)
  );

  // The soft repair and the migration never hold the image at once, so the
  // request of the one that is valid goes out. The map word has only its
  // low bits set.
  always_comb begin
    o_img_req = mig_img_req;
    if (repair_img_req.valid) begin
      o_img_req = repair_img_req;
    end
    o_entry_load = repair_load.valid ? repair_load : mig_load;
  end

  assign o_irq_repair = repair_irq || mig_irq;

  // Outputs
  always_comb begin
    o_cmd = '0;
    o_cmd.bank = bank_r;
    o_cmd.way = way_r;
    o_cmd.cmd = pcmd_r.cmd;
    o_cmd.ptr = pcmd_r.ptr;
    o_cmd.low_pol = pcmd_r.low;
    o_cmd.high_pol = pcmd_r.high;
    o_cmd.cur_pol = pcmd_r.cur;
    o_cmd.op_valid = op_r.valid;
    o_cmd.op_write = op_r.write;
    o_cmd.op_spare = op_r.spare;
    o_cmd.op_addr = op_r.addr;
    o_cmd.op_wdata = op_r.wdata;
    o_cmd.starve = cfg.starve;
    o_cmd.pin_valid = pin_valid_r || held_r;
    o_cmd.pin_addr = pin_addr_r;
    o_cmd.pin_data = pin_r;
  end

  assign o_idle = !in_slice;
  assign o_irq_error = log_valid_r && (log_r.kind != LOG_REPAIRED) && (log_r.kind != LOG_MIGRATED);
  assign mig_status = {mig_step_r, migrating_r};
  assign status = {2'b00, pin_valid_r, locked, in_slice, bank_r, way_r, state_r};

  // Assertions
  a_lock_req_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    lock_req && !locked |-> state_r == ONL_LOCK)
  else $error("online: lock request held outside the wait for the lock");

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    op_r.valid && !done |=> !op_r.valid || $stable(
      op_r.addr
  ) && $stable(
      op_r.write
  ))
  else $error("online: engine operation changed before it was taken");

  a_no_write_under_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked && lock_gnt |-> !rsp.wr_hit)
  else $error("online: the controller wrote the locked way");

  a_no_slice_on_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    i_stop && !in_slice |=> !in_slice)
  else $error("online: slice started while an offline command waits");

  a_no_slice_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_func_en && i_hold && !in_slice |=> !in_slice && !log_valid_r)
  else $error("online: array taken or skipped in the cycle a command was accepted");

  a_idle_not_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    i_not_nominal && !in_slice |=> !in_slice && !log_valid_r)
  else $error("online: array taken or skipped while the supply is not nominal");

  a_no_cycle_not_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_not_nominal |-> !done)
  else $error("online: engine operation taken while the supply is not nominal");

  a_irq_error_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_error |=> !o_irq_error)
  else $error("online: error interrupt longer than one cycle");

  // Migration
  a_map_loads_in_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    o_entry_load.valid && o_entry_load.map_load |-> state_r == ONL_SPARE || state_r == ONL_SWITCH)
  else $error("online: map load outside the spare test and the switch");

  a_image_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    state_r inside {ONL_SPARE, ONL_COPY, ONL_SWITCH} ||
        (state_r == ONL_LOCK && lock_return_r == ONL_COPY) |-> mig_holds || mig_done)
  else $error("online: migration step without the map word held");

  a_no_lock_in_spare_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    state_r == ONL_SPARE || (state_r == ONL_MAP && $past(
      state_r
  ) == ONL_MAP) |-> !lock_req)
  else $error("online: lock requested in step 0 or 1 of a migration");

  a_spare_ops_migrating :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    op_r.valid && op_r.spare |-> state_r == ONL_SPARE || state_r == ONL_COPY)
  else $error("online: spare operation outside a migration pass");

  a_copy_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    state_r == ONL_COPY && op_r.valid |-> locked)
  else $error("online: copy operation without the way lock");

  a_migration_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    migrating_r |-> !repair_img_req.valid && !repair_load.valid)
  else $error("online: soft repair active during a migration");

  a_pin_kept_to_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    migrating_r && $past(
      pin_valid_r
  ) && !pin_valid_r |-> $past(
      state_r
  ) inside {ONL_SWITCH, ONL_PIN_WB})
  else $error("online: pinned word dropped in the middle of a migration");

  a_pin_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pin_valid_r |-> in_slice)
  else $error("online: a word is pinned outside a slice");

  a_held_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    held_r |-> !pin_valid_r && (state_r == ONL_TEST || state_r == ONL_RESTORE))
  else $error("online: held word open outside a test pass or restore");

`ifndef SYNTHESIS
  // Largest limits of the slice. ONL_RETRY and ONL_TIMEOUT act at once, so
  // the bounds take the largest value either had since the slice started.
  logic [ 3:0] retry_max;
  logic [23:0] timeout_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !in_slice) begin
      retry_max   <= cfg.retry;
      timeout_max <= cfg.timeout;
    end else begin
      if (cfg.retry > retry_max) retry_max <= cfg.retry;
      if (cfg.timeout > timeout_max) timeout_max <= cfg.timeout;
    end
  end

  a_retry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    in_slice && !locked |-> attempts_r <= retry_max)
  else $error("online: more aborted attempts than the retry limit without the lock");

  // A slice ends within its retry bound. Each of the four runs of a slice is
  // aborted at most ONL_RETRY times in all before the lock, and a locked run
  // is never aborted. An attempt is at most its prediction and test passes,
  // with a readback per write and the wait for a stolen cycle on every
  // operation, plus a restore.
  localparam longint OP_CYCLES = 256 + 8;
  localparam longint ATTEMPT_CYCLES = longint'(DEPTH) * (32 * OP_CYCLES + 8) + 64;
  localparam longint RESTORE_CYCLES = longint'(DEPTH) * (3 * OP_CYCLES + 4) + 64;
  localparam longint REPAIR_CYCLES = NUM_SPARE_ROWS * (5 * OP_CYCLES + 64) + 256;

  longint slice_cycles;
  longint slice_bound;

  assign slice_bound = (longint'(retry_max) + 4) * (ATTEMPT_CYCLES + RESTORE_CYCLES) +
      2 * longint'(timeout_max) + REPAIR_CYCLES + 2 * OP_CYCLES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !in_slice) begin
      slice_cycles <= 0;
    end else if (!(state_r == ONL_REPAIR && i_fuse_busy)) begin
      slice_cycles <= slice_cycles + 1;
    end
  end

  a_slice_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    slice_cycles <= slice_bound)
  else $error("online: slice ran past its retry bound");
`endif

endmodule
