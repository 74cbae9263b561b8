// Online test engine of the field build, shared by all banks. It takes one
// data array at a time from the enable mask, runs a prediction pass and a
// transparent March test pass through that bank's online port, and compares
// the two MISR signatures. A located failure is retested twice, and a hard
// one is soft-repaired under the way lock by the soft repair sequencer. Write
// hits abort and restore the slice, and after the retry limit the way lock
// keeps the device's writes away.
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

    // Register block
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Online ports of the banks
    output onl_cmd_t                 o_cmd,
    input  onl_rsp_t [NUM_BANKS-1:0] i_rsp,

    // Way lock
    output lock_req_t [NUM_BANKS-1:0] o_lock_req,
    input  logic      [NUM_BANKS-1:0] i_lock_gnt,

    // Soft repair
    output entry_load_t o_entry_load,
    output img_req_t    o_img_req,
    input  img_rsp_t    i_img_rsp,

    // Interrupt events, one-cycle pulses
    output logic o_irq_repair,
    output logic o_irq_error
);

  localparam logic [ROW_W-1:0] LAST_WORD = ROW_W'(DEPTH - 1);

  typedef enum logic [1:0] {
    RUN_MAIN    = 2'd0,
    RUN_LOCATE  = 2'd1,
    RUN_RETEST1 = 2'd2,
    RUN_RETEST2 = 2'd3
  } run_e;

  typedef enum logic [2:0] {
    SQ_WORD = 3'd0,
    SQ_OP   = 3'd1,
    SQ_WAIT = 3'd2,
    SQ_DATA = 3'd3,
    SQ_PROC = 3'd4,
    SQ_NEXT = 3'd5
  } seq_e;

  typedef enum logic {
    WHY_ABORT = 1'b0,
    WHY_STOP  = 1'b1
  } restore_why_e;

  typedef struct packed {
    port_cmd_e cmd;
    logic [ROW_W-1:0] ptr;
    logic low;
    logic high;
    logic cur;
  } pcmd_t;

  function automatic pcmd_t port_cmd(input port_cmd_e cmd, input logic [ROW_W-1:0] ptr,
                                     input logic low, input logic high, input logic cur);
    return '{cmd: cmd, ptr: ptr, low: low, high: high, cur: cur};
  endfunction

  function automatic onl_op_t engine_op(input logic write, input logic [ROW_W-1:0] addr,
                                        input logic [DAT_BITS-1:0] wdata);
    return '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
  endfunction

  // Register block
  onl_cfg_t cfg;
  logic [NUM_DAT_ARRAYS-1:0] init;
  logic [15:0] status;
  logic slice_done_r;
  logic abort_pulse_r;
  logic log_valid_r;
  log_entry_t log_r;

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
      .i_poweron_done(i_poweron_done),
      .i_func_en     (i_func_en),
      .o_init        (init)
  );

  // Slice and sequencer state
  onl_state_e state_r;
  onl_state_e lock_return_r;
  onl_state_e wb_return_r;
  run_e run_r;
  seq_e seq_r;
  restore_why_e why_r;
  logic [BANK_W-1:0] bank_r;
  logic [WAY_W-1:0] way_r;
  logic [DAT_ARRAY_W-1:0] cand_r;
  logic [23:0] interval_cnt_r;
  logic [1:0] alg_r;
  logic [2:0] elem_r;
  logic [ROW_W-1:0] addr_r;
  logic [2:0] opi_r;
  logic first_word_r;
  logic readback_r;
  logic touched_r;
  logic [1:0] wb_step_r;

  // Words
  logic [DAT_BITS-1:0] hold_r;
  logic [DAT_BITS-1:0] rd_q;
  logic pin_valid_r;
  logic [ROW_W-1:0] pin_addr_r;
  logic [DAT_BITS-1:0] pin_r;

  // Results of the runs
  logic located_r;
  logic [ROW_W-1:0] fail_addr_r;
  logic [ROW_W-1:0] retest_addr_r;
  logic [MISR_W-1:0] diff1_r;

  // Retries and lock
  logic [3:0] attempts_r;
  logic lock_req_r;
  logic locked_r;
  logic [23:0] lock_cnt_r;
  logic [1:0] quiet_r;
  logic gnt_low_seen_r;
  logic lock_may_rise;

  // Port bus and the engine's copy of the port's element state
  pcmd_t pcmd_r;
  onl_op_t op_r;
  logic [ROW_W-1:0] ptr_r;
  logic low_pol_r;
  logic high_pol_r;
  logic cur_pol_r;

  // Soft repair sequencer
  logic repair_start_r;
  logic repair_done;
  logic repair_ok;
  logic repair_lock_wanted;
  onl_op_t repair_op;
  logic repair_pin;
  logic [DAT_BITS-1:0] repair_pin_data;

  onl_rsp_t rsp;
  logic done;
  logic dropped;
  logic done_rd_q;
  logic hit_q;
  logic current_q;
  logic [ROW_W-1:0] hit_addr_q;
  telem_t tel;
  march_op_e op;
  logic in_slice;
  logic main_run;
  logic compact;
  logic pin_here;
  logic timeout;
  logic last_addr;
  logic retry_locked;
  logic [DAT_BITS-1:0] val;
  logic [DAT_BITS-1:0] expect_rb;

  assign rsp = i_rsp[bank_r];
  assign done = op_r.valid && rsp.done;
  assign dropped = done && rsp.dropped;
  assign tel = transparent_elem(alg_r, elem_r);
  assign op = tel.ops[opi_r];
  assign in_slice = (state_r != ONL_IDLE) && (state_r != ONL_WAIT);
  assign main_run = (run_r == RUN_MAIN) || (run_r == RUN_LOCATE);
  assign compact = main_run || (addr_r == retest_addr_r);
  assign pin_here = pin_valid_r && (pin_addr_r == addr_r);
  assign timeout = lock_req_r && !locked_r && (lock_cnt_r + 24'd1 >= cfg.timeout);

  // After a release the request stays low for two cycles at least, and until
  // the grant has been seen low after the release
  assign lock_may_rise = !lock_req_r && (quiet_r != '0) && (gnt_low_seen_r || !i_lock_gnt[bank_r]);
  assign last_addr = tel.down ? (addr_r == '0) : (addr_r == LAST_WORD);
  assign retry_locked = !locked_r && (attempts_r >= cfg.retry);
  assign expect_rb = hold_r ^ {DAT_BITS{op[0]}};

  // Polarity of a word from the port's element state
  function automatic logic element_pol(input logic [ROW_W-1:0] addr);
    if (addr == ptr_r) return cur_pol_r;
    if (addr < ptr_r) return low_pol_r;
    return high_pol_r;
  endfunction

  // Value a read op folds. The prediction pass reads words in true polarity.
  always_comb begin
    if (state_r == ONL_PRED) begin
      val = pin_here ? pin_r : rd_q;
    end else begin
      val = rd_q ^ {DAT_BITS{op[0]}};
    end
  end

  // Signatures
  logic misr_clear;
  logic pred_en;
  logic test_en;
  logic [MISR_W-1:0] pred_sig;
  logic [MISR_W-1:0] test_sig;
  logic [MISR_W-1:0] fold;

  assign misr_clear = (state_r == ONL_BEGIN);
  assign fold = misr_fold(val);
  assign pred_en = (state_r == ONL_PRED) && (seq_r == SQ_PROC) && !readback_r && compact;
  assign test_en = (state_r == ONL_TEST) && (seq_r == SQ_PROC) && !readback_r && compact;

  cnm_misr #(
      .WIDTH(MISR_W),
      .POLY (ONL_MISR_POLY)
  ) u_pred_misr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (misr_clear),
      .i_seed ('0),
      .i_en   (pred_en),
      .i_data (fold),
      .o_state(pred_sig)
  );

  cnm_misr #(
      .WIDTH(MISR_W),
      .POLY (ONL_MISR_POLY)
  ) u_test_misr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (misr_clear),
      .i_seed ('0),
      .i_en   (test_en),
      .i_data (fold),
      .o_state(test_sig)
  );

  // Word hashes, written by the first read of each word in the prediction
  // pass and read one cycle ahead of each test-pass read's check
  localparam int unsigned HASH_AW = $clog2(DEPTH);

  logic hash_ce;
  logic hash_we;
  logic hash_check;
  logic [HASH_W-1:0] hash_rdata;

  assign hash_we = (state_r == ONL_PRED) && (seq_r == SQ_PROC) && main_run && (elem_r == '0) &&
      (opi_r == '0);
  assign hash_check = (state_r == ONL_TEST) && main_run && !readback_r;
  assign hash_ce = hash_we || (hash_check && (seq_r == SQ_DATA));

  cnm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HASH_W)
  ) u_hash (
      .i_clk  (i_clk),
      .i_ce   (hash_ce),
      .i_we   (hash_we),
      .i_addr (HASH_AW'(addr_r)),
      .i_wdata(hash_fold(val)),
      .o_rdata(hash_rdata)
  );

  // Functional write events of the target bank, and read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_q <= 1'b0;
      current_q <= 1'b0;
      done_rd_q <= 1'b0;
    end else begin
      hit_q <= (state_r == ONL_PRED || state_r == ONL_TEST) && rsp.wr_hit;
      current_q <= in_slice && rsp.wr_current;
      done_rd_q <= done && !op_r.write;
    end
    hit_addr_q <= rsp.wr_addr;
    if (done_rd_q) begin
      rd_q <= rsp.rdata;
    end
  end

  // Copy of the port's element state. It follows the commands and engine
  // writes exactly as the port does, and holds still during a restore.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      low_pol_r <= 1'b0;
      high_pol_r <= 1'b0;
      cur_pol_r <= 1'b0;
    end else begin
      case (pcmd_r.cmd)
        PCMD_BEGIN: begin
          ptr_r <= '0;
          low_pol_r <= 1'b0;
          high_pol_r <= 1'b0;
          cur_pol_r <= 1'b0;
        end
        PCMD_ELEM: begin
          ptr_r <= pcmd_r.ptr;
          low_pol_r <= pcmd_r.low;
          high_pol_r <= pcmd_r.high;
          cur_pol_r <= pcmd_r.cur;
        end
        PCMD_STEP: begin
          ptr_r <= pcmd_r.ptr;
          cur_pol_r <= pcmd_r.cur;
        end
        default: begin
          if (done && !dropped && op_r.write && state_r == ONL_TEST && op_r.addr == ptr_r) begin
            cur_pol_r <= ~cur_pol_r;
          end
        end
      endcase
    end
  end

  // Lock timer, counted from the request, and the quiet time after a release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !lock_req_r) begin
      lock_cnt_r <= '0;
    end else if (lock_cnt_r != '1) begin
      lock_cnt_r <= lock_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 2'd2;
      gnt_low_seen_r <= 1'b1;
    end else if (lock_req_r) begin
      quiet_r <= '0;
      gnt_low_seen_r <= 1'b0;
    end else begin
      if (quiet_r != 2'd2) begin
        quiet_r <= quiet_r + 2'd1;
      end
      if (quiet_r != '0 && !i_lock_gnt[bank_r]) begin
        gnt_low_seen_r <= 1'b1;
      end
    end
  end

  // Slice sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_func_en) begin
      state_r <= ONL_IDLE;
      lock_return_r <= ONL_BEGIN;
      wb_return_r <= ONL_PRED;
      run_r <= RUN_MAIN;
      seq_r <= SQ_WORD;
      why_r <= WHY_ABORT;
      bank_r <= '0;
      way_r <= '0;
      cand_r <= '0;
      interval_cnt_r <= '0;
      alg_r <= ONL_ALG_RESET;
      elem_r <= '0;
      addr_r <= '0;
      opi_r <= '0;
      first_word_r <= 1'b0;
      readback_r <= 1'b0;
      touched_r <= 1'b0;
      wb_step_r <= '0;
      pin_valid_r <= 1'b0;
      located_r <= 1'b0;
      attempts_r <= '0;
      lock_req_r <= 1'b0;
      locked_r <= 1'b0;
      repair_start_r <= 1'b0;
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

      // The device's writes keep the pinned word current
      if (in_slice && rsp.wr_hit && pin_valid_r && rsp.wr_addr == pin_addr_r) begin
        pin_r <= rsp.wr_data;
      end

      // A device write to the word under restore counts it as restored
      if (state_r == ONL_RESTORE && current_q && hit_addr_q == addr_r) begin
        touched_r <= 1'b1;
      end

      case (state_r)
        ONL_IDLE: begin
          if (cfg.enable) begin
            state_r <= ONL_WAIT;
            interval_cnt_r <= '0;
          end
        end

        // Interval and slice selection, one candidate array per cycle
        ONL_WAIT: begin
          if (interval_cnt_r < cfg.interval) begin
            interval_cnt_r <= interval_cnt_r + 1'b1;
          end
          if (!cfg.enable) begin
            state_r <= ONL_IDLE;
          end else if (!cfg.mask[cand_r]) begin
            cand_r <= cand_r + 1'b1;
          end else if (interval_cnt_r >= cfg.interval) begin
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

        // Way lock. The request rises only while the grant is low, so a
        // grant always answers this request.
        ONL_LOCK: begin
          if (!lock_req_r) begin
            lock_req_r <= lock_may_rise;
          end else if (i_lock_gnt[bank_r]) begin
            locked_r <= 1'b1;
            state_r  <= lock_return_r;
            pcmd_r   <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          end else if (timeout) begin
            lock_req_r <= 1'b0;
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
          elem_r <= '0;
          addr_r <= '0;
          seq_r <= SQ_WORD;
          first_word_r <= 1'b1;
          readback_r <= 1'b0;
          wb_step_r <= '0;
          wb_return_r <= ONL_PRED;
          if (!main_run && pin_valid_r) begin
            state_r <= ONL_PIN_WB;
          end else begin
            state_r <= ONL_PRED;
          end
        end

        // Prediction and test passes
        ONL_PRED, ONL_TEST: begin
          if (hit_q) begin
            // Write hit: the port has already blocked the engine's writes
            attempts_r <= attempts_r + 1'b1;
            abort_pulse_r <= 1'b1;
            op_r.valid <= 1'b0;
            if (state_r == ONL_TEST) begin
              state_r <= ONL_RESTORE;
              why_r <= WHY_ABORT;
              addr_r <= '0;
              first_word_r <= 1'b1;
              seq_r <= SQ_WORD;
            end else begin
              state_r <= (!locked_r && attempts_r + 4'd1 >= cfg.retry) ? ONL_LOCK : ONL_BEGIN;
            end
          end else begin
            case (seq_r)
              SQ_WORD: begin
                opi_r <= '0;
                readback_r <= 1'b0;
                first_word_r <= 1'b0;
                if (state_r == ONL_TEST && first_word_r) begin
                  pcmd_r <= port_cmd(
                      PCMD_ELEM,
                      addr_r,
                      tel.down ? tel.base_pol : tel.passed_pol,
                      tel.down ? tel.passed_pol : tel.base_pol,
                      tel.base_pol
                  );
                end else if (state_r == ONL_TEST) begin
                  pcmd_r <= port_cmd(PCMD_STEP, addr_r, 1'b0, 1'b0, tel.base_pol);
                end
                if (state_r == ONL_PRED && !main_run && addr_r != retest_addr_r) begin
                  opi_r <= tel.num_ops - 3'd1;
                  seq_r <= SQ_NEXT;
                end else begin
                  seq_r <= SQ_OP;
                end
              end

              SQ_OP: begin
                if (op[1] && state_r == ONL_PRED) begin
                  seq_r <= SQ_NEXT;
                end else begin
                  op_r <= engine_op(op[1], addr_r, (pin_here ? pin_r : hold_r) ^ {DAT_BITS{op[0]}});
                  seq_r <= SQ_WAIT;
                end
              end

              SQ_WAIT: begin
                if (done && !op_r.write) begin
                  seq_r <= SQ_DATA;
                end else if (dropped) begin
                  seq_r <= SQ_NEXT;
                end else if (done) begin
                  readback_r <= 1'b1;
                  op_r <= engine_op(1'b0, addr_r, '0);
                end
              end

              SQ_DATA: seq_r <= SQ_PROC;

              SQ_PROC: begin
                seq_r <= SQ_NEXT;
                readback_r <= 1'b0;
                if (readback_r && rd_q != expect_rb) begin
                  // Keep the true word. In a main run the pass stops and
                  // the word is retested once the rest is restored.
                  if (!pin_valid_r) begin
                    pin_valid_r <= 1'b1;
                    pin_addr_r  <= addr_r;
                    pin_r       <= hold_r;
                  end
                  if (main_run) begin
                    located_r <= 1'b1;
                    fail_addr_r <= pin_valid_r ? pin_addr_r : addr_r;
                    state_r <= ONL_RESTORE;
                    why_r <= WHY_STOP;
                    addr_r <= '0;
                    first_word_r <= 1'b1;
                    seq_r <= SQ_WORD;
                  end
                end else if (!readback_r) begin
                  if (opi_r == '0) begin
                    hold_r <= pin_here ? pin_r : (rd_q ^ {DAT_BITS{cur_pol_r}});
                  end
                  if (hash_check && hash_fold(val) != hash_rdata && !located_r) begin
                    located_r   <= 1'b1;
                    fail_addr_r <= addr_r;
                  end
                end
              end

              default: begin  // SQ_NEXT
                if (opi_r + 3'd1 < tel.num_ops) begin
                  opi_r <= opi_r + 3'd1;
                  seq_r <= SQ_OP;
                end else if (!last_addr) begin
                  addr_r <= tel.down ? addr_r - 1'b1 : addr_r + 1'b1;
                  seq_r  <= SQ_WORD;
                end else if (!tel.last) begin
                  elem_r <= elem_r + 3'd1;
                  addr_r <= elem_down(alg_r, elem_r + 3'd1) ? LAST_WORD : '0;
                  first_word_r <= 1'b1;
                  seq_r <= SQ_WORD;
                end else if (state_r == ONL_PRED) begin
                  state_r <= ONL_TEST;
                  elem_r <= '0;
                  addr_r <= '0;
                  first_word_r <= 1'b1;
                  seq_r <= SQ_WORD;
                end else begin
                  state_r <= ONL_CHECK;
                end
              end
            endcase
          end
        end

        // Restore walk over every word in ascending order. Inverted words
        // are read, inverted, written and read back.
        ONL_RESTORE: begin
          case (seq_r)
            SQ_WORD: begin
              first_word_r <= 1'b0;
              touched_r <= 1'b0;
              readback_r <= 1'b0;
              pcmd_r <= port_cmd(
                  first_word_r ? PCMD_RESTORE : PCMD_RSTEP, addr_r, 1'b0, 1'b0, element_pol(addr_r)
              );
              opi_r <= (element_pol(addr_r) && !pin_here) ? 3'd0 : 3'd1;
              seq_r <= element_pol(addr_r) ? SQ_OP : SQ_NEXT;
              if (pin_here) begin
                hold_r <= pin_r;
              end
            end

            SQ_OP: begin
              if (touched_r) begin
                opi_r <= 3'd1;
                seq_r <= SQ_NEXT;
              end else begin
                op_r  <= engine_op(opi_r[0], addr_r, hold_r);
                seq_r <= SQ_WAIT;
              end
            end

            SQ_WAIT: begin
              if (touched_r) begin
                op_r.valid <= 1'b0;
                opi_r <= 3'd1;
                seq_r <= SQ_NEXT;
              end else if (done && !op_r.write) begin
                seq_r <= SQ_DATA;
              end else if (dropped) begin
                seq_r <= SQ_NEXT;
              end else if (done) begin
                readback_r <= 1'b1;
                op_r <= engine_op(1'b0, addr_r, '0);
              end
            end

            SQ_DATA: seq_r <= SQ_PROC;

            SQ_PROC: begin
              seq_r <= SQ_NEXT;
              readback_r <= 1'b0;
              if (!readback_r) begin
                hold_r <= ~rd_q;
              end else if (rd_q != hold_r && !touched_r && !pin_valid_r) begin
                pin_valid_r <= 1'b1;
                pin_addr_r  <= addr_r;
                pin_r       <= hold_r;
              end
            end

            default: begin  // SQ_NEXT
              if (opi_r == '0 && !touched_r) begin
                opi_r <= 3'd1;
                seq_r <= SQ_OP;
              end else if (addr_r != LAST_WORD) begin
                addr_r <= addr_r + 1'b1;
                seq_r  <= SQ_WORD;
              end else if (why_r == WHY_ABORT) begin
                state_r <= retry_locked ? ONL_LOCK : ONL_BEGIN;
              end else begin
                state_r <= ONL_CHECK;
              end
            end
          endcase
        end

        // Signature compare and the decision of each run
        ONL_CHECK: begin
          if (main_run && located_r) begin
            retest_addr_r <= fail_addr_r;
            run_r <= RUN_RETEST1;
            state_r <= ONL_BEGIN;
          end else if (run_r == RUN_MAIN && pred_sig != test_sig) begin
            run_r   <= RUN_LOCATE;
            state_r <= ONL_BEGIN;
          end else if (main_run) begin
            log_valid_r <= (run_r == RUN_LOCATE);
            log_r <= '{kind: LOG_UNLOCATED, id: {bank_r, way_r}, addr: '0};
            state_r <= ONL_END;
          end else if (run_r == RUN_RETEST1) begin
            diff1_r <= pred_sig ^ test_sig;
            run_r   <= RUN_RETEST2;
            state_r <= ONL_BEGIN;
          end else if ((pred_sig ^ test_sig) == diff1_r && diff1_r != '0) begin
            state_r <= ONL_REPAIR;
            repair_start_r <= 1'b1;
            pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          end else begin
            log_valid_r <= 1'b1;
            log_r <= '{kind: LOG_TRANSIENT, id: {bank_r, way_r}, addr: retest_addr_r};
            state_r <= ONL_END;
          end
        end

        // The pinned word goes back in true polarity. The port treats it as
        // the word under restore, so a device write to it wins.
        ONL_PIN_WB: begin
          case (wb_step_r)
            2'd0: begin
              pcmd_r <= port_cmd(PCMD_RESTORE, pin_addr_r, 1'b0, 1'b0, 1'b0);
              wb_step_r <= 2'd1;
            end
            2'd1: begin
              op_r <= engine_op(1'b1, pin_addr_r, pin_r);
              wb_step_r <= 2'd2;
            end
            2'd2: begin
              if (done) begin
                wb_step_r <= 2'd3;
              end
            end
            default: begin
              pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
              state_r <= wb_return_r;
              pin_valid_r <= pin_valid_r && (wb_return_r != ONL_RELEASE);
            end
          endcase
        end

        ONL_REPAIR: begin
          if (repair_lock_wanted && !locked_r) begin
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
          if (repair_done) begin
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

        // End of the slice: the pinned word goes back, then the lock is
        // released and the port forgets the slice
        ONL_END: begin
          op_r.valid <= 1'b0;
          pcmd_r <= port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
          wb_step_r <= '0;
          wb_return_r <= ONL_RELEASE;
          state_r <= pin_valid_r ? ONL_PIN_WB : ONL_RELEASE;
        end

        default: begin  // ONL_RELEASE
          lock_req_r <= 1'b0;
          locked_r   <= 1'b0;
          if (!i_lock_gnt[bank_r] || !lock_req_r) begin
            pcmd_r <= port_cmd(PCMD_END, '0, 1'b0, 1'b0, 1'b0);
            slice_done_r <= 1'b1;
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
      .i_locked     (locked_r),
      .i_fuse_busy  (i_fuse_busy),
      .i_bank       (bank_r),
      .i_way        (way_r),
      .i_row        (retest_addr_r),
      .i_pin_valid  (pin_valid_r),
      .i_pin        (pin_r),
      .i_done       (done),
      .i_rdata      (rd_q),
      .o_lock_wanted(repair_lock_wanted),
      .o_done       (repair_done),
      .o_ok         (repair_ok),
      .o_op         (repair_op),
      .o_pin        (repair_pin),
      .o_pin_data   (repair_pin_data),
      .o_entry_load (o_entry_load),
      .o_img_req    (o_img_req),
      .i_img_rsp    (i_img_rsp),
      .o_irq_repair (o_irq_repair)
  );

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
    o_cmd.op_addr = op_r.addr;
    o_cmd.op_wdata = op_r.wdata;
    o_cmd.starve = cfg.starve;
    o_cmd.pin_valid = pin_valid_r;
    o_cmd.pin_addr = pin_addr_r;
    o_cmd.pin_data = pin_r;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_lock_req[b].req = lock_req_r && (bank_r == BANK_W'(b));
      o_lock_req[b].way = way_r;
    end
  end

  assign o_irq_error = log_valid_r && (log_r.kind != LOG_REPAIRED);
  assign status = {2'b00, pin_valid_r, locked_r, in_slice, bank_r, way_r, state_r};

  // Assertions
  a_retry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    in_slice && !locked_r |-> attempts_r <= cfg.retry)
  else $error("online: more aborted attempts than the retry limit without the lock");

  a_lock_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    lock_req_r && !locked_r |-> lock_cnt_r < cfg.timeout)
  else $error("online: lock request held past the timeout");

  a_lock_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(lock_req_r) |=> !lock_req_r)
  else $error("online: lock request low for less than two cycles");

  a_lock_way_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_req_r |=> !lock_req_r || $stable(
      bank_r
  ) && $stable(
      way_r
  ))
  else $error("online: locked way changed while requested");

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    op_r.valid && !done |=> !op_r.valid || $stable(
      op_r.addr
  ) && $stable(
      op_r.write
  ))
  else $error("online: engine operation changed before it was taken");

  a_no_write_under_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    locked_r && i_lock_gnt[bank_r] |-> !rsp.wr_hit)
  else $error("online: the controller wrote the locked way");

  a_irq_error_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_error |=> !o_irq_error)
  else $error("online: error interrupt longer than one cycle");

  a_pin_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pin_valid_r |-> in_slice)
  else $error("online: a word is pinned outside a slice");

`ifndef SYNTHESIS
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

  assign slice_bound = (longint'(cfg.retry) + 4) * (ATTEMPT_CYCLES + RESTORE_CYCLES) +
      2 * longint'(cfg.timeout) + REPAIR_CYCLES + 2 * OP_CYCLES;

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
