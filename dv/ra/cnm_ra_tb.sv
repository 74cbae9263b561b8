// Unit testbench of fail capture and redundancy analysis
module cnm_ra_tb;
  timeunit 1ns; timeprecision 1ps;

  import cnm_pkg::*;
  import cnm_ra_pkg::*;
  import cnm_ra_check_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000_000;
  localparam int unsigned WAIT_LIMIT = 20_000;
  localparam int unsigned BANK_DELAY = LANE_LATENCY - 1;

  logic   clk;
  logic   rst_n;
  longint cycle;
  string  test_name;
  string  test_kind;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT
  arr_type_e type_drv;
  test_op_t op_drv;
  logic elem_start_drv;
  logic run_start;
  logic run_second;
  logic screen_run = 1'b0;
  logic session_drop = 1'b0;
  logic rerun_final = 1'b0;
  logic ra_commit;
  logic run_end;
  act_cmd_t act_drv;
  fail_rpt_t [NUM_BANKS-1:0][SLOTS_PER_BANK-1:0] bank_rpt;
  logic hold;
  logic idle;
  logic [NUM_LANES-1:0] overflow;
  logic [NUM_LANES-1:0][7:0] fail_count;
  logic [NUM_LANES-1:0] spio_seen;
  lane_evt_t evt;
  lane_ctl_t ctl;
  logic ra_ready;
  logic ra_done;
  logic [NUM_LANES-1:0] retest;
  logic unrep_pulse;
  logic transient_pulse;
  img_req_t img_req;
  img_rsp_t img_rsp;
  res_wr_t res_wr;
  logic res_first_unrep;

  cnm_fail_lanes u_lanes (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_type      (type_drv),
      .i_op        (op_drv),
      .i_elem_start(elem_start_drv),
      .i_run_start (run_start),
      .i_bank_rpt  (bank_rpt),
      .o_hold      (hold),
      .o_idle      (idle),
      .o_overflow  (overflow),
      .o_fail_count(fail_count),
      .o_spio_seen (spio_seen),
      .o_evt       (evt),
      .i_ctl       (ctl)
  );

  cnm_ra u_ra (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_type      (type_drv),
      .i_act       (act_drv),
      .i_run_start (run_start),
      .i_run_second(run_second),
      .i_screen    (screen_run),
      .i_drop      (session_drop),
      .i_rerun_final(rerun_final),
      .o_ready     (ra_ready),
      .i_run_end   (run_end),
      .o_done      (ra_done),
      .o_commit    (ra_commit),
      .o_retest    (retest),
      .i_evt       (evt),
      .o_ctl       (ctl),
      .i_overflow  (overflow),
      .i_fail_count(fail_count),
      .i_spio_seen (spio_seen),
      .o_img_req   (img_req),
      .i_img_rsp   (img_rsp),
      .o_res_wr    (res_wr),
      .o_res_first_unrep(res_first_unrep),
      .o_unrep     (unrep_pulse),
      .o_transient (transient_pulse)
  );

  // Failures of each lane's array: hard ones fail in every run, the
  // transient ones only in the run given by trans_run (1 or 2), and those of
  // trans2_map only in the second run
  fault_map_t hard_map[NUM_LANES];
  fault_map_t trans_map[NUM_LANES];
  fault_map_t trans2_map[NUM_LANES];
  int trans_run[NUM_LANES];
  bit stuck_one[NUM_LANES][DAT_PHYS_ROWS];  // polarity per row, see make_tables
  fused_t fused[NUM_ALL_ARRAYS];
  fail_rpt_t rpt_table[NUM_LANES][2][DAT_PHYS_ROWS];

  // Session mapping of lanes to bank report slots
  bit in_session[NUM_ALL_ARRAYS];
  bit lane_active[NUM_LANES];
  int lane_bank[NUM_LANES];
  int lane_slot[NUM_LANES];
  int lane_id[NUM_LANES];

  // Image and result file models
  img_entry_t image[NUM_ALL_ARRAYS];
  result_t results[NUM_ALL_ARRAYS];
  int result_writes[NUM_ALL_ARRAYS];
  int image_writes;
  int unrep_pulses;
  int transient_pulses;
  bit first_run_unrep[NUM_ALL_ARRAYS];
  int first_unrep_flags;
  logic [IMG_RD_LATENCY-1:0] img_rd_valid;
  logic [IMG_RD_LATENCY-1:0][IMG_W-1:0] img_rd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      img_rsp <= '0;
      img_rd_valid <= '0;
    end else begin
      img_rsp.gnt  <= img_req.valid & ~img_rsp.gnt & ($urandom_range(0, 2) != 0);
      img_rd_valid <= {img_rd_valid[IMG_RD_LATENCY-2:0], 1'b0};
      img_rd_data  <= {img_rd_data[IMG_RD_LATENCY-2:0], IMG_W'(0)};
      if (img_req.valid && img_rsp.gnt) begin
        if (!in_session[img_req.id])
          fail($sformatf("image access to array %0d outside the session", img_req.id));
        if (img_req.write) begin
          image[img_req.id] = img_entry_t'(img_req.wdata);
          image_writes++;
        end else begin
          img_rd_valid[0] <= 1'b1;
          img_rd_data[0]  <= image[img_req.id];
        end
      end
      img_rsp.rvalid <= img_rd_valid[IMG_RD_LATENCY-2];
      img_rsp.rdata  <= img_rd_data[IMG_RD_LATENCY-2];
      if (res_wr.valid) begin
        if (!in_session[res_wr.id])
          fail($sformatf("result for array %0d outside the session", res_wr.id));
        results[res_wr.id] = result_t'(res_wr.data);
        result_writes[res_wr.id]++;

        // A retest's result says whether the first run was unrepairable
        if (res_first_unrep !== (had_retest[res_wr.id] && first_run_unrep[res_wr.id])) begin
          fail($sformatf("array %0d: first-run unrepairable flag %0d", res_wr.id, res_first_unrep));
        end
        if (res_first_unrep) first_unrep_flags++;
      end
      if (unrep_pulse) unrep_pulses++;
      if (transient_pulse) transient_pulses++;
    end
  end

  // Status pulses only come with a run's results, never out of reset
  int unsigned cycles_since_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
      if ((unrep_pulse || transient_pulse) && cycles_since_reset < 8) begin
        fail($sformatf("status pulse %0d cycles after reset", cycles_since_reset));
      end
    end
  end

  // Bank ports: the read on op in cycle t is reported in cycle t+5
  test_op_t op_hist[BANK_DELAY];

  always @(posedge clk) begin
    fail_rpt_t [NUM_BANKS-1:0][SLOTS_PER_BANK-1:0] next_rpt;
    test_op_t op;
    for (int k = BANK_DELAY - 1; k > 0; k--) op_hist[k] = op_hist[k-1];
    op_hist[0] = op_drv;
    op = op_hist[BANK_DELAY-1];
    next_rpt = '0;
    if (op.valid && !op.write && op.cmp) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_active[l]) begin
          next_rpt[lane_bank[l]][lane_slot[l]] = rpt_table[l][op.value][op.addr];
        end
      end
    end
    bank_rpt <= next_rpt;
  end

  // Event stream statistics
  int evt_count;
  int evt_back_to_back;
  int evt_same_lane;
  lane_evt_t evt_prev;

  int trace_lane = -1;

  always @(posedge clk) begin
    if (evt.valid && int'(evt.lane) == trace_lane) begin
      $display("%0d evt lane %0d col_mr %0d row %0d rpt %b", cycle, evt.lane, evt.col_mr, evt.row,
               evt.rpt);
    end
    if (ctl.valid && int'(ctl.lane) == trace_lane) begin
      $display("%0d ctl lane %0d excl %0d/%0d unrep %0d", cycle, ctl.lane, ctl.excl_valid,
               ctl.excl_col, ctl.unrep);
    end
    if (img_req.valid && img_rsp.gnt && img_req.write && lane_of(
            int'(img_req.id)
        ) == trace_lane) begin
      $display("%0d image write id %0d %p", cycle, img_req.id, img_entry_t'(img_req.wdata));
    end
    if (res_wr.valid && lane_of(int'(res_wr.id)) == trace_lane) begin
      $display("%0d result id %0d %p", cycle, res_wr.id, result_t'(res_wr.data));
    end
    if (run_start && trace_lane >= 0) $display("%0d run start second %0d", cycle, run_second);
    if (evt.valid) begin
      evt_count++;
      if (evt_prev.valid) begin
        evt_back_to_back++;
        if (evt_prev.lane == evt.lane) evt_same_lane++;
      end
    end
    evt_prev <= evt;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  // Bookkeeping
  int errors;

  task automatic fail(input string why);
    errors++;
    $error("%s", why);
  endtask

  function automatic logic probe(input string what);
    case (what)
      "o_ready": return ra_ready;
      "o_idle":  return idle;
      default:   return ra_done;
    endcase
  endfunction

  task automatic wait_for(input string what);
    int n;
    n = 0;
    while (probe(
        what
    ) !== 1'b1) begin
      @(posedge clk);
      n++;
      if (n > WAIT_LIMIT) begin
        $display("FAIL %s: timeout waiting for %s", test_name, what);
        $error("timeout");
        $finish;
      end
    end
  endtask

  // Fault map helpers
  function automatic void map_clear(int lane, arr_type_e t);
    hard_map[lane].kind = t;
    trans_map[lane].kind = t;
    trans2_map[lane].kind = t;
    trans_run[lane] = 1;
    for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
      hard_map[lane].fails[r] = '0;
      trans_map[lane].fails[r] = '0;
      trans2_map[lane].fails[r] = '0;
      stuck_one[lane][r] = 1'($urandom_range(0, 1));
    end
  endfunction

  function automatic void add_cell(int lane, int row, int col, int transient = 0);
    case (transient)
      0: hard_map[lane].fails[row][col] = 1'b1;
      1: trans_map[lane].fails[row][col] = 1'b1;
      default: trans2_map[lane].fails[row][col] = 1'b1;
    endcase
  endfunction

  // Reports of the run: a failing cell is stuck at stuck_one for its row or
  // at the opposite value every other column, so reads of both polarities
  // see part of a multi-cell row
  function automatic void make_tables(int lane, bit second);
    for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
      word_t fails;
      word_t ones;
      fails = hard_map[lane].fails[r];
      if ((trans_run[lane] == 2) == second) fails |= trans_map[lane].fails[r];
      if (second) fails |= trans2_map[lane].fails[r];
      for (int b = 0; b < MAX_PHYS_BITS; b++) ones[b] = stuck_one[lane][r] ^ b[1];
      for (int v = 0; v < 2; v++) begin
        word_t bad;
        fail_rpt_t rpt;
        int spio;
        bad  = fails & ((v == 0) ? ones : ~ones);
        spio = spio_index(hard_map[lane].kind);
        rpt  = '0;
        for (int b = spio - 1; b >= 0; b--) begin
          if (bad[b]) begin
            rpt.multi = rpt.fail;
            rpt.fail  = 1'b1;
            rpt.idx   = BIT_IDX_W'(b);
          end
        end
        rpt.spio = bad[spio];
        rpt_table[lane][v][r] = rpt;
      end
    end
  endfunction

  // Map as seen by the kept run
  function automatic fault_map_t kept_map(int lane, bit second);
    fault_map_t m;
    m = hard_map[lane];
    for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
      if ((trans_run[lane] == 2) == second) m.fails[r] |= trans_map[lane].fails[r];
      if (second) m.fails[r] |= trans2_map[lane].fails[r];
    end
    return m;
  endfunction

  function automatic img_entry_t fused_image(fused_t f);
    /*verilator no_inline_task*/
    img_entry_t e;
    e = '0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      e.spare[i].valid = f.row_valid[i];
      e.spare[i].row = ROW_W'(f.row[i]);
      e.spare[i].fused = f.row_valid[i];
      e.retired[i] = f.retired[i];
    end
    e.col.valid = f.col_valid;
    e.col.idx = BIT_IDX_W'(f.col);
    e.col.fused = f.col_valid;
    e.spio_retired = f.spio_retired;
    return e;
  endfunction

  // Fused state of an image entry, for the reference's view of a first run
  function automatic fused_t fused_of(img_entry_t e);
    /*verilator no_inline_task*/
    fused_t f;
    fused_clear(f);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      f.row_valid[i] = e.spare[i].valid && e.spare[i].fused && !e.retired[i];
      f.row[i] = int'(e.spare[i].row);
      // A row retired except in the fused column serves as a spare
      f.retired[i] = e.retired[i] &&
          !(!e.spare[i].valid && e.spare[i].row[RETIRE_COL_BIT] && e.col.valid && e.col.fused &&
            !e.spio_retired && e.col.idx == e.spare[i].row[BIT_IDX_W-1:0]);
    end
    f.col_valid = e.col.valid && e.col.fused;
    f.col = int'(e.col.idx);
    f.spio_retired = e.spio_retired;
    return f;
  endfunction

  // Lane map and data session order, from the specification: slot k of bank
  // b is lane b*4 + k, data position p is bank (p mod 32)/4, way
  // 4*(p/32) + p mod 4, and spare array p is on lane 8p
  function automatic int lane_of(int id);
    /*verilator no_inline_task*/
    if (id < TAG_ID_BASE) return 4 * (id / 16) + (id % 16) % 4;
    if (id < SF_ID_BASE) return 4 * ((id - TAG_ID_BASE) / 4) + (id - TAG_ID_BASE) % 4;
    if (id < SPARE_ID_BASE) return 4 * ((id - SF_ID_BASE) / 2) + (id - SF_ID_BASE) % 2;
    return 8 * (id - SPARE_ID_BASE);
  endfunction

  function automatic int data_at(int p);
    /*verilator no_inline_task*/
    return 16 * ((p % 32) / 4) + 4 * (p / 32) + p % 4;
  endfunction

  // Data arrays at positions first to first + count - 1
  function automatic void ids_from_positions(output int ids[$], input int first, input int count);
    ids.delete();
    for (int k = 0; k < count; k++) ids.push_back(data_at(first + k));
  endfunction

  // March C- over the physical array, one op per cycle, honouring the hold
  task automatic run_march(arr_type_e t);
    int n;
    int held;
    n = int'(phys_rows(t));
    for (int el = 0; el < 6; el++) begin
      int num_ops;
      bit up;
      bit ops_write[2];
      bit ops_value[2];
      case (el)
        0: begin
          num_ops = 1;
          up = 1;
          ops_write = '{1, 0};
          ops_value = '{0, 0};
        end
        1: begin
          num_ops = 2;
          up = 1;
          ops_write = '{0, 1};
          ops_value = '{0, 1};
        end
        2: begin
          num_ops = 2;
          up = 1;
          ops_write = '{0, 1};
          ops_value = '{1, 0};
        end
        3: begin
          num_ops = 2;
          up = 0;
          ops_write = '{0, 1};
          ops_value = '{0, 1};
        end
        4: begin
          num_ops = 2;
          up = 0;
          ops_write = '{0, 1};
          ops_value = '{1, 0};
        end
        default: begin
          num_ops = 1;
          up = 1;
          ops_write = '{0, 0};
          ops_value = '{0, 0};
        end
      endcase
      for (int a = 0; a < n; a++) begin
        for (int k = 0; k < num_ops; k++) begin
          test_op_t op;
          op = '0;
          op.valid = 1'b1;
          op.write = ops_write[k];
          op.value = ops_value[k];
          op.cmp = ~ops_write[k];
          op.bg = BG_SOLID;
          op.addr = PHYS_ADDR_W'(up ? a : n - 1 - a);
          @(posedge clk);
          held = 0;
          while (hold) begin
            op_drv <= '0;
            elem_start_drv <= 1'b0;
            @(posedge clk);
            held++;
            if (held > WAIT_LIMIT) begin
              $display("FAIL %s: hold stuck for %0d cycles", test_name, held);
              $error("timeout");
              $finish;
            end
          end
          op_drv <= op;
          elem_start_drv <= (a == 0) && (k == 0);
        end
      end
    end
    @(posedge clk);
    op_drv <= '0;
    elem_start_drv <= 1'b0;
  endtask

  // One run of a session; returns the retest and overflow masks
  task automatic run_once(arr_type_e t, int ids[$], bit second,
                          output logic [NUM_LANES-1:0] retest_mask,
                          output logic [NUM_LANES-1:0] overflow_mask);
    for (int l = 0; l < NUM_LANES; l++) lane_active[l] = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) in_session[id] = 0;
    foreach (ids[i]) begin
      int l;
      l = lane_of(ids[i]);
      if (lane_active[l]) fail($sformatf("testbench session puts two arrays on lane %0d", l));
      lane_active[l] = 1;
      lane_id[l] = ids[i];
      lane_bank[l] = l / 4;
      lane_slot[l] = l % 4;
      in_session[ids[i]] = 1;
      make_tables(l, second);
    end

    @(posedge clk);
    type_drv <= t;
    act_drv  <= '{clear: 1'b1, valid: 1'b0, id: '0};
    foreach (ids[i]) begin
      @(posedge clk);
      act_drv <= '{clear: 1'b0, valid: 1'b1, id: ARRAY_ID_W'(ids[i])};
    end
    @(posedge clk);
    act_drv <= '0;
    run_start <= 1'b1;
    run_second <= second;
    @(posedge clk);
    run_start <= 1'b0;
    @(posedge clk);
    wait_for("o_ready");
    run_march(t);
    @(posedge clk);
    wait_for("o_idle");
    overflow_mask = overflow;
    run_end <= 1'b1;
    @(posedge clk);
    run_end <= 1'b0;
    wait_for("o_done");
    retest_mask = retest;
    if (overflow !== overflow_mask) fail("o_overflow changed after idle");
    @(posedge clk);
  endtask

  // A first run, then the retest of the lanes that need one, then lone reruns
  // of overflowed arrays. One process runs every session, so callers hand it
  // the session through sess_type and sess_ids.
  int overflow_reruns;
  bit had_retest[NUM_ALL_ARRAYS];
  img_entry_t image_before_run[NUM_ALL_ARRAYS];
  arr_type_e sess_type;
  int sess_ids[$];
  event sess_go;
  event sess_done;
  logic [NUM_LANES-1:0] seen_retest;
  logic [NUM_LANES-1:0] seen_overflow;

  initial begin : session_driver
    forever begin
      int current[$];
      int lone[$];
      bit second;
      bit alone;
      logic [NUM_LANES-1:0] retest_mask;
      logic [NUM_LANES-1:0] overflow_mask;
      @(sess_go);
      seen_retest = '0;
      seen_overflow = '0;
      current = sess_ids;
      lone.delete();
      second = 0;
      alone  = 0;
      forever begin
        int again[$];
        int writes_before[NUM_ALL_ARRAYS];
        result_t result_before[NUM_ALL_ARRAYS];
        again.delete();
        foreach (current[i]) begin
          int best_col;
          had_retest[current[i]] = second;
          image_before_run[current[i]] = image[current[i]];
          writes_before[current[i]] = result_writes[current[i]];
          result_before[current[i]] = results[current[i]];
          if (!second) begin
            first_run_unrep[current[i]] = min_spares(
                kept_map(lane_of(current[i]), 0), fused_of(image[current[i]]), best_col) < 0;
          end
        end
        rerun_final = alone;
        run_once(sess_type, current, second, retest_mask, overflow_mask);
        rerun_final = 1'b0;
        foreach (current[i]) begin
          int l;
          int id;
          int writes;
          id = current[i];
          l = lane_of(id);
          writes = result_writes[id] - writes_before[id];
          if (overflow_mask[l]) begin
            // An overflowed run leaves the image alone and asks for no retest.
            // Its result entry is written only when no rerun follows.
            if (retest_mask[l] || image[id] != image_before_run[id]) begin
              fail($sformatf("array %0d: overflowed run reported wrongly", id));
            end
            if (alone && (writes != 1 || !results[id].overflow || !results[id].unrepairable ||
                          !results[id].tested)) begin
              fail($sformatf("array %0d: lone overflowed run, %0d results", id, writes));
            end
            if (!alone && (writes != 0 || results[id] != result_before[id])) begin
              fail($sformatf("array %0d: overflowed run before its rerun wrote a result", id));
            end
            seen_overflow[l] = 1'b1;
            if (!alone) lone.push_back(id);
          end else if (!second && retest_mask[l]) begin
            // The retest decides the entry, so the first run leaves it
            if (writes != 0 || results[id] != result_before[id]) begin
              fail($sformatf("array %0d: first run before its retest wrote a result", id));
            end
            seen_retest[l] = 1'b1;
            again.push_back(id);
          end else if (writes != 1) begin
            fail($sformatf("array %0d: %0d results from its last run", id, writes));
          end
        end
        if (!second && again.size() != 0) begin
          current = again;
          second  = 1;
        end else if (lone.size() != 0) begin
          current.delete();
          current.push_back(lone.pop_front());
          overflow_reruns++;
          second = 0;
          alone  = 1;
        end else begin
          break;
        end
      end
      ->sess_done;
    end
  end

  task automatic run_session(arr_type_e t, int ids[$]);
    sess_type = t;
    sess_ids  = ids;
    ->sess_go;
    @(sess_done);
  endtask

  // Repeat-run rule against both runs' maps, as the specification states it.
  // A run counts as failing in its failing cells, in every cell of a row
  // that failed in two or more columns, and in every cell of its new
  // excluded column. A row that failed in the excluded column and exactly
  // one other column may count either way, so we take a lower and an upper
  // bound. Cells that the fuses already take out of use are left out.
  // Independently of these rules, every cell failing in both runs must end
  // covered by a fused allocation or a fuse candidate.
  int rr_excl[2];
  bit rr_new[2];
  int rr_fused_col;
  int rr_coarse;  // candidates over no cell that failed in both runs

  // Failing cells of physical row r in run k, fused column left out
  function automatic word_t rr_fails(fault_map_t m, int r);
    word_t w;
    w = m.fails[r];
    if (rr_fused_col >= 0) w[rr_fused_col] = 1'b0;
    return w;
  endfunction

  // Whether row r of run k counts as failing in every column: 2 when it
  // must, 1 when it may, 0 when it must not
  function automatic int rr_wide(fault_map_t m, int k, int r);
    word_t w;
    int excl;
    bit in_excl;
    int others;
    w = m.fails[r];
    excl = (rr_fused_col >= 0) ? rr_fused_col : rr_excl[k];
    in_excl = (excl >= 0) && w[excl];
    if (excl >= 0) w[excl] = 1'b0;
    others = popcount(w);
    if (others >= 2) return 2;
    if (others == 1 && in_excl) return 1;
    return 0;
  endfunction

  // Whether run k counts cell (r, c) as failing, with row r taken as wide or not
  function automatic bit rr_counts(fault_map_t m, int k, int r, int c, bit wide);
    word_t w;
    if (c == rr_fused_col) return 0;
    w = rr_fails(m, r);
    return wide || w[c] || (rr_new[k] && c == rr_excl[k]);
  endfunction

  // The checks and the one-array step are static methods of a class, so
  // that Verilator builds each body once instead of inlining it at every call
  class ra_checks;

    static function bit check_array(int id, bit second, string tag, bit expect_repairable = 1);
      int l;
      int best;
      int best_col;
      string why;
      fault_map_t m;
      img_entry_t img;
      result_t res;
      bit ok;
      l = lane_of(id);
      m = kept_map(l, second);
      best = min_spares(m, fused[id], best_col);
      img = image[id];
      res = results[id];
      ok = 1;
      if (result_writes[id] == 0 || !res.tested) begin
        $display("%s id %0d: no result", tag, id);
        return 0;
      end
      if (best < 0) begin
        if (expect_repairable) $display("%s id %0d: the reference finds no repair", tag, id);
        if (!res.unrepairable) begin
          $display("%s id %0d: unrepairable map reported repairable", tag, id);
          ok = 0;
        end
        return ok && !expect_repairable ? 1 : 0;
      end
      if (res.unrepairable) begin
        $display("%s id %0d: reported unrepairable, reference needs %0d spares (column %0d)%s",
                 tag, id, best, best_col, res.overflow ? ", lane overflowed" : "");
        return 0;
      end
      if (!repair_valid(m, fused[id], img, why)) begin
        $display("%s id %0d: invalid repair: %s", tag, id, why);
        return 0;
      end
      if (res.rows_used != 3'(spares_used(
              img
          ) - (img.col.valid ? 1 : 0)) || res.spio_used != img.col.valid) begin
        $display("%s id %0d: result spares disagree with the image", tag, id);
        return 0;
      end
      if (res.repaired != (spares_used(img) != 0)) begin
        $display("%s id %0d: repaired flag wrong", tag, id);
        return 0;
      end
      return 1;
    endfunction

    static function bit check_repeat(int id, string tag);
      int l;
      int rows;
      int spio;
      int excl;
      int best_col;
      int first_col;
      fault_map_t first;
      fault_map_t kept;
      fault_map_t runs[2];
      img_entry_t img;
      bit transient;
      bit spared[int];
      bit retire_hard[NUM_SPARE_ROWS];
      l = lane_of(id);
      for (int i = 0; i < NUM_SPARE_ROWS; i++) retire_hard[i] = 0;
      first = kept_map(l, 0);
      kept = kept_map(l, 1);
      runs[0] = first;
      runs[1] = kept;
      img = image[id];
      rows = main_rows(kept.kind);
      spio = spio_index(kept.kind);
      excl = img.col.valid ? int'(img.col.idx) : spio;
      transient = 0;

      for (int r = 0; r < rows; r++) begin
        word_t hard;
        hard = first.fails[r] & kept.fails[r];
        if (hard == '0) continue;
        for (int c = 0; c <= spio; c++) begin
          bit covered;
          if (!hard[c] || (c == excl && excl == spio)) continue;
          // A fused row stays on its fused spare at a power-on without BIST
          covered = ((c == excl) && (img.col.fused || img.col.cand)) || fused_row(fused[id], r);
          for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
            if (img.spare[i].valid && int'(img.spare[i].row) == r) begin
              covered |= img.spare[i].fused || img.spare[i].cand;
            end
          end
          if (!covered) begin
            $display("%s id %0d: hard cell (%0d,%0d) has no fuse candidate", tag, id, r, c);
            return 0;
          end
        end
      end

      // An unrepairable first run makes every new allocation hard
      if (min_spares(first, fused[id], best_col) < 0) return 1;

      first_col = chosen_column(first, fused[id]);
      rr_fused_col = fused[id].spio_retired ? spio : (fused[id].col_valid ? fused[id].col : -1);
      rr_excl[0] = (first_col != spio) ? first_col : -1;
      rr_new[0] = (first_col != spio) && rr_fused_col < 0;
      rr_excl[1] = img.col.valid ? excl : -1;
      rr_new[1] = img.col.valid && !img.col.fused;

      // A fused spare row that the kept run retires is hard when the first
      // run counts it as failing in a column the kept repair includes: a
      // failing cell there, or the first run's new column. The spare that
      // takes its row follows it. One that only the first run retires is a
      // transient.
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        word_t first_out;
        bit first_retired;
        if (!fused[id].row_valid[i] || fused[id].retired[i]) continue;
        first_out = rr_fails(first, rows + i);
        first_out[excl] = 1'b0;
        retire_hard[i] = (first_out != '0) || (rr_new[0] && rr_excl[0] != excl);
        first_out = first.fails[rows+i];
        first_out[first_col] = 1'b0;
        first_retired = first_out != '0;
        if (img.retired[i]) begin
          if (img.spare[i].cand != retire_hard[i]) begin
            $display("%s id %0d: retire of fused spare %0d candidate %0d, rule gives %0d", tag, id,
                     i, img.spare[i].cand, retire_hard[i]);
            return 0;
          end
          if (!retire_hard[i]) transient = 1;
        end else if (first_retired) begin
          transient = 1;
        end
      end

      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        int r;
        bit hard_lo;
        bit hard_hi;
        if (!img.spare[i].valid || img.spare[i].fused) continue;
        r = int'(img.spare[i].row);
        spared[r] = 1;
        if (!img.spare[i].cand) transient = 1;
        // A row moved off a retired fused spare is a candidate with the retire
        if (fused_row(fused[id], r)) begin
          for (int f = 0; f < NUM_SPARE_ROWS; f++) begin
            if (fused[id].row_valid[f] && !fused[id].retired[f] && fused[id].row[f] == r &&
                img.spare[i].cand != retire_hard[f]) begin
              $display("%s id %0d: moved fused row %0d candidate %0d, its retire %0d", tag, id, r,
                       img.spare[i].cand, retire_hard[f]);
              return 0;
            end
          end
          continue;
        end
        hard_lo = 0;
        hard_hi = 0;
        for (int c = 0; c <= spio; c++) begin
          if (c == excl) continue;
          hard_lo |= rr_counts(
              first, 0, r, c, rr_wide(first, 0, r) == 2
          ) && rr_counts(
              kept, 1, r, c, rr_wide(kept, 1, r) == 2
          );
          hard_hi |= rr_counts(
              first, 0, r, c, rr_wide(first, 0, r) != 0
          ) && rr_counts(
              kept, 1, r, c, rr_wide(kept, 1, r) != 0
          );
        end
        if (img.spare[i].cand ? !hard_hi : hard_lo) begin
          $display("%s id %0d: row %0d candidate %0d, rule gives %0d to %0d", tag, id, r,
                   img.spare[i].cand, hard_lo, hard_hi);
          return 0;
        end
        if (img.spare[i].cand && (first.fails[r] & kept.fails[r]) == '0) rr_coarse++;
      end
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (img.spare[i].valid && img.spare[i].fused) spared[int'(img.spare[i].row)] = 1;
      end

      // The new column counts as failing in every row of the kept run. A row
      // of the first run that counts because it is wide is not looked at when
      // it is a main row the kept repair spares, or a spare row it leaves
      // unused.
      if (rr_new[1]) begin
        bit hard_lo;
        bit hard_hi;
        hard_lo = 0;
        hard_hi = 0;
        for (int r = 0; r < rows + NUM_SPARE_ROWS; r++) begin
          bit skip_wide;
          bit certain;
          bit possible;
          int wide;
          if (r < rows && fused_row(fused[id], r)) continue;
          if (r >= rows && fused[id].retired[r-rows]) continue;
          skip_wide = (r < rows) ? spared.exists(r) : !img.spare[r-rows].valid;
          wide = rr_wide(first, 0, r);
          certain = 1;
          possible = 0;
          for (int w = 0; w < 2; w++) begin
            bit counted;
            if ((w == 1 && wide == 0) || (w == 0 && wide == 2)) continue;
            counted = (w == 1) ? !skip_wide : rr_counts(first, 0, r, excl, 0);
            certain &= counted;
            possible |= counted;
          end
          hard_lo |= certain;
          hard_hi |= possible;
        end
        if (!img.col.cand) transient = 1;
        if (img.col.cand ? !hard_hi : hard_lo) begin
          $display("%s id %0d: column %0d candidate %0d, rule gives %0d to %0d", tag, id, excl,
                   img.col.cand, hard_lo, hard_hi);
          return 0;
        end
        if (img.col.cand) begin
          bit exact;
          exact = 0;
          for (int r = 0; r < rows + NUM_SPARE_ROWS; r++)
          exact |= first.fails[r][excl] & kept.fails[r][excl];
          if (!exact) rr_coarse++;
        end
      end

      // First-run allocations lost by the kept repair
      for (int r = 0; r < rows; r++) begin
        word_t outside;
        bit kept_row;
        outside = first.fails[r];
        outside[first_col] = 1'b0;
        if (outside == '0 || fused_row(fused[id], r)) continue;
        kept_row = 0;
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (img.spare[i].valid && int'(img.spare[i].row) == r) kept_row = 1;
        end
        if (!kept_row) transient = 1;
      end
      if (first_col != spio && !fused[id].col_valid && !fused[id].spio_retired &&
          !(img.col.valid && int'(img.col.idx) == first_col)) begin
        transient = 1;
      end

      if (results[id].transient != transient) begin
        $display("%s id %0d: transient flag %0d, expected %0d", tag, id, results[id].transient,
                 transient);
        return 0;
      end
      return 1;
    endfunction

    static task one_array(int id, bit expect_repairable, string tag);
      int ids[$];
      ids.delete();
      ids.push_back(id);
      result_writes[id] = 0;
      image[id] = fused_image(fused[id]);
      run_session(array_type(ARRAY_ID_W'(id)), ids);
      if (!check_array(id, had_retest[id], tag, expect_repairable) && expect_repairable) begin
        print_map(hard_map[lane_of(id)], tag);
        fail($sformatf("%s failed", tag));
      end
      if (!expect_repairable && !results[id].unrepairable)
        fail($sformatf("%s: not flagged unrepairable", tag));
    endtask

  endclass

  // Screen runs: spares failing in a run with a low-voltage pause. The
  // expected entries follow the specification's Spare cells, Repair image and
  // Fuses sections.
  localparam int unsigned SCREEN_ID = 40;
  localparam int unsigned SCREEN_COL = 11;
  localparam logic [ROW_W-1:0] SCREEN_RETIRED_ROW = ROW_W'(9'h08B);  // bit 7 and column 11

  task automatic screen_array(int id, bit screen, img_entry_t start);
    int ids[$];
    ids.delete();
    ids.push_back(id);
    result_writes[id] = 0;
    image[id] = start;
    screen_run = screen;
    run_session(array_type(ARRAY_ID_W'(id)), ids);
    screen_run = 1'b0;
  endtask

  // Rows that need a spare row each: cells in columns 5 and 6
  function automatic void add_wide_rows(int lane, int rows[$]);
    foreach (rows[i]) begin
      add_cell(lane, rows[i], 5);
      add_cell(lane, rows[i], 6);
    end
  endfunction

  function automatic img_entry_t retired_start(bit fused_col, int col);
    img_entry_t e;
    e = '0;
    e.retired[3] = 1'b1;
    e.spare[3].row = SCREEN_RETIRED_ROW;
    if (fused_col) begin
      e.col.valid = 1'b1;
      e.col.fused = 1'b1;
      e.col.idx = BIT_IDX_W'(col);
    end
    return e;
  endfunction

  task automatic expect_entry(string tag, int id, img_entry_t want);
    if (image[id] !== want) fail($sformatf("%s: image %h, expected %h", tag, image[id], want));
  endtask

  task automatic expect_retest(string tag, int id, bit want);
    if (had_retest[id] != want || result_writes[id] != 1)
      fail($sformatf("%s: retest %0d with %0d results, expected %0d", tag, had_retest[id],
                     result_writes[id], want));
  endtask

  task automatic directed_screen_spare();
    int l;
    int rows[$];
    img_entry_t want;
    l = lane_of(SCREEN_ID);

    // Weak cell in unused spare row 3, both runs: retired with its column
    map_clear(l, ARR_DAT);
    add_cell(l, DAT_ROWS + 3, SCREEN_COL);
    screen_array(SCREEN_ID, 1, '0);
    expect_retest("spare row, both runs", SCREEN_ID, 1);
    want = '0;
    want.retired[3] = 1'b1;
    want.spare[3].row = SCREEN_RETIRED_ROW;
    want.spare[3].cand = 1'b1;
    expect_entry("spare row, both runs", SCREEN_ID, want);
    if (!results[SCREEN_ID].hard || results[SCREEN_ID].transient || results[SCREEN_ID].unrepairable ||
        results[SCREEN_ID].spare_bad != 4'b1000 || results[SCREEN_ID].rows_used != 0)
      fail($sformatf("spare row, both runs: result %h", results[SCREEN_ID]));

    // Two columns of the spare row: retired whole
    map_clear(l, ARR_DAT);
    add_cell(l, DAT_ROWS + 3, SCREEN_COL);
    add_cell(l, DAT_ROWS + 3, 40);
    screen_array(SCREEN_ID, 1, '0);
    expect_retest("spare row in two columns", SCREEN_ID, 1);
    want.spare[3].row = '0;
    expect_entry("spare row in two columns", SCREEN_ID, want);

    // First run only: a transient that changes nothing
    map_clear(l, ARR_DAT);
    add_cell(l, DAT_ROWS + 3, SCREEN_COL, 1);
    screen_array(SCREEN_ID, 1, '0);
    expect_retest("spare row, first run only", SCREEN_ID, 1);
    expect_entry("spare row, first run only", SCREEN_ID, '0);
    if (results[SCREEN_ID].hard || results[SCREEN_ID].transient || results[SCREEN_ID].failed)
      fail($sformatf("spare row, first run only: result %h", results[SCREEN_ID]));

    // Without a screen the allocation adds nothing, so there is no retest
    map_clear(l, ARR_DAT);
    add_cell(l, DAT_ROWS + 3, SCREEN_COL);
    screen_array(SCREEN_ID, 0, '0);
    expect_retest("spare row, no screen", SCREEN_ID, 0);
    expect_entry("spare row, no screen", SCREEN_ID, '0);

    // Later power-on at nominal: spare row 3 is clean but stays retired, so
    // row 77 goes on another spare and four such rows are one too many
    map_clear(l, ARR_DAT);
    rows = '{77};
    add_wide_rows(l, rows);
    screen_array(SCREEN_ID, 0, retired_start(0, 0));
    expect_retest("retired spare, new row", SCREEN_ID, 1);
    if (!image[SCREEN_ID].retired[3] || image[SCREEN_ID].spare[3].valid ||
        image[SCREEN_ID].spare[3].row != SCREEN_RETIRED_ROW || image[SCREEN_ID].spare[3].cand ||
        !has_row_cand(image[SCREEN_ID], 77) || results[SCREEN_ID].rows_used != 1)
      fail($sformatf("retired spare, new row: image %h", image[SCREEN_ID]));
    map_clear(l, ARR_DAT);
    rows = '{10, 20, 30, 77};
    add_wide_rows(l, rows);
    screen_array(SCREEN_ID, 0, retired_start(0, 0));
    if (!results[SCREEN_ID].unrepairable) fail("retired spare, four rows: not unrepairable");

    // The exception: with column 11 fused the retired row serves again, and
    // its entry is an ordinary spare from then on
    map_clear(l, ARR_DAT);
    rows = '{10, 20, 30, 77};
    add_wide_rows(l, rows);
    add_cell(l, DAT_ROWS + 3, SCREEN_COL);
    screen_array(SCREEN_ID, 0, retired_start(1, SCREEN_COL));
    if (results[SCREEN_ID].unrepairable || results[SCREEN_ID].rows_used != 4 ||
        image[SCREEN_ID].retired[3] || !image[SCREEN_ID].spare[3].valid ||
        image[SCREEN_ID].col.idx != BIT_IDX_W'(SCREEN_COL) || !image[SCREEN_ID].col.fused)
      fail($sformatf("column exception: result %h image %h", results[SCREEN_ID], image[SCREEN_ID]));
    foreach (rows[i])
      if (!has_row_cand(image[SCREEN_ID], rows[i])) fail($sformatf("column exception: row %0d", rows[i]));

    // Another fused column, or none, and the row stays out of use
    map_clear(l, ARR_DAT);
    add_wide_rows(l, rows);
    screen_array(SCREEN_ID, 0, retired_start(1, 12));
    if (!results[SCREEN_ID].unrepairable) fail("column exception under column 12: not unrepairable");

    // Unused retired row rewritten by a retest keeps its column
    map_clear(l, ARR_DAT);
    rows = '{77};
    add_wide_rows(l, rows);
    screen_array(SCREEN_ID, 0, retired_start(1, SCREEN_COL));
    if (!image[SCREEN_ID].retired[3] || image[SCREEN_ID].spare[3].row != SCREEN_RETIRED_ROW ||
        image[SCREEN_ID].spare[3].valid)
      fail($sformatf("unused exception row: image %h", image[SCREEN_ID]));
  endtask

  task automatic directed_screen_spio();
    int id;
    int l;
    int spio;
    img_entry_t want;
    id = 41;
    l = lane_of(id);
    spio = spio_index(ARR_DAT);

    // Spare I/O cell in both runs, spare I/O unused: retired
    map_clear(l, ARR_DAT);
    add_cell(l, 50, spio);
    screen_array(id, 1, '0);
    expect_retest("spare I/O, both runs", id, 1);
    want = '0;
    want.spio_retired = 1'b1;
    want.col.cand = 1'b1;
    expect_entry("spare I/O, both runs", id, want);
    if (!results[id].hard || !results[id].spio_bad || results[id].transient)
      fail($sformatf("spare I/O, both runs: result %h", results[id]));

    // First run only
    map_clear(l, ARR_DAT);
    add_cell(l, 50, spio, 1);
    screen_array(id, 1, '0);
    expect_retest("spare I/O, first run only", id, 1);
    expect_entry("spare I/O, first run only", id, '0);
    if (results[id].hard || results[id].transient)
      fail($sformatf("spare I/O, first run only: result %h", results[id]));

    // Spare I/O in use for column 37: it stays, and row 300 takes a spare row
    map_clear(l, ARR_DAT);
    for (int r = 100; r < 105; r++) add_cell(l, r, 37);
    add_cell(l, 300, spio);
    screen_array(id, 1, '0);
    expect_retest("spare I/O in use", id, 1);
    if (image[id].spio_retired || !image[id].col.valid || image[id].col.idx != 37 ||
        !image[id].col.cand || !has_row_cand(image[id], 300))
      fail($sformatf("spare I/O in use: image %h", image[id]));

    // Retired spare I/O already: nothing new
    map_clear(l, ARR_DAT);
    add_cell(l, 50, spio);
    want.col.cand = 1'b0;
    screen_array(id, 1, want);
    expect_retest("retired spare I/O", id, 0);
    expect_entry("retired spare I/O", id, want);
  endtask

  // Dropped sessions: a pulse in the load, in the March, with the run's end
  // and in the drain after it, and a level held from the run's start. The
  // session still ends with o_done but leaves no result, no image write and
  // no retest, and the next run of the array is whole. A drop once the final
  // allocation has started comes too late and changes nothing.
  int done_pulses;

  always @(posedge clk) if (ra_done) done_pulses++;

  task automatic drive_drop(int where);
    case (where)
      0: begin
        @(posedge run_start);
        @(posedge clk);
        session_drop <= 1'b1;
        @(posedge clk);
        session_drop <= 1'b0;
      end
      1: begin
        @(posedge ra_ready);
        repeat (1500) @(posedge clk);
        session_drop <= 1'b1;
        @(posedge clk);
        session_drop <= 1'b0;
      end
      2: begin
        @(posedge run_end);
        session_drop <= 1'b1;
        @(posedge clk);
        session_drop <= 1'b0;
      end
      3: begin
        @(posedge run_start);
        session_drop <= 1'b1;
        @(posedge ra_done);
        @(posedge clk);
        session_drop <= 1'b0;
      end
      default: begin
        @(posedge run_end);
        repeat (6) @(posedge clk);
        session_drop <= 1'b1;
        @(posedge clk);
        session_drop <= 1'b0;
      end
    endcase
  endtask

  task automatic directed_drop();
    int l;
    int ids[$];
    int rows[$];
    img_entry_t start;
    logic [NUM_LANES-1:0] retest_mask;
    logic [NUM_LANES-1:0] overflow_mask;
    int writes_before;
    int done_before;
    l = lane_of(SCREEN_ID);
    start = '0;
    start.spare[0].valid = 1'b1;
    start.spare[0].fused = 1'b1;
    start.spare[0].row = 5;
    fused_clear(fused[SCREEN_ID]);
    fused[SCREEN_ID].row_valid[0] = 1;
    fused[SCREEN_ID].row[0] = 5;
    for (int where = 0; where < 5; where++) begin
      string tag;
      tag = $sformatf("drop %0d", where);
      map_clear(l, ARR_DAT);
      rows = '{77, 90};
      add_wide_rows(l, rows);
      add_cell(l, DAT_ROWS + 3, SCREEN_COL);
      image[SCREEN_ID] = start;
      results[SCREEN_ID] = result_t'(32'h0000_0001);
      result_writes[SCREEN_ID] = 0;
      had_retest[SCREEN_ID] = 0;
      writes_before = image_writes;
      done_before = done_pulses;
      ids.delete();
      ids.push_back(SCREEN_ID);
      screen_run = 1'b1;
      fork
        drive_drop(where);
        run_once(ARR_DAT, ids, 0, retest_mask, overflow_mask);
      join
      screen_run = 1'b0;
      repeat (4) @(posedge clk);
      if (done_pulses != done_before + 1) fail($sformatf("%s: %0d done pulses", tag, done_pulses - done_before));
      if (image_writes != writes_before || image[SCREEN_ID] !== start)
        fail($sformatf("%s: image written", tag));
      if (result_writes[SCREEN_ID] != 0 || retest_mask != '0 ||
          results[SCREEN_ID] != result_t'(32'h0000_0001)) begin
        fail($sformatf("%s: %0d results, retest mask %h", tag, result_writes[SCREEN_ID], retest_mask));
      end
      ra_checks::one_array(SCREEN_ID, 1, {tag, ", next run"});
      if (!has_row_cand(image[SCREEN_ID], 77) || !has_row_cand(image[SCREEN_ID], 90))
        fail($sformatf("%s, next run: rows not repaired", tag));
    end
    fused_clear(fused[SCREEN_ID]);
  endtask

  // Drops in the final allocation. Before the session's first result entry
  // the session gives none. Once one has gone out, the rest follow and the
  // commit flag, which RET_STATUS follows, stays up until the next session
  // is set up.
  localparam int unsigned DROP_ID_A = 40;
  localparam int unsigned DROP_ID_B = 41;

  task automatic drop_after_results(int count, output bit commit_seen, output int writes_seen);
    int seen;
    seen = 0;
    commit_seen = 1'b0;
    while (seen < count) begin
      @(posedge clk);
      if (res_wr.valid) seen++;
    end
    #0.1;
    commit_seen = ra_commit;
    writes_seen = result_writes[DROP_ID_A] + result_writes[DROP_ID_B];
    session_drop <= 1'b1;
    @(posedge clk);
    session_drop <= 1'b0;
  endtask

  task automatic directed_drop_final();
    int ids[$];
    logic [NUM_LANES-1:0] retest_mask;
    logic [NUM_LANES-1:0] overflow_mask;
    bit commit_seen;
    int writes_seen;
    ids = '{DROP_ID_A, DROP_ID_B};
    if (lane_of(DROP_ID_A) == lane_of(DROP_ID_B)) fail("drop arrays on one lane");

    // Both arrays clean: the drop after the first entry changes nothing
    foreach (ids[i]) begin
      map_clear(lane_of(ids[i]), ARR_DAT);
      image[ids[i]] = '0;
      results[ids[i]] = '0;
      result_writes[ids[i]] = 0;
    end
    if (ra_commit) fail("commit flag up before the session");
    fork
      drop_after_results(1, commit_seen, writes_seen);
      run_once(ARR_DAT, ids, 0, retest_mask, overflow_mask);
    join
    if (!commit_seen || writes_seen != 1) fail($sformatf("drop after a result: commit %0d", commit_seen));
    foreach (ids[i]) begin
      if (result_writes[ids[i]] != 1 || results[ids[i]] != result_t'(32'h0000_0001))
        fail($sformatf("drop after a result: array %0d, %0d results", ids[i], result_writes[ids[i]]));
    end
    if (!ra_commit) fail("commit flag fell before the next session");
    @(posedge clk);
    act_drv <= '{clear: 1'b1, valid: 1'b0, id: '0};
    @(posedge clk);
    act_drv <= '0;
    #0.1;
    if (ra_commit) fail("commit flag still up after the next session's clear");

    // Both arrays add a spare row: a drop as the
    // first run's final allocation starts leaves both entries and asks for
    // no retest
    map_clear(lane_of(DROP_ID_A), ARR_DAT);
    add_cell(lane_of(DROP_ID_A), 77, 5);
    add_cell(lane_of(DROP_ID_A), 77, 6);
    map_clear(lane_of(DROP_ID_B), ARR_DAT);
    add_cell(lane_of(DROP_ID_B), 90, 5);
    add_cell(lane_of(DROP_ID_B), 90, 6);
    foreach (ids[i]) begin
      results[ids[i]] = result_t'(32'h0000_0001);
      result_writes[ids[i]] = 0;
    end
    fork
      begin
        @(posedge run_end);
        repeat (3) @(posedge clk);
        session_drop <= 1'b1;
        @(posedge clk);
        session_drop <= 1'b0;
      end
      run_once(ARR_DAT, ids, 0, retest_mask, overflow_mask);
    join
    if (retest_mask != '0 || ra_commit) fail("drop in the final allocation: retest asked or committed");
    foreach (ids[i]) begin
      if (result_writes[ids[i]] != 0 || results[ids[i]] != result_t'(32'h0000_0001) || image[ids[i]] != '0)
        fail($sformatf("drop in the final allocation: array %0d written", ids[i]));
    end

    // Without a drop the same session writes no entry in its first run, and
    // the retest writes each entry once
    foreach (ids[i]) result_writes[ids[i]] = 0;
    run_session(ARR_DAT, ids);
    foreach (ids[i]) begin
      if (!had_retest[ids[i]] || result_writes[ids[i]] != 1 || results[ids[i]].rows_used != 1)
        fail($sformatf("retest after a dropped run: array %0d", ids[i]));
    end
  endtask

  // Spares that the fuses retired, with no failing cell, read clean in the
  // result entry
  task automatic directed_retired_bits();
    int id;
    id = 121;
    map_clear(lane_of(id), ARR_DAT);
    fused_clear(fused[id]);
    fused[id].retired[3] = 1;
    fused[id].spio_retired = 1;
    ra_checks::one_array(id, 1, "retired spare row and spare I/O");
    if (results[id] != result_t'(32'h0000_0001))
      fail($sformatf("retired spare row and spare I/O: result %h", results[id]));

    id = 10;
    map_clear(lane_of(id), ARR_DAT);
    fused_clear(fused[id]);
    fused[id].retired[1] = 1;
    fused[id].spio_retired = 1;
    add_cell(lane_of(id), 200, 30);
    ra_checks::one_array(id, 1, "retired spares, one failing cell");
    if (results[id].spare_bad != '0 || results[id].spio_bad)
      fail($sformatf("retired spares, one failing cell: result %h", results[id]));

    id = 140;
    map_clear(lane_of(id), ARR_TAG);
    fused_clear(fused[id]);
    fused[id].retired[0] = 1;
    ra_checks::one_array(id, 1, "retired tag spare row");
    if (results[id] != result_t'(32'h0000_0001))
      fail($sformatf("retired tag spare row: result %h", results[id]));

    // Retired spares that fail again are reported, spare row 2 in an
    // included column and the spare I/O in a main row
    id = 12;
    map_clear(lane_of(id), ARR_DAT);
    fused_clear(fused[id]);
    fused[id].retired[2] = 1;
    fused[id].spio_retired = 1;
    add_cell(lane_of(id), DAT_ROWS + 2, 40);
    add_cell(lane_of(id), 300, DAT_BITS);
    ra_checks::one_array(id, 1, "failing retired spares");
    if (results[id].spare_bad != 4'b0100 || !results[id].spio_bad)
      fail($sformatf("failing retired spares: result %h", results[id]));
  endtask

  // Random repairable maps
  int optimal_count;

  function automatic void random_map(int lane, arr_type_e t);
    int rows;
    int spio;
    int excl;
    int usable;
    int row_faults;
    int col_mode;
    bit used_row[int];
    used_row.delete();
    map_clear(lane, t);
    rows = main_rows(t);
    spio = spio_index(t);
    if ($urandom_range(0, 19) == 0) return;
    excl   = ($urandom_range(0, 1) == 0) ? spio : $urandom_range(0, spio - 1);

    // Spare rows: clean, a cell in the excluded column, or unusable
    usable = 0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      int kind;
      int other;
      kind  = $urandom_range(0, 99);
      other = $urandom_range(0, spio);
      if (other == excl) other = (other + 1) % (spio + 1);
      if (kind < 65) begin
        usable++;
      end else if (kind < 80) begin
        add_cell(lane, rows + i, excl);
        usable++;
      end else if (kind < 90) begin
        add_cell(lane, rows + i, other);
      end else begin
        add_cell(lane, rows + i, other);
        add_cell(lane, rows + i, (other + 7) % (spio + 1));
      end
    end

    // Main rows that need a spare
    row_faults = $urandom_range(0, 4);
    if (row_faults > usable) row_faults = usable;
    for (int k = 0; k < row_faults; k++) begin
      int r;
      int c;
      int kind;
      do r = $urandom_range(0, rows - 1); while (used_row.exists(r));
      used_row[r] = 1;
      c = $urandom_range(0, spio);
      if (c == excl) c = (c + 1) % (spio + 1);
      add_cell(lane, r, c);
      kind = $urandom_range(0, 9);
      if (kind < 3) begin
        add_cell(lane, r, $urandom_range(0, spio));
      end else if (kind < 5) begin
        for (int b = 0; b < 8; b++) add_cell(lane, r, $urandom_range(0, spio));
      end else if (kind < 6) begin
        if (r + 1 < rows && !used_row.exists(r + 1) && k + 1 < row_faults) begin
          used_row[r+1] = 1;
          add_cell(lane, r + 1, c);
          add_cell(lane, r + 1, (c + 3) % (spio + 1));
          k++;
        end
      end
    end

    // The excluded column: nothing, a few cells, a segment or all of it
    col_mode = $urandom_range(0, 9);
    if (col_mode < 3) begin
    end else if (col_mode < 6) begin
      int cells;
      cells = $urandom_range(1, 7);
      for (int k = 0; k < cells; k++)
      add_cell(lane, $urandom_range(0, rows + NUM_SPARE_ROWS - 1), excl);
    end else if (col_mode < 8) begin
      int first;
      int last;
      first = (t == ARR_DAT && $urandom_range(0, 1) == 1) ? 256 : 0;
      last  = (t == ARR_DAT && first == 0 && $urandom_range(0, 1) == 1) ? 255 : rows - 1;
      for (int r = first; r <= last; r++) add_cell(lane, r, excl);
    end else begin
      for (int r = 0; r < rows + NUM_SPARE_ROWS; r++) add_cell(lane, r, excl);
    end
  endfunction

  // Fused repair for some maps: the column and a few rows of a valid repair,
  // put on random spares (a bad one must then be retired), and sometimes a
  // retired spare. Kept only if the map stays repairable with it.
  function automatic void random_fuses(int lane, int id);
    int best_col;
    int rows;
    int spio;
    int fused_rows;
    fused_clear(fused[id]);
    if ($urandom_range(0, 99) >= 15) return;
    if (min_spares(hard_map[lane], fused[id], best_col) < 0) return;
    rows = main_rows(hard_map[lane].kind);
    spio = spio_index(hard_map[lane].kind);
    if (best_col != spio && $urandom_range(0, 1) == 1) begin
      fused[id].col_valid = 1;
      fused[id].col = best_col;
    end else if (best_col == spio && $urandom_range(0, 9) == 0) begin
      fused[id].spio_retired = 1;
    end
    fused_rows = 0;
    for (int r = 0; r < rows && fused_rows < 2; r++) begin
      word_t keep;
      keep = '0;
      for (int b = 0; b < spio; b++) keep[b] = (b != best_col);
      keep[spio] = (best_col != spio);
      if ((hard_map[lane].fails[r] & keep) != '0 && $urandom_range(0, 1) == 1) begin
        int spare;
        do spare = $urandom_range(0, NUM_SPARE_ROWS - 1); while (fused[id].row_valid[spare]);
        fused[id].row_valid[spare] = 1;
        fused[id].row[spare] = r;
        fused_rows++;
      end
    end
    if ($urandom_range(0, 9) == 0) begin
      int spare;
      spare = $urandom_range(0, NUM_SPARE_ROWS - 1);
      if (!fused[id].row_valid[spare]) fused[id].retired[spare] = 1;
    end
    if (min_spares(hard_map[lane], fused[id], best_col) < 0) fused_clear(fused[id]);
  endfunction

  int fused_maps;

  task automatic random_maps(int count);
    int done;
    int repaired;
    int misses;
    int session;
    done = 0;
    repaired = 0;
    misses = 0;
    session = 0;
    optimal_count = 0;
    while (done < count) begin
      arr_type_e t;
      int ids[$];
      int base;
      int size;
      ids.delete();
      case (session % 10)
        3: begin
          t = ARR_TAG;
          base = TAG_ID_BASE;
          size = NUM_TAG_ARRAYS;
        end
        7: begin
          t = ARR_SF;
          base = SF_ID_BASE;
          size = NUM_SF_ARRAYS;
        end
        5: begin
          t = ARR_SPARE;
          base = SPARE_ID_BASE;
          size = NUM_SPARE_ARRAYS;
        end
        default: begin
          t = ARR_DAT;
          base = $urandom_range(0, NUM_DAT_ARRAYS - NUM_LANES);
          size = NUM_LANES;
        end
      endcase
      if (size > count - done) size = count - done;
      for (int k = 0; k < size; k++) begin
        int id;
        id = (t == ARR_DAT) ? data_at(base + k) : base + k;
        ids.push_back(id);
        random_map(lane_of(id), t);
        random_fuses(lane_of(id), id);
        if (fused[id].col_valid || fused[id].spio_retired ||
            fused[id].row_valid.or() || fused[id].retired.or()) begin
          fused_maps++;
        end
        image[id] = fused_image(fused[id]);
        result_writes[id] = 0;
      end
      run_session(t, ids);
      foreach (ids[i]) begin
        int id;
        int best;
        int best_col;
        id = ids[i];
        if (ra_checks::check_array(
                id, had_retest[id] || results[id].hard, $sformatf("map %0d", done + i)
            )) begin
          repaired++;
          best = min_spares(kept_map(lane_of(id), 1), fused[id], best_col);
          if (spares_used(image[id]) == best) optimal_count++;
        end else begin
          misses++;
          print_map(hard_map[lane_of(id)], $sformatf("  map %0d", done + i));
        end
      end
      done += size;
      session++;
    end
    $display(
        "repaired %0d of %0d (%0d with the fewest spares, %0d from a fused repair, %0d overflow reruns)",
        repaired, count, optimal_count, fused_maps, overflow_reruns);
    if (repaired * 100 < count * 99)
      fail($sformatf("repaired %0d of %0d, below 99%%", repaired, count));
  endtask

  // Random maps with transient single cells in one of the two runs
  task automatic repeat_maps(int count);
    int done;
    int checked;
    int passed;
    int session;
    done = 0;
    checked = 0;
    passed = 0;
    session = 0;
    while (done < count) begin
      int ids  [$];
      int size;
      ids.delete();
      size = (count - done < NUM_LANES) ? count - done : NUM_LANES;
      for (int k = 0; k < size; k++) begin
        int id;
        int l;
        id = data_at((session * 40) % (NUM_DAT_ARRAYS - NUM_LANES + 1) + k);
        l  = lane_of(id);
        ids.push_back(id);
        random_map(l, ARR_DAT);
        random_fuses(l, id);
        trans_run[l] = $urandom_range(1, 2);
        for (int t = $urandom_range(1, 3); t > 0; t--) begin
          add_cell(l, $urandom_range(0, DAT_ROWS - 1), $urandom_range(0, DAT_BITS), 1);
        end
        // Spare rows, fused ones among them, fail in one run or the other
        if ($urandom_range(0, 2) == 0)
          add_cell(l, DAT_ROWS + $urandom_range(0, NUM_SPARE_ROWS - 1), $urandom_range(0, DAT_BITS),
                   1);
        if ($urandom_range(0, 2) == 0)
          add_cell(l, DAT_ROWS + $urandom_range(0, NUM_SPARE_ROWS - 1), $urandom_range(0, DAT_BITS),
                   2);
        image[id] = fused_image(fused[id]);
        result_writes[id] = 0;
      end
      run_session(ARR_DAT, ids);
      foreach (ids[i]) begin
        int id;
        int best_col;
        id = ids[i];
        if (results[id].overflow || !had_retest[id]) continue;
        if (min_spares(kept_map(lane_of(id), 1), fused[id], best_col) < 0) continue;
        checked++;
        if (ra_checks::check_array(
                id, 1, $sformatf("repeat map %0d", done + i)
            ) && ra_checks::check_repeat(
                id, $sformatf("repeat map %0d", done + i)
            )) begin
          passed++;
        end else begin
          print_map(hard_map[lane_of(id)], $sformatf("  hard %0d", done + i));
          print_map(trans_map[lane_of(id)], $sformatf(
                    "  transient (run %0d) %0d", trans_run[lane_of(id)], done + i));
        end
      end
      done += size;
      session++;
    end
    $display(
        "repeat-run rule held for %0d of %0d retested maps, %0d candidates over no cell failing in both runs",
        passed, checked, rr_coarse);
    if (passed != checked || checked == 0)
      fail($sformatf("repeat-run rule held for %0d of %0d", passed, checked));
  endtask

  // Directed cases
  task automatic directed_unrepairable();
    int id;
    int pulses;
    id = 5;
    map_clear(lane_of(id), ARR_DAT);
    fused_clear(fused[id]);
    for (int k = 0; k < 5; k++) begin
      add_cell(lane_of(id), 100 + 20 * k, 3);
      add_cell(lane_of(id), 100 + 20 * k, 9);
    end
    pulses = unrep_pulses;
    ra_checks::one_array(id, 0, "beyond capacity");
    if (unrep_pulses == pulses) fail("no unrepairable pulse");
  endtask

  task automatic directed_spare_after_alloc();
    int id;
    int l;
    id = 6;
    l  = lane_of(id);
    // Row 5 takes a spare early; spare 0 fails later in two columns
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    add_cell(l, 5, 10);
    add_cell(l, 5, 11);
    add_cell(l, DAT_ROWS + 0, 20);
    add_cell(l, DAT_ROWS + 0, 40);
    ra_checks::one_array(id, 1, "spare bad after allocation");
    if (!results[id].spare_bad[0]) fail("spare 0 not flagged bad");

    // Same with spare 0 fused to row 5: it is retired and row 5 moves
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    fused[id].row_valid[0] = 1;
    fused[id].row[0] = 5;
    add_cell(l, 5, 10);
    add_cell(l, 5, 11);
    add_cell(l, DAT_ROWS + 0, 20);
    add_cell(l, DAT_ROWS + 0, 40);
    ra_checks::one_array(id, 1, "fused spare bad");
    if (!image[id].retired[0] || !image[id].spare[0].cand || image[id].spare[0].valid) begin
      fail("fused bad spare not retired as a candidate");
    end
  endtask

  task automatic directed_spio_cell_with_col();
    int id;
    int l;
    id = 7;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    for (int k = 0; k < 5; k++) add_cell(l, 60 + 31 * k, 37);
    add_cell(l, 300, DAT_BITS);
    ra_checks::one_array(id, 1, "spare I/O cell with column repair");
    if (!image[id].col.valid || image[id].col.idx != 37) fail("column 37 not repaired");
  endtask

  task automatic directed_spare_meets_spio();
    int id;
    int l;
    id = 8;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    add_cell(l, DAT_ROWS + 1, DAT_BITS);
    for (int r = 0; r < DAT_ROWS; r++) add_cell(l, r, 20);
    add_cell(l, 70, 2);
    add_cell(l, 71, 90);
    add_cell(l, 400, 127);
    ra_checks::one_array(id, 1, "spare row meets spare I/O");
    if (image[id].spare[1].valid) fail("spare 1 used though its spare I/O cell fails");
  endtask

  task automatic directed_spare_bad_in_excluded();
    int id;
    int l;
    id = 9;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    for (int r = 0; r < DAT_ROWS; r++) add_cell(l, r, 37);
    add_cell(l, DAT_ROWS + 2, 37);
    for (int k = 0; k < 4; k++) begin
      add_cell(l, 10 + 100 * k, 1);
      add_cell(l, 10 + 100 * k, 2);
    end
    ra_checks::one_array(id, 1, "spare bad only in excluded column");
    if (!image[id].spare[2].valid) fail("spare 2 not used");
  endtask

  // Column 12 fills exactly the spare rows with single cells and is kept in
  // the cell table. Column 50 then needs the spare column, and the map is
  // repairable only if column 12 was not excluded one fail early.
  task automatic directed_column_at_limit();
    int id;
    int l;
    id = 13;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    for (int k = 0; k < NUM_SPARE_ROWS; k++) add_cell(l, 20 + 10 * k, 12);
    for (int k = 0; k <= NUM_SPARE_ROWS; k++) add_cell(l, 200 + 10 * k, 50);
    ra_checks::one_array(id, 1, "column at the spare-row limit");
    if (!image[id].col.valid || image[id].col.idx != 50) fail("column 50 not repaired");
  endtask

  // Spare row 0 sits at the first physical row past the main rows, so a
  // lane that counts it with the main rows calls a column must-repair one
  // fail early. Column 12 fails in four main rows, one per spare row, and
  // column 50 in five, which takes the spare I/O. Spare row 0 also fails in
  // column 12, in the first run only, in both runs, or not at all.
  task automatic directed_spare_row0_count();
    int id;
    int l;
    id = 15;
    l  = lane_of(id);
    for (int variant = 0; variant < 3; variant++) begin
      map_clear(l, ARR_DAT);
      fused_clear(fused[id]);
      trans_run[l] = 1;
      // One stuck value for every failing row, so every row of a column
      // fails in the same read elements and the lane counts them together
      for (int r = 0; r < DAT_PHYS_ROWS; r++) stuck_one[l][r] = 1'b0;
      for (int k = 0; k <= NUM_SPARE_ROWS; k++) add_cell(l, 100 + 10 * k, 50);
      for (int k = 0; k < NUM_SPARE_ROWS; k++) add_cell(l, 300 + 10 * k, 12);
      if (variant < 2) add_cell(l, DAT_ROWS + 0, 12, variant == 0 ? 1 : 0);
      ra_checks::one_array(id, variant != 1, $sformatf(
                           "spare row 0 in a column at the limit (%0d)", variant));
      // Column 50 is the only column that must be repaired, so column 12 is
      // included and the failing spare row 0 is bad in both runs
      if (variant == 1 && !results[id].spare_bad[0])
        fail("spare 0 failing in column 12 not flagged bad");
    end
  endtask

  task automatic directed_lockstep();
    int ids[$];
    int back_to_back;
    int same_lane;
    back_to_back = evt_back_to_back;
    same_lane = evt_same_lane;
    // Positions 40 to 71 cross a window, so most lanes carry ways 8 to 15
    for (int k = 0; k < NUM_LANES; k++) begin
      int id;
      int l;
      id = data_at(40 + k);
      l  = lane_of(id);
      ids.push_back(id);
      map_clear(l, ARR_DAT);
      fused_clear(fused[id]);
      image[id] = '0;
      result_writes[id] = 0;
      // Column faults in lockstep on every lane
      for (int r = 0; r < DAT_ROWS; r++) add_cell(l, r, 44 + (id % 3));
      // Adjacent failing rows give back-to-back events on one lane
      if (k == 4) begin
        for (int r = 200; r < 204; r++) begin
          add_cell(l, r, 1);
          add_cell(l, r, 2);
        end
      end
    end
    run_session(ARR_DAT, ids);
    if (seen_overflow != '0) fail($sformatf("lockstep columns overflowed lanes %h", seen_overflow));
    foreach (ids[i]) begin
      if (!ra_checks::check_array(ids[i], 1, "lockstep"))
        fail($sformatf("lockstep array %0d", ids[i]));
    end
    if (evt_same_lane == same_lane) fail("no back-to-back events on one lane");
    if (evt_back_to_back == back_to_back) fail("no events in consecutive cycles");
  endtask

  // Hard multi-bit row 40 in both runs, a transient cell in one run only
  task automatic directed_hard_and_transient();
    int id;
    int l;
    id = 10;
    l  = lane_of(id);
    for (int run = 1; run <= 2; run++) begin
      map_clear(l, ARR_DAT);
      fused_clear(fused[id]);
      trans_run[l] = run;
      add_cell(l, 40, 3);
      add_cell(l, 40, 4);
      add_cell(l, 200, 77, 1);
      ra_checks::one_array(id, 1, $sformatf("hard and transient (run %0d)", run));
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (image[id].spare[i].valid && image[id].spare[i].cand && image[id].spare[i].row != 40) begin
          fail($sformatf("transient row %0d became a candidate", image[id].spare[i].row));
        end
      end
      if (!has_row_cand(image[id], 40)) fail("hard row 40 is not a candidate");
      if (image[id].col.valid && image[id].col.cand) fail("column candidate from a transient");
      if (!results[id].transient) fail($sformatf("no transient flag after run-%0d transient", run));
    end
  endtask

  // Spare arrays are analysed as data arrays on lane 8p: a repair with a
  // spare row in the data's spare rows (512 and up), a column repair at the
  // data's spare I/O, and the first-run flag of arrays unrepairable in both
  // runs or in the retest only
  task automatic directed_spare_arrays();
    int ids[$];
    int flags_before;
    ids = '{176, 177, 178, 179};
    foreach (ids[i]) begin
      map_clear(lane_of(ids[i]), ARR_SPARE);
      fused_clear(fused[ids[i]]);
      image[ids[i]] = '0;
      result_writes[ids[i]] = 0;
    end

    // 176: one row and a failing spare row; 177: a whole column, spare rows
    // included; 178: five rows in two columns in both runs; 179: a cell
    // that gets a spare row, and the five rows in the retest only
    add_cell(lane_of(176), 300, 17);
    add_cell(lane_of(176), 300, 90);
    add_cell(lane_of(176), DAT_ROWS + 1, 40);
    add_cell(lane_of(176), DAT_ROWS + 1, 41);
    for (int r = 0; r < DAT_PHYS_ROWS; r++) add_cell(lane_of(177), r, 64);
    for (int k = 0; k < 5; k++) begin
      add_cell(lane_of(178), 100 + 20 * k, 3);
      add_cell(lane_of(178), 100 + 20 * k, 9);
      add_cell(lane_of(179), 100 + 20 * k, 3, 2);
      add_cell(lane_of(179), 100 + 20 * k, 9, 2);
    end
    add_cell(lane_of(179), 7, 120);
    flags_before = first_unrep_flags;
    run_session(ARR_SPARE, ids);

    if (!ra_checks::check_array(176, 1, "spare 176")) fail("spare 176 not repaired");
    if (results[176].spare_bad != 4'b0010) fail("spare 176: spare row 1 not reported bad");
    if (!ra_checks::check_array(177, 1, "spare 177") || !image[177].col.valid || image[177].col.idx != 7'd64) begin
      fail("spare 177: column 64 not excluded");
    end
    if (!results[178].unrepairable || !results[179].unrepairable) fail("spares 178 and 179 not unrepairable");
    if (!had_retest[178] || !had_retest[179]) fail("spares 178 and 179 not retested");
    if (first_unrep_flags != flags_before + 1 || !first_run_unrep[178] || first_run_unrep[179]) begin
      fail("first-run unrepairable flags of spares 178 and 179");
    end
  endtask

  function automatic bit has_row_cand(img_entry_t e, int row);
    /*verilator no_inline_task*/
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (e.spare[i].valid && e.spare[i].cand && int'(e.spare[i].row) == row) return 1;
    end
    return 0;
  endfunction

  task automatic directed_repeat_run();
    int id;
    int l;
    int hard_rows[3] = '{10, 20, 30};
    int hard_cols[3] = '{5, 5, 7};
    id = 11;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    trans_run[l] = 1;
    for (int k = 0; k < 3; k++) add_cell(l, hard_rows[k], hard_cols[k]);
    add_cell(l, 40, 7, 1);
    add_cell(l, 50, 7, 1);
    ra_checks::one_array(id, 1, "repeat run");
    if (!had_retest[id]) fail("no retest run");
    for (int k = 0; k < 3; k++) begin
      bit covered;
      covered = has_row_cand(image[id], hard_rows[k]) ||
          (image[id].col.valid && image[id].col.cand && int'(image[id].col.idx) == hard_cols[k]);
      if (!covered)
        fail($sformatf("hard cell (%0d,%0d) not covered by a candidate", hard_rows[k], hard_cols[k]
             ));
    end
  endtask

  // A cell that fails in the first run only gets a spare row that the clean
  // second run drops
  task automatic directed_first_run_only();
    int id;
    int l;
    int pulses;
    id = 14;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    trans_run[l] = 1;
    add_cell(l, 100, 20, 1);
    pulses = transient_pulses;
    ra_checks::one_array(id, 1, "first-run-only cell");
    if (!had_retest[id]) fail("no retest after a first-run fail");
    if (!results[id].transient) fail("first-run-only cell not flagged transient");
    if (results[id].hard) fail("first-run-only cell flagged hard");
    if (spares_used(image[id]) != 0) fail("clean second run kept an allocation");
    if (transient_pulses == pulses) fail("no transient pulse for a first-run-only cell");
  endtask

  // Column 3 fails in rows 5 to 10 in both runs, and row 5 also fails in
  // column 7 in the first run only. The first run's spare row for row 5 is
  // replaced by the column alone in the second run.
  task automatic directed_row_replaced();
    int id;
    int l;
    id = 15;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    trans_run[l] = 1;
    for (int r = 5; r <= 10; r++) add_cell(l, r, 3);
    add_cell(l, 5, 7, 1);
    ra_checks::one_array(id, 1, "row replaced by column");
    if (!had_retest[id]) fail("no retest after a new allocation");
    if (!image[id].col.valid || int'(image[id].col.idx) != 3 || !image[id].col.cand)
      fail("hard column 3 is not a candidate");
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (image[id].spare[i].valid) fail($sformatf("row %0d kept a spare", image[id].spare[i].row));
    end
    if (!results[id].hard) fail("hard column not reported hard");
    if (!results[id].transient) fail("dropped first-run row not flagged transient");
  endtask

  // Exchanges between a column and a spare row under the repeat-run rule.
  // Cell (30,11) fails in both runs (unless hard_cell is clear), and rows 31
  // to 35 fail in column 11 in one run only, so that run excludes column 11
  // and the other spares row 30.
  task automatic exchange_case(int id, int first_extra, int second_extra, bit wide_row, string tag,
                               bit expect_col, bit expect_transient, bit hard_cell = 1);
    int l;
    l = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    trans_run[l] = 1;
    if (hard_cell) add_cell(l, 30, 11);
    if (wide_row) add_cell(l, 30, 40, 1);
    for (int r = first_extra; r < first_extra + 5 && first_extra > 0; r++) add_cell(l, r, 11, 1);
    for (int r = second_extra; r < second_extra + 5 && second_extra > 0; r++) add_cell(l, r, 11, 2);
    ra_checks::one_array(id, 1, tag);
    if (!had_retest[id]) fail($sformatf("%s: no retest", tag));
    if (!ra_checks::check_repeat(id, tag)) fail($sformatf("%s: repeat-run rule broken", tag));
    if (expect_col) begin
      if (!image[id].col.valid || int'(image[id].col.idx) != 11 || !image[id].col.cand)
        fail($sformatf("%s: column 11 is no candidate", tag));
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (image[id].spare[i].valid)
          fail($sformatf("%s: row %0d kept a spare", tag, image[id].spare[i].row));
      end
    end else begin
      if (image[id].col.valid) fail($sformatf("%s: column kept", tag));
      if (!has_row_cand(image[id], 30)) fail($sformatf("%s: row 30 is no candidate", tag));
    end
    if (!results[id].hard) fail($sformatf("%s: not flagged hard", tag));
    if (results[id].transient != expect_transient)
      fail($sformatf("%s: transient flag %0d", tag, results[id].transient));
  endtask

  task automatic directed_exchange();
    exchange_case(16, 31, 0, 0, "column then row", 0, 1);
    exchange_case(17, 0, 31, 0, "row then column", 1, 1);
    exchange_case(18, 0, 31, 1, "two-column row then column", 1, 1);
    exchange_case(19, 31, 40, 0, "same column", 1, 0);
    // Without a common cell the column still counts as failing in every row
    exchange_case(16, 31, 40, 0, "same column, different rows", 1, 0, 0);
  endtask

  // Row 100 is on fused spare 0, whose row fails in one column per run.
  // Retired in both runs, in any cells, spare 0 and the spare that takes row
  // 100 are candidates. Retired in the kept run only, neither is, and the
  // array is transient. Retired in the first run only, spare 0 stays in use
  // and the array is transient. A hard cell in row 200 or a column in rows
  // 10 to 14 brings on the retest where spare 0 alone would not.
  task automatic fused_retire_case(string tag, int first_col, int kept_col, bit hard_row,
                                   bit first_column, bit expect_retired, bit expect_cand,
                                   bit expect_transient);
    int id;
    int l;
    bit moved;
    id = 9;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    fused[id].row_valid[0] = 1;
    fused[id].row[0] = 100;
    trans_run[l] = 1;
    if (first_col >= 0 && first_col == kept_col) add_cell(l, DAT_ROWS + 0, first_col);
    else begin
      if (first_col >= 0) add_cell(l, DAT_ROWS + 0, first_col, 1);
      if (kept_col >= 0) add_cell(l, DAT_ROWS + 0, kept_col, 2);
    end
    if (hard_row) add_cell(l, 200, 5);
    if (first_column) for (int r = 10; r < 15; r++) add_cell(l, r, first_col, 1);
    ra_checks::one_array(id, 1, tag);
    if (!had_retest[id]) fail($sformatf("%s: no retest", tag));
    if (!ra_checks::check_repeat(id, tag)) fail($sformatf("%s: repeat-run rule broken", tag));
    if (image[id].retired[0] != expect_retired)
      fail($sformatf("%s: spare 0 retired %0d", tag, image[id].retired[0]));
    moved = 0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (image[id].spare[i].valid && image[id].spare[i].row == 100 && !image[id].retired[i]) begin
        moved = (i != 0);
        if (image[id].spare[i].fused == moved) fail($sformatf("%s: row 100 fused flag", tag));
        if (moved && image[id].spare[i].cand != expect_cand)
          fail($sformatf("%s: row 100 on spare %0d candidate %0d", tag, i, image[id].spare[i].cand
               ));
      end
    end
    if (moved != expect_retired) fail($sformatf("%s: row 100 not on the expected spare", tag));
    if (expect_retired && image[id].spare[0].cand != expect_cand)
      fail($sformatf("%s: retire candidate %0d", tag, image[id].spare[0].cand));
    if (!expect_retired && (image[id].spare[0].cand || !image[id].spare[0].fused))
      fail($sformatf("%s: fused spare 0 not kept as it was", tag));
    if (hard_row && !has_row_cand(image[id], 200)) fail($sformatf("%s: row 200 no candidate", tag));
    if (results[id].hard != (expect_cand || hard_row))
      fail($sformatf("%s: hard flag %0d", tag, results[id].hard));
    if (results[id].transient != expect_transient)
      fail($sformatf("%s: transient flag %0d", tag, results[id].transient));
  endtask

  task automatic directed_fused_retire();
    fused_retire_case("fused spare, different bits in both runs", 40, 90, 0, 0, 1, 1, 0);
    fused_retire_case("fused spare, same bit in both runs", 40, 40, 0, 0, 1, 1, 0);
    fused_retire_case("fused spare, kept run only", -1, 90, 1, 0, 1, 0, 1);
    fused_retire_case("fused spare, first run only", 40, -1, 0, 0, 0, 0, 1);
    // The first run excludes column 37 and so records nothing of spare row 0
    // in it, but its new column counts in every row
    fused_retire_case("fused spare under the first run's column", 37, 37, 0, 1, 1, 1, 1);
  endtask

  task automatic directed_fused_no_retest();
    int id;
    int l;
    int ids[$];
    img_entry_t image_before;
    id = 12;
    l  = lane_of(id);
    map_clear(l, ARR_DAT);
    fused_clear(fused[id]);
    fused[id].row_valid[2] = 1;
    fused[id].row[2] = 77;
    fused[id].col_valid = 1;
    fused[id].col = 9;
    add_cell(l, 77, 30);
    add_cell(l, 77, 31);
    for (int r = 0; r < DAT_ROWS; r++) add_cell(l, r, 9);
    image[id] = fused_image(fused[id]);
    image_before = image[id];
    ids.push_back(id);
    for (int k = 0; k < 2; k++) begin
      result_writes[id] = 0;
      run_session(ARR_DAT, ids);
      if (seen_retest[l]) fail("fused array asked for a retest");
      if (image[id] != image_before) fail("fused array's image changed");
      if (results[id].hard || results[id].unrepairable || !results[id].repaired)
        fail("fused array result wrong");
    end
  endtask

  // Reset in mid-run, with column faults reporting on every lane, then a
  // clean session on the same lanes must start from nothing
  task automatic directed_reset_mid_run();
    int ids[$];
    // Positions 64 to 95 are ways 8 to 11 of every bank, among them array 9
    ids_from_positions(ids, 64, NUM_LANES);
    foreach (ids[i]) begin
      int l;
      l = lane_of(ids[i]);
      map_clear(l, ARR_DAT);
      for (int r = 0; r < DAT_ROWS; r++) add_cell(l, r, 3 + i);
      make_tables(l, 0);
      lane_active[l] = 1;
      lane_bank[l] = l / 4;
      lane_slot[l] = l % 4;
      in_session[ids[i]] = 1;
    end
    @(posedge clk);
    type_drv <= ARR_DAT;
    act_drv  <= '{clear: 1'b1, valid: 1'b0, id: '0};
    foreach (ids[i]) begin
      @(posedge clk);
      act_drv <= '{clear: 1'b0, valid: 1'b1, id: ARRAY_ID_W'(ids[i])};
    end
    @(posedge clk);
    act_drv <= '0;
    run_start <= 1'b1;
    run_second <= 1'b0;
    @(posedge clk);
    run_start <= 1'b0;
    @(posedge clk);
    wait_for("o_ready");
    for (int a = 0; a < 40; a++) begin
      @(posedge clk);
      op_drv <= '{
          valid: 1'b1,
          write: 1'b0,
          value: 1'b1,
          cmp: 1'b1,
          bg: BG_SOLID,
          addr: PHYS_ADDR_W'(a)
      };
    end
    @(posedge clk);
    if (!evt.valid) fail("no events in flight at the reset");
    rst_n  <= 1'b0;
    op_drv <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (hold || overflow != '0 || ra_ready || evt.valid)
      fail("state left over from before the reset");

    // A clean session afterwards
    foreach (ids[i]) begin
      map_clear(lane_of(ids[i]), ARR_DAT);
      fused_clear(fused[ids[i]]);
      image[ids[i]] = '0;
      result_writes[ids[i]] = 0;
    end
    add_cell(lane_of(9), 33, 21);
    run_session(ARR_DAT, ids);
    foreach (ids[i]) begin
      if (!ra_checks::check_array(ids[i], 0, "after reset"))
        fail($sformatf("array %0d after the reset", ids[i]));
      if (ids[i] != 9 && (image[ids[i]] != '0 || results[ids[i]].failed))
        fail($sformatf("array %0d not clean", ids[i]));
    end
    if (!results[9].failed) fail("array 9 failed nothing after the reset");
  endtask

  task automatic directed_shared_lane();
    int ids_a[$];
    int ids_b[$];
    int l;
    l = lane_of(3);
    // Arrays 3 and 15 (bank 0, ways 3 and 15) share lane 3 in consecutive
    // sessions
    if (lane_of(15) != l) fail("arrays 3 and 15 on different lanes");
    ids_a.push_back(3);
    ids_b.push_back(15);
    fused_clear(fused[3]);
    fused_clear(fused[15]);
    image[3] = '0;
    image[15] = '0;
    result_writes[3] = 0;
    result_writes[15] = 0;
    map_clear(l, ARR_DAT);
    add_cell(l, 100, 12);
    add_cell(l, 100, 13);
    add_cell(l, 101, 50);
    run_session(ARR_DAT, ids_a);
    if (!ra_checks::check_array(3, 1, "array 3")) fail("array 3");
    map_clear(l, ARR_DAT);
    for (int r = 0; r < DAT_ROWS; r++) add_cell(l, r, 64);
    add_cell(l, 300, 1);
    add_cell(l, 300, 2);
    run_session(ARR_DAT, ids_b);
    if (!ra_checks::check_array(15, 1, "array 15")) fail("array 15");
    if (has_row_cand(image[15], 100) || has_row_cand(image[15], 101))
      fail("array 3's rows leaked into 15");
    if (!image[3].spare[0].valid && !image[3].spare[1].valid) fail("array 3's image lost");
  endtask

  // Main
  initial begin
    int seed;
    int maps;
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "ra_random";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("maps=%d", maps)) maps = 10000;
    void'($value$plusargs("trace_lane=%d", trace_lane));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    op_drv = '0;
    elem_start_drv = 1'b0;
    run_start = 1'b0;
    run_second = 1'b0;
    run_end = 1'b0;
    act_drv = '0;
    type_drv = ARR_DAT;
    bank_rpt = '0;
    for (int l = 0; l < NUM_LANES; l++) lane_active[l] = 0;
    for (int k = 0; k < BANK_DELAY; k++) op_hist[k] = '0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      image[id] = '0;
      results[id] = '0;
      result_writes[id] = 0;
      fused_clear(fused[id]);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_kind)
      "ra_random": random_maps(maps);
      "ra_repeat": repeat_maps(maps);
      "ra_spare_row0": directed_spare_row0_count();
      "ra_fused_retire": directed_fused_retire();
      "ra_screen_spare": directed_screen_spare();
      "ra_screen_spio": directed_screen_spio();
      "ra_drop": directed_drop();
      "ra_drop_final": directed_drop_final();
      "ra_retired_bits": directed_retired_bits();
      "ra_directed": begin
        directed_unrepairable();
        directed_spare_after_alloc();
        directed_spio_cell_with_col();
        directed_spare_meets_spio();
        directed_spare_bad_in_excluded();
        directed_column_at_limit();
        directed_lockstep();
        directed_hard_and_transient();
        directed_spare_arrays();
        directed_repeat_run();
        directed_first_run_only();
        directed_row_replaced();
        directed_exchange();
        directed_fused_no_retest();
        directed_shared_lane();
        directed_reset_mid_run();
      end
      default: fail($sformatf("unknown test %s", test_kind));
    endcase

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
