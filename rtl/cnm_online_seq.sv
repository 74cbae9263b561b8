// March sequencer of the online engine. It walks the prediction and test
// passes of a run word by word and operation by operation, and the restore
// walk after an abort or a failed read-back. It keeps its own copy of the
// port's element state, folds reads into the two MISRs and the hash RAM, and
// hands port commands, engine operations and pass events to the slice control.
// A migration runs its spare test and its copy through the same walk, with
// element tables of their own and no read-backs.
module cnm_online_seq
  import cnm_pkg::*;
  import cnm_online_pkg::*;
#(
    parameter int unsigned DEPTH = DAT_ROWS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_en,

    // Slice control
    input onl_state_e             i_state,
    input logic                   i_stop,
    input logic       [      1:0] i_alg,
    input logic                   i_main_run,
    input logic       [ROW_W-1:0] i_retest_addr,

    // Pinned word
    input logic                i_pin_valid,
    input logic                i_held_valid,
    input logic [   ROW_W-1:0] i_pin_addr,
    input logic [DAT_BITS-1:0] i_pin_data,

    // Bus to the ports as registered by the slice control
    input pcmd_t             i_pcmd,
    input logic              i_op_write,
    input logic  [ROW_W-1:0] i_op_addr,

    // Target port
    input  logic                i_in_slice,
    input  logic                i_wr_hit,
    input  logic                i_wr_current,
    input  logic [   ROW_W-1:0] i_wr_addr,
    input  logic [DAT_BITS-1:0] i_port_rdata,
    input  logic                i_done,
    input  logic                i_dropped,
    output logic                o_hit,
    output logic [DAT_BITS-1:0] o_rdata,

    // Requests to the slice control
    output logic                   o_pcmd_set,
    output pcmd_t                  o_pcmd,
    output logic                   o_op_set,
    output onl_op_t                o_op,
    output logic                   o_op_drop,
    output logic                   o_pin_set,
    output logic    [   ROW_W-1:0] o_pin_addr,
    output logic    [DAT_BITS-1:0] o_pin_data,
    output logic                   o_held_end,

    // Pass events
    output logic              o_rb_fail,
    output logic              o_hash_fail,
    output logic [ ROW_W-1:0] o_addr,
    output logic              o_pass_end,
    output logic              o_restore_end,
    output logic              o_wb_end,
    output logic [MISR_W-1:0] o_sig_diff
);

  localparam logic [ROW_W-1:0] LAST_WORD = ROW_W'(DEPTH - 1);
  localparam int unsigned HASH_AW = $clog2(DEPTH);

  typedef enum logic [2:0] {
    SQ_WORD = 3'd0,
    SQ_OP   = 3'd1,
    SQ_WAIT = 3'd2,
    SQ_DATA = 3'd3,
    SQ_PROC = 3'd4,
    SQ_NEXT = 3'd5
  } seq_e;

  seq_e seq_r;
  seq_e seq_nxt;
  logic [2:0] elem_r;
  logic [2:0] elem_nxt;
  logic [ROW_W-1:0] addr_r;
  logic [ROW_W-1:0] addr_nxt;
  logic [2:0] opi_r;
  logic [2:0] opi_nxt;
  logic first_word_r;
  logic first_word_nxt;
  logic readback_r;
  logic readback_nxt;
  logic touched_r;
  logic touched_nxt;
  logic [DAT_BITS-1:0] hold_r;
  logic [DAT_BITS-1:0] hold_nxt;
  logic [1:0] wb_step_r;
  logic [1:0] wb_step_nxt;

  // Functional write events of the target bank, and read data
  logic hit_q;
  logic current_q;
  logic done_rd_q;
  logic [ROW_W-1:0] hit_addr_q;
  logic [DAT_BITS-1:0] rd_q;

  // Engine's copy of the port's element state
  logic [ROW_W-1:0] ptr_r;
  logic low_pol_r;
  logic high_pol_r;
  logic cur_pol_r;

  telem_t tel;
  march_op_e [2**$bits(opi_r)-1:0] tel_ops;
  march_op_e op;
  logic spare_test;
  logic copy;
  logic migrating;
  logic next_down;
  logic op_spare;
  logic pred_fold;
  logic test_fold;
  logic compact;
  logic pin_here;
  logic held_here;
  logic restore_pol;
  logic last_addr;
  logic hash_check;
  logic [DAT_BITS-1:0] val;
  logic [DAT_BITS-1:0] expect_rb;
  logic [HASH_W-1:0] hash_rdata;
  logic [HASH_W-1:0] test_hash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_q <= 1'b0;
      current_q <= 1'b0;
      done_rd_q <= 1'b0;
    end else begin
      hit_q <= (i_state == ONL_PRED || i_state == ONL_TEST) && i_wr_hit;
      current_q <= i_in_slice && i_wr_current;
      done_rd_q <= i_done && !i_op_write;
    end
    hit_addr_q <= i_wr_addr;
    if (done_rd_q) begin
      rd_q <= i_port_rdata;
    end
  end

  assign o_hit = hit_q;
  assign o_rdata = rd_q;

  // Pass tables
  assign spare_test = (i_state == ONL_SPARE);
  assign copy = (i_state == ONL_COPY);
  assign migrating = spare_test || copy;
  assign tel = migrating ? migrate_elem(copy, elem_r) : transparent_elem(i_alg, elem_r);
  assign next_down = migrating ? migrate_down(copy, elem_r + 3'd1) : elem_down(i_alg, elem_r + 3'd1);
  // Pad the op list to every value of the index, so that no read passes its end
  always_comb begin
    tel_ops = '{default: OP_R0};
    tel_ops[MAX_OPS-1:0] = tel.ops;
  end

  assign op = tel_ops[opi_r];
  assign compact = i_main_run || migrating || (addr_r == i_retest_addr);

  // The copy reads the way in its first element and the spare after it
  assign op_spare = spare_test || (copy && (op[1] || elem_r != '0));
  assign pred_fold = (i_state == ONL_PRED) || (copy && elem_r == '0);
  assign test_fold = (i_state == ONL_TEST) || spare_test || (copy && elem_r != '0);
  assign pin_here = i_pin_valid && (i_pin_addr == addr_r);
  assign held_here = i_held_valid && (i_pin_addr == addr_r);
  assign last_addr = tel.down ? (addr_r == '0) : (addr_r == LAST_WORD);
  assign expect_rb = hold_r ^ {DAT_BITS{op[0]}};
  assign hash_check = (i_state == ONL_TEST) && i_main_run && !readback_r;
  assign o_addr = addr_r;

  // Polarity of a word from the port's element state
  function automatic logic element_pol(input logic [ROW_W-1:0] addr);
    if (addr == ptr_r) return cur_pol_r;
    if (addr < ptr_r) return low_pol_r;
    return high_pol_r;
  endfunction

  // A held word is rewritten by the restore whatever its polarity, so the
  // port counts it inverted until that write
  assign restore_pol = element_pol(addr_r) || held_here;

  // Value a read op folds. The prediction pass and the copy read words in
  // true polarity, and a pinned word stands in for its cells.
  always_comb begin
    if (pred_fold) begin
      val = pin_here ? i_pin_data : rd_q;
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

  assign misr_clear = (i_state == ONL_BEGIN) || (i_state == ONL_MAP) || (i_state == ONL_LOCK);
  assign fold = misr_fold(val);
  assign pred_en = pred_fold && (seq_r == SQ_PROC) && !readback_r && compact;
  assign test_en = test_fold && (seq_r == SQ_PROC) && !readback_r && compact;
  assign o_sig_diff = pred_sig ^ test_sig;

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
  logic hash_ce;
  logic hash_we;

  assign hash_we = (i_state == ONL_PRED) && (seq_r == SQ_PROC) && i_main_run && (elem_r == '0) &&
      (opi_r == '0);
  assign hash_ce = hash_we || (hash_check && (seq_r == SQ_DATA));

  // The check folds the raw word and inverts the fold for an r~x, which
  // keeps the pass state out of the XOR tree. Inverting a word inverts its
  // hash because every hash bit takes an odd number of data bits.
  assign test_hash = hash_fold(rd_q) ^ {HASH_W{op[0]}};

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

  // Copy of the port's element state. It follows the commands and engine
  // writes exactly as the port does, and holds still during a restore.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      low_pol_r <= 1'b0;
      high_pol_r <= 1'b0;
      cur_pol_r <= 1'b0;
    end else begin
      case (i_pcmd.cmd)
        PCMD_BEGIN: begin
          ptr_r <= '0;
          low_pol_r <= 1'b0;
          high_pol_r <= 1'b0;
          cur_pol_r <= 1'b0;
        end
        PCMD_ELEM: begin
          ptr_r <= i_pcmd.ptr;
          low_pol_r <= i_pcmd.low;
          high_pol_r <= i_pcmd.high;
          cur_pol_r <= i_pcmd.cur;
        end
        PCMD_STEP: begin
          ptr_r <= i_pcmd.ptr;
          cur_pol_r <= i_pcmd.cur;
        end
        default: begin
          if (i_done && !i_dropped && i_op_write && i_state == ONL_TEST && i_op_addr == ptr_r) begin
            cur_pol_r <= ~cur_pol_r;
          end
        end
      endcase
    end
  end

  // Word and operation steps
  always_comb begin
    seq_nxt = seq_r;
    elem_nxt = elem_r;
    addr_nxt = addr_r;
    opi_nxt = opi_r;
    first_word_nxt = first_word_r;
    readback_nxt = readback_r;
    touched_nxt = touched_r;
    hold_nxt = hold_r;
    wb_step_nxt = wb_step_r;
    o_pcmd_set = 1'b0;
    o_pcmd = port_cmd(PCMD_NONE, '0, 1'b0, 1'b0, 1'b0);
    o_op_set = 1'b0;
    o_op = '0;
    o_op_drop = 1'b0;
    o_pin_set = 1'b0;
    o_pin_addr = addr_r;
    o_pin_data = hold_r;
    o_held_end = 1'b0;
    o_rb_fail = 1'b0;
    o_hash_fail = 1'b0;
    o_pass_end = 1'b0;
    o_restore_end = 1'b0;
    o_wb_end = 1'b0;

    // A device write to the word under restore counts it as restored
    if (i_state == ONL_RESTORE && current_q && hit_addr_q == addr_r) begin
      touched_nxt = 1'b1;
    end

    case (i_state)
      // Start of a run or of a migration pass
      ONL_BEGIN, ONL_MAP, ONL_LOCK: begin
        elem_nxt = '0;
        addr_nxt = '0;
        seq_nxt = SQ_WORD;
        first_word_nxt = 1'b1;
        readback_nxt = 1'b0;
        wb_step_nxt = '0;
      end

      ONL_END: wb_step_nxt = '0;

      // The pinned word goes back in true polarity. The port treats it as
      // the word under restore, so a device write to it wins.
      ONL_PIN_WB: begin
        case (wb_step_r)
          2'd0: begin
            o_pcmd_set = 1'b1;
            o_pcmd = port_cmd(PCMD_RESTORE, i_pin_addr, 1'b0, 1'b0, 1'b0);
            wb_step_nxt = 2'd1;
          end
          2'd1: begin
            o_op_set = 1'b1;
            o_op = engine_op(1'b1, i_pin_addr, i_pin_data);
            wb_step_nxt = 2'd2;
          end
          2'd2: begin
            if (i_done) begin
              wb_step_nxt = 2'd3;
            end
          end
          default: begin
            o_pcmd_set = 1'b1;
            o_pcmd = port_cmd(PCMD_BEGIN, '0, 1'b0, 1'b0, 1'b0);
            o_wb_end = 1'b1;
          end
        endcase
      end

      // Prediction and test passes, and the passes of a migration
      ONL_PRED, ONL_TEST, ONL_SPARE, ONL_COPY: begin
        if (hit_q || i_stop) begin
          // Write hit, or a stop for an offline command. On a hit the port
          // has already blocked the engine's writes.
          o_op_drop = 1'b1;
          if (i_state == ONL_TEST) begin
            addr_nxt = '0;
            first_word_nxt = 1'b1;
            seq_nxt = SQ_WORD;
          end
        end else begin
          case (seq_r)
            SQ_WORD: begin
              opi_nxt = '0;
              readback_nxt = 1'b0;
              first_word_nxt = 1'b0;
              if (i_state == ONL_TEST && first_word_r) begin
                o_pcmd_set = 1'b1;
                o_pcmd = port_cmd(
                  PCMD_ELEM,
                  addr_r,
                  tel.down ? tel.base_pol : tel.passed_pol,
                  tel.down ? tel.passed_pol : tel.base_pol,
                  tel.base_pol
                );
              end else if (i_state == ONL_TEST) begin
                o_pcmd_set = 1'b1;
                o_pcmd = port_cmd(PCMD_STEP, addr_r, 1'b0, 1'b0, tel.base_pol);
              end
              if (i_state == ONL_PRED && !i_main_run && addr_r != i_retest_addr) begin
                opi_nxt = tel.num_ops - 3'd1;
                seq_nxt = SQ_NEXT;
              end else begin
                seq_nxt = SQ_OP;
              end
            end

            // The spare test writes the solid background, whatever it read
            SQ_OP: begin
              if (op[1] && i_state == ONL_PRED) begin
                seq_nxt = SQ_NEXT;
              end else begin
                o_op_set = 1'b1;
                o_op = engine_op(
                    op[1],
                    addr_r,
                    (spare_test ? '0 : pin_here ? i_pin_data : hold_r) ^ {DAT_BITS{op[0]}},
                    op_spare
                );
                seq_nxt = SQ_WAIT;
              end
            end

            SQ_WAIT: begin
              if (i_done && !i_op_write) begin
                seq_nxt = SQ_DATA;
              end else if (i_dropped || (i_done && migrating)) begin
                seq_nxt = SQ_NEXT;
              end else if (i_done) begin
                readback_nxt = 1'b1;
                o_op_set = 1'b1;
                o_op = engine_op(1'b0, addr_r, '0);
              end
            end

            SQ_DATA: seq_nxt = SQ_PROC;

            SQ_PROC: begin
              seq_nxt = SQ_NEXT;
              readback_nxt = 1'b0;
              o_held_end = readback_r && held_here;
              if (readback_r && rd_q != expect_rb) begin
                // Keep the true word. In a main run the pass stops and
                // the word is retested once the rest is restored.
                o_rb_fail = 1'b1;
                o_pin_set = !i_pin_valid;
                if (i_main_run) begin
                  addr_nxt = '0;
                  first_word_nxt = 1'b1;
                  seq_nxt = SQ_WORD;
                end
              end else if (!readback_r) begin
                if (opi_r == '0) begin
                  hold_nxt = pin_here ? i_pin_data : (rd_q ^ {DAT_BITS{cur_pol_r}});
                end
                o_hash_fail = hash_check && test_hash != hash_rdata;
              end
            end

            default: begin  // SQ_NEXT
              if (opi_r + 3'd1 < tel.num_ops) begin
                opi_nxt = opi_r + 3'd1;
                seq_nxt = SQ_OP;
              end else if (!last_addr) begin
                addr_nxt = tel.down ? addr_r - 1'b1 : addr_r + 1'b1;
                seq_nxt  = SQ_WORD;
              end else if (!tel.last) begin
                elem_nxt = elem_r + 3'd1;
                addr_nxt = next_down ? LAST_WORD : '0;
                first_word_nxt = 1'b1;
                seq_nxt = SQ_WORD;
              end else begin
                o_pass_end = 1'b1;
                if (i_state == ONL_PRED) begin
                  elem_nxt = '0;
                  addr_nxt = '0;
                  first_word_nxt = 1'b1;
                  seq_nxt = SQ_WORD;
                end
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
            first_word_nxt = 1'b0;
            touched_nxt = 1'b0;
            readback_nxt = 1'b0;
            o_pcmd_set = 1'b1;
            o_pcmd =
                port_cmd(first_word_r ? PCMD_RESTORE : PCMD_RSTEP, addr_r, 1'b0, 1'b0, restore_pol);
            opi_nxt = (element_pol(addr_r) && !pin_here && !held_here) ? 3'd0 : 3'd1;
            seq_nxt = restore_pol ? SQ_OP : SQ_NEXT;
            if (pin_here) begin
              hold_nxt = i_pin_data;
            end
          end

          SQ_OP: begin
            if (touched_r) begin
              o_held_end = held_here;
              opi_nxt = 3'd1;
              seq_nxt = SQ_NEXT;
            end else begin
              o_op_set = 1'b1;
              o_op = engine_op(opi_r[0], addr_r, held_here ? i_pin_data : hold_r);
              seq_nxt = SQ_WAIT;
              if (held_here) begin
                hold_nxt = i_pin_data;
              end
            end
          end

          SQ_WAIT: begin
            if (touched_r) begin
              o_held_end = held_here;
              o_op_drop = 1'b1;
              opi_nxt = 3'd1;
              seq_nxt = SQ_NEXT;
            end else if (i_done && !i_op_write) begin
              seq_nxt = SQ_DATA;
            end else if (i_dropped) begin
              o_held_end = held_here;
              seq_nxt = SQ_NEXT;
            end else if (i_done) begin
              readback_nxt = 1'b1;
              o_op_set = 1'b1;
              o_op = engine_op(1'b0, addr_r, '0);
            end
          end

          SQ_DATA: seq_nxt = SQ_PROC;

          SQ_PROC: begin
            seq_nxt = SQ_NEXT;
            readback_nxt = 1'b0;
            o_held_end = readback_r && held_here;
            if (!readback_r) begin
              hold_nxt = ~rd_q;
            end else if (rd_q != hold_r && !touched_r && !i_pin_valid) begin
              o_pin_set = 1'b1;
            end
          end

          default: begin  // SQ_NEXT
            if (opi_r == '0 && !touched_r) begin
              opi_nxt = 3'd1;
              seq_nxt = SQ_OP;
            end else if (addr_r != LAST_WORD) begin
              addr_nxt = addr_r + 1'b1;
              seq_nxt  = SQ_WORD;
            end else begin
              o_restore_end = 1'b1;
            end
          end
        endcase
      end

      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_func_en) begin
      seq_r <= SQ_WORD;
      elem_r <= '0;
      addr_r <= '0;
      opi_r <= '0;
      first_word_r <= 1'b0;
      readback_r <= 1'b0;
      touched_r <= 1'b0;
      wb_step_r <= '0;
    end else begin
      seq_r <= seq_nxt;
      elem_r <= elem_nxt;
      addr_r <= addr_nxt;
      opi_r <= opi_nxt;
      first_word_r <= first_word_nxt;
      readback_r <= readback_nxt;
      touched_r <= touched_nxt;
      wb_step_r <= wb_step_nxt;
    end
  end

  // Held word, kept through a reset of the slice
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_func_en) begin
      hold_r <= hold_nxt;
    end
  end

  // Assertions
  a_one_op_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en) o_op_set |-> !o_op_drop)
  else $error("online sequencer: operation issued and dropped in one cycle");

  a_restore_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    o_restore_end |-> i_state == ONL_RESTORE && !o_op_set)
  else $error("online sequencer: restore ended outside the restore walk");

  a_rb_fail_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_func_en)
    o_rb_fail |-> (i_state == ONL_PRED || i_state == ONL_TEST) && !o_pass_end)
  else $error("online sequencer: read-back failure outside a pass");

endmodule
