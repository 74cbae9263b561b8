// March engine. A start pulse latches the session type, the algorithm and the
// background selection, and the engine then issues one test operation per
// cycle on a registered broadcast, once per selected background in increasing
// code order. The current and next elements are read by index from the ROM or
// from the programmed table, which the registers hold still for a whole run.
// Reads of words not yet written in the current background pass go out with
// compare disabled. A low-voltage pause drains the pipeline, asks the supply
// controller for the retention level and counts RET_PAUSE cycles from its
// acknowledge. While the supply is not nominal the op register keeps its op
// and nothing is issued, so an op waits instead of reaching the macros.
module cnm_march
  import cnm_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_start,
  input  arr_type_e                     i_type,
  input  march_alg_e                    i_alg,
  input  logic                          i_row_fast,
  input  logic        [NUM_BG-1:0]      i_bg_mask,
  input  march_elem_t [MAX_ELEMS-1:0]   i_elems,
  input  logic        [4:0]             i_num_elems,
  input  logic                          i_hold,
  input  logic                          i_access_hold,
  input  ret_pause_t                    i_ret_pause,
  output logic                          o_lv_req,
  input  logic                          i_lv_ack,
  input  logic                          i_abort,
  output test_op_t                      o_op,
  output logic                          o_elem_start,
  output logic                          o_busy,
  output logic                          o_done
);

  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS);
  localparam int unsigned OP_IDX_W = 3;
  localparam int unsigned ROW_FIELD_W = PHYS_ADDR_W - DAT_COL_W;
  localparam logic [ROW_FIELD_W-1:0] ROW_FIELD_LAST = ROW_FIELD_W'((DAT_PHYS_ROWS >> DAT_COL_W) - 1);

  // The request reaches the pin RET_DRAIN cycles after the last op register
  // cycle, one of them in the supply controller's request flop
  localparam logic [PAUSE_W-1:0] DRAIN_LOAD = PAUSE_W'(RET_DRAIN - 1);

  // Low-voltage pause phases
  typedef enum logic [1:0] {
    LV_DRAIN = 2'd0,
    LV_RISE  = 2'd1,
    LV_PAUSE = 2'd2,
    LV_FALL  = 2'd3
  } lv_phase_e;

  // Backgrounds that exist for a type. A spare array is a data array.
  function automatic logic [NUM_BG-1:0] bg_valid_mask(input arr_type_e t);
    logic [NUM_BG-1:0] m;
    for (int unsigned c = 0; c < NUM_BG; c++) begin
      m[c] = (c < int'(BG_INTRA) + num_intra_bg(t));
    end
    return m;
  endfunction

  function automatic logic [BG_W-1:0] lowest_code(input logic [NUM_BG-1:0] m);
    logic [BG_W-1:0] code;
    code = '0;
    for (int c = NUM_BG - 1; c >= 0; c--) begin
      if (m[c]) code = BG_W'(c);
    end
    return code;
  endfunction

  // Element fields outside their range are pulled in at load time
  function automatic march_elem_t normalize(input march_elem_t e);
    march_elem_t n;
    n = e;
    if (e.num_ops == 3'd0) n.num_ops = 3'd1;
    if (e.num_ops > 3'(MAX_OPS)) n.num_ops = 3'(MAX_OPS);
    if (e.pause_len == '0) n.pause_len = PAUSE_W'(1);
    return n;
  endfunction

  // Run state
  logic run_q;
  logic fin_q;
  logic row_fast_q;
  logic [PHYS_ADDR_W-1:0] last_addr_q;
  march_alg_e alg_q;
  logic [ELEM_IDX_W-1:0] elem_idx_q;
  logic [ELEM_IDX_W-1:0] elem_last_q;
  logic [PHYS_ADDR_W-1:0] addr_q;
  logic [OP_IDX_W-1:0] op_idx_q;
  logic [PAUSE_W-1:0] pause_q;
  lv_phase_e lv_q;
  logic [RET_COUNT_W-1:0] lv_count_q;
  logic [BG_W-1:0] bg_q;
  logic [NUM_BG-1:0] bg_left_q;
  logic written_q;
  logic first_q;
  test_op_t op_q;
  logic elem_start_q;
  logic done_q;

  // Elements of the run, from the latched algorithm
  /* verilator lint_off UNUSEDSIGNAL */
  // The element count of the run's ROM copy, and all but element 0 of the
  // start copy, are not needed
  march_elem_t [MAX_ELEMS-1:0] rom_elems;
  logic [4:0] rom_num_elems;
  march_elem_t [MAX_ELEMS-1:0] start_rom_elems;
  // The pause length of the current element is taken from the next one or
  // the start element, and of those only direction, pause length and the
  // low-voltage bit count
  march_elem_t cur_elem;
  march_elem_t nxt_elem;
  march_elem_t start_elem;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] start_rom_num;
  logic [ELEM_IDX_W-1:0] nxt_idx;

  cnm_march_rom u_rom (
    .i_alg       (alg_q),
    .o_elems     (rom_elems),
    .o_num_elems (rom_num_elems)
  );

  assign nxt_idx = (elem_idx_q == elem_last_q) ? '0 : elem_idx_q + ELEM_IDX_W'(1);
  assign cur_elem = normalize((alg_q == ALG_TABLE) ? i_elems[elem_idx_q] : rom_elems[elem_idx_q]);
  assign nxt_elem = normalize((alg_q == ALG_TABLE) ? i_elems[nxt_idx] : rom_elems[nxt_idx]);

  // Values taken at start. A ROM copy of its own keeps the start inputs off
  // the paths of a run.
  logic [4:0] load_num;
  logic [PHYS_ADDR_W-1:0] load_last_addr;
  logic [NUM_BG-1:0] load_bg_sel;

  cnm_march_rom u_rom_start (
    .i_alg       (i_alg),
    .o_elems     (start_rom_elems),
    .o_num_elems (start_rom_num)
  );

  assign start_elem = normalize((i_alg == ALG_TABLE) ? i_elems[0] : start_rom_elems[0]);

  logic start_lv;
  logic [PAUSE_W-1:0] start_pause;

  assign start_lv = start_elem.pause && start_elem[ELEM_LV_BIT];
  assign start_pause = start_lv ? DRAIN_LOAD : start_elem.pause_len;

  always_comb begin
    logic [4:0] num;
    num = (i_alg == ALG_TABLE) ? i_num_elems : start_rom_num;
    load_num = (num > 5'(MAX_ELEMS)) ? 5'(MAX_ELEMS) : num;
    load_last_addr = PHYS_ADDR_W'(phys_rows(i_type) - 1);
    load_bg_sel = i_bg_mask & bg_valid_mask(i_type);
    if (load_bg_sel == '0) load_bg_sel = NUM_BG'(1);
  end

  // Current and next element
  march_op_e [MAX_OPS-1:0] cur_ops;
  logic [2:0] cur_num_ops;
  logic cur_pause;
  logic cur_lv;
  march_dir_e nxt_dir;
  logic [PAUSE_W-1:0] nxt_pause_len;
  march_op_e cur_op;
  logic cur_down;
  logic cur_has_write;
  logic wrote_before;
  logic op_last;
  logic addr_end;
  logic [PHYS_ADDR_W-1:0] addr_step;
  logic [PHYS_ADDR_W-1:0] nxt_start_addr;

  assign cur_ops = cur_elem.ops;
  assign cur_num_ops = cur_elem.num_ops;
  assign cur_pause = cur_elem.pause;
  assign cur_lv = cur_elem.pause && cur_elem[ELEM_LV_BIT];
  assign cur_down = (cur_elem.dir == DIR_DOWN);
  assign nxt_dir = nxt_elem.dir;
  assign nxt_pause_len = (nxt_elem.pause && nxt_elem[ELEM_LV_BIT]) ? DRAIN_LOAD : nxt_elem.pause_len;
  assign cur_op = (op_idx_q < OP_IDX_W'(MAX_OPS)) ? cur_ops[op_idx_q] : OP_R0;
  assign op_last = (op_idx_q == cur_num_ops - 3'd1);
  assign addr_end = cur_down ? (addr_q == '0) : (addr_q == last_addr_q);
  assign nxt_start_addr = (nxt_dir == DIR_DOWN) ? last_addr_q : '0;

  always_comb begin
    cur_has_write = 1'b0;
    wrote_before = 1'b0;
    for (int unsigned k = 0; k < MAX_OPS; k++) begin
      if (k < cur_num_ops && cur_ops[k][1]) cur_has_write = !cur_pause;
      if (k < op_idx_q && cur_ops[k][1]) wrote_before = 1'b1;
    end
  end

  // Address order: row-fast on data walks the row field inside each column
  always_comb begin
    if (row_fast_q) begin
      if (cur_down) begin
        addr_step = (addr_q[PHYS_ADDR_W-1:DAT_COL_W] == '0) ?
            {ROW_FIELD_LAST, addr_q[DAT_COL_W-1:0] - DAT_COL_W'(1)} :
            addr_q - PHYS_ADDR_W'(1 << DAT_COL_W);
      end else begin
        addr_step = (addr_q[PHYS_ADDR_W-1:DAT_COL_W] == ROW_FIELD_LAST) ?
            {ROW_FIELD_W'(0), addr_q[DAT_COL_W-1:0] + DAT_COL_W'(1)} :
            addr_q + PHYS_ADDR_W'(1 << DAT_COL_W);
      end
    end else begin
      addr_step = cur_down ? addr_q - PHYS_ADDR_W'(1) : addr_q + PHYS_ADDR_W'(1);
    end
  end

  // Op waiting in the op register
  logic held;

  assign held = op_q.valid && i_access_hold;

  // Low-voltage pause. The count runs from the first cycle of the
  // acknowledge, in units of 16^prescale cycles, with pause_q as the unit's
  // counter. The request is dropped in the cycle the count is seen expired.
  logic [PAUSE_W-1:0] unit_last;
  logic lv_run;
  logic drain_end;
  logic lv_counting;
  logic lv_done;
  logic lv_end;

  assign unit_last = PAUSE_W'((1 << (4 * i_ret_pause.prescale)) - 1);
  assign lv_run = run_q && cur_lv;
  assign drain_end = lv_run && (lv_q == LV_DRAIN) && (pause_q == PAUSE_W'(1)) && !held;
  assign lv_counting = lv_run && ((lv_q == LV_PAUSE) || (lv_q == LV_RISE && i_lv_ack));
  assign lv_done = lv_counting && (lv_count_q == '0);
  assign lv_end = lv_run && (lv_q == LV_FALL) && !i_lv_ack;
  assign o_lv_req = lv_run && (lv_q == LV_RISE || lv_q == LV_PAUSE) && !lv_done && !i_abort;

  // Step control
  logic issue;
  logic pause_end;
  logic elem_end;
  logic pass_end;
  logic run_end;

  assign issue = run_q && !cur_pause && !i_hold && !i_access_hold && !i_abort;
  assign pause_end = run_q && cur_pause && !cur_lv && (pause_q == PAUSE_W'(1));
  assign elem_end = pause_end || lv_end || (issue && op_last && addr_end);
  assign pass_end = elem_end && (elem_idx_q == elem_last_q);
  assign run_end = pass_end && (bg_left_q == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_q <= 1'b0;
      fin_q <= 1'b0;
      row_fast_q <= 1'b0;
      last_addr_q <= '0;
      alg_q <= ALG_MATS_PLUS;
      elem_idx_q <= '0;
      elem_last_q <= '0;
      addr_q <= '0;
      op_idx_q <= '0;
      pause_q <= '0;
      lv_q <= LV_DRAIN;
      lv_count_q <= '0;
      bg_q <= '0;
      bg_left_q <= '0;
      written_q <= 1'b0;
      first_q <= 1'b0;
      op_q <= '0;
      elem_start_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= fin_q && !held && !i_abort;
      if (!held) begin
        fin_q <= 1'b0;
        op_q.valid <= issue;
        elem_start_q <= issue && first_q;
      end

      // Start of a run
      if (i_start && !run_q && !fin_q && !i_abort) begin
        run_q <= (load_num != '0);
        fin_q <= (load_num == '0);
        row_fast_q <= i_row_fast && (i_type == ARR_DAT || i_type == ARR_SPARE);
        last_addr_q <= load_last_addr;
        alg_q <= i_alg;
        elem_idx_q <= '0;
        elem_last_q <= ELEM_IDX_W'(load_num - 5'd1);
        addr_q <= (start_elem.dir == DIR_DOWN) ? load_last_addr : '0;
        op_idx_q <= '0;
        pause_q <= start_pause;
        lv_q <= LV_DRAIN;
        bg_q <= lowest_code(load_bg_sel);
        bg_left_q <= load_bg_sel & (load_bg_sel - NUM_BG'(1));
        written_q <= 1'b0;
        first_q <= 1'b1;
      end

      // One operation
      if (issue) begin
        op_q.write <= cur_op[1];
        op_q.value <= cur_op[0];
        op_q.cmp <= !cur_op[1] && (written_q || wrote_before);
        op_q.bg <= bg_q;
        op_q.addr <= addr_q;
        first_q <= 1'b0;
        if (op_last) begin
          op_idx_q <= '0;
          addr_q <= addr_step;
        end else begin
          op_idx_q <= op_idx_q + OP_IDX_W'(1);
        end
      end

      // The drain starts once the last op of the element is released
      if (run_q && cur_pause && (!cur_lv || (lv_q == LV_DRAIN && !held))) begin
        pause_q <= pause_q - PAUSE_W'(1);
      end

      // Low-voltage pause phases
      if (drain_end) begin
        lv_q <= LV_RISE;
        lv_count_q <= i_ret_pause.count;
        pause_q <= unit_last;
      end

      if (lv_counting) begin
        if (lv_done) begin
          lv_q <= LV_FALL;
        end else begin
          lv_q <= LV_PAUSE;
          if (pause_q == '0) begin
            lv_count_q <= lv_count_q - RET_COUNT_W'(1);
            pause_q <= unit_last;
          end else begin
            pause_q <= pause_q - PAUSE_W'(1);
          end
        end
      end

      // Element, pass and run ends
      if (elem_end) begin
        elem_idx_q <= nxt_idx;
        addr_q <= nxt_start_addr;
        op_idx_q <= '0;
        pause_q <= nxt_pause_len;
        lv_q <= LV_DRAIN;
        written_q <= !pass_end && (written_q || cur_has_write);
        first_q <= 1'b1;
      end

      if (pass_end) begin
        bg_q <= lowest_code(bg_left_q);
        bg_left_q <= bg_left_q & (bg_left_q - NUM_BG'(1));
      end

      if (run_end) begin
        run_q <= 1'b0;
        fin_q <= 1'b1;
      end

      if (i_abort) begin
        run_q <= 1'b0;
        fin_q <= 1'b0;
        op_q.valid <= 1'b0;
        elem_start_q <= 1'b0;
      end
    end
  end

  always_comb begin
    o_op = op_q;
    o_op.valid = op_q.valid && !i_access_hold;
  end

  assign o_elem_start = elem_start_q && !i_access_hold;
  assign o_busy = run_q || fin_q;
  assign o_done = done_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !o_busy)
    else $error("march start while busy");

  a_hold_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold && !held |=> !op_q.valid)
    else $error("op issued in the cycle after hold");

  a_held_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held && !i_abort |=> op_q.valid && $stable(op_q) && $stable(elem_start_q))
    else $error("held op changed before its release");

  a_no_issue_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_access_hold |-> !issue && !o_op.valid && !o_elem_start)
    else $error("op issued or released under the access hold");

  a_done_after_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !$past(held))
    else $error("done while the last op was held");

  a_op_in_run : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op.valid |-> o_busy && o_op.addr <= last_addr_q)
    else $error("op outside a run or the array");

  a_cmp_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op.valid && o_op.write |-> !o_op.cmp)
    else $error("compare on a write");

  a_elem_start_op : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_elem_start |-> o_op.valid)
    else $error("element start without an op");

  a_done_pulse : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !o_busy && $past(o_busy) && !$past(o_done))
    else $error("done is not a single pulse at the end of a run");

  a_bg_code : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op.valid |-> o_op.bg < BG_W'(NUM_BG))
    else $error("background code out of range");

  a_lv_in_run : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lv_req |-> o_busy && !o_op.valid)
    else $error("low-voltage request outside a pause");

  // The last op left the op register RET_DRAIN - 1 cycles before the request
  a_lv_drain : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_lv_req) |-> !$past(o_op.valid, 1) && !$past(o_op.valid, 2) &&
        !$past(o_op.valid, 3) && !$past(o_op.valid, 4))
    else $error("low-voltage request before the drain");

  a_lv_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(o_lv_req) |-> i_abort || lv_count_q == '0)
    else $error("low-voltage request dropped before the pause was counted");

  a_lv_no_op : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lv_run && lv_q != LV_DRAIN |-> !o_op.valid)
    else $error("op during a low-voltage request");

  a_abort : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> !o_busy && !o_op.valid && !o_lv_req && !o_done)
    else $error("engine active after an abort");
`endif

endmodule
