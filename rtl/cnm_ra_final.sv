// Final allocation at the end of a run, one active lane at a time. For each
// lane we try the decided column, or else the spare I/O and every column that
// the cell table or a spare summary names, one choice per cycle, and keep the
// feasible one with the fewest spares (ties: no column repair, then the lower
// column). Rows then go to usable spares one per cycle, each on its own slot's
// spare where it can. A retest run judges its new allocations against the
// first run's failures and looks for the first run's allocations in its own.
// Each lane's image entry is read again so that it arrives with the write, for
// the retired spares, which the lane state keeps only as unusable.
module cnm_ra_final
  import cnm_pkg::*;
  import cnm_ra_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_start,
    input  logic      [NUM_LANES-1:0]               i_active,
    input  logic                                    i_second,
    input  logic                                    i_screen,
    input  logic                                    i_drop,
    input  logic                                    i_single,
    input  logic                                    i_rerun_final,
    input  logic                                    i_clear,
    input  arr_type_e                               i_type,
    input  logic      [NUM_LANES-1:0][WINDOW_W-1:0] i_window,
    output logic                                    o_rd_en,
    output logic      [   LANE_W-1:0]               o_rd_lane,
    input  ra_state_t                               i_state,
    input  ra_state_t                               i_first,
    output logic                                    o_first_wr_en,
    output logic      [   LANE_W-1:0]               o_first_wr_lane,
    output ra_state_t                               o_first_wr_state,
    input  logic      [NUM_LANES-1:0]               i_overflow,
    input  logic      [NUM_LANES-1:0][         7:0] i_fail_count,
    input  logic      [NUM_LANES-1:0]               i_spio_seen,
    output img_req_t                                o_img_req,
    input  img_rsp_t                                i_img_rsp,
    output res_wr_t                                 o_res_wr,
    output logic                                    o_res_first_unrep,
    output logic                                    o_done,
    output logic                                    o_commit,
    output logic      [NUM_LANES-1:0]               o_retest,
    output logic                                    o_unrep,
    output logic                                    o_transient
);

  localparam int unsigned NUM_CAND = 1 + RA_CELLS + NUM_SPARE_ROWS;  // 13
  localparam int unsigned NUM_ITEMS = NUM_SPARE_ROWS + RA_CELLS;  // 12
  localparam int unsigned STEP_W = 4;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned KEY_W = COL_W + 1;
  localparam int unsigned CELL_W = $clog2(RA_CELLS);

  typedef enum logic [2:0] {
    F_IDLE,
    F_READ,
    F_LATCH,
    F_CAND,
    F_MAP,
    F_CLASS,
    F_WRITE,
    F_DONE
  } fstate_e;

  fstate_e fstate_r;
  logic [NUM_LANES-1:0] remaining_r;
  logic [LANE_W-1:0] lane_r;
  logic [STEP_W-1:0] step_r;
  ra_state_t ws;
  ra_state_t first_run;
  logic first_lost_r;
  logic first_row_lost;
  logic first_retire_lost;
  logic first_slot_kept;
  logic first_wide_lost;
  logic first_col_lost;
  logic [COL_W-1:0] spio;
  logic ws_decided;
  logic ws_fused;
  logic ws_unrep;

  // The lane's state and its first-run copy are used straight from the
  // register files' read ports. A macro's read data is good only in the
  // cycle after a read, so both files read the lane again every cycle until
  // F_WRITE has used it. Nothing else reads or writes either file meanwhile.
  assign ws = i_state;
  assign first_run = i_first;

  assign spio = spio_col(i_type);
  assign ws_decided = (ws.excl_state == EXCL_SET) | (ws.excl_state == EXCL_FUSED);
  assign ws_fused = ws.excl_state == EXCL_FUSED;
  assign ws_unrep = ws.excl_state == EXCL_UNREP;

  // Next lane
  logic [LANE_W-1:0] next_lane;
  logic [ARRAY_ID_W-1:0] lane_id;

  assign lane_id = lane_array(i_type, i_window[lane_r], lane_r);

  always_comb begin
    next_lane = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (remaining_r[l]) next_lane = LANE_W'(l);
    end
  end

  // Retired spares of the lane's image entry
  // The entry is read during F_CLASS and used straight from the read port in
  // F_WRITE, which waits for it, so none of its fields is held here.
  localparam int unsigned IMG_RD_STEP = NUM_SPARE_ROWS - 1 - IMG_RD_LATENCY;

  logic img_pending_r;
  img_req_t img_req_r;
  logic [IMG_RD_LATENCY-1:0] rd_pipe_r;
  logic old_valid;
  logic [NUM_SPARE_ROWS-1:0] old_retired;
  logic [NUM_SPARE_ROWS-1:0] old_exception;
  logic [NUM_SPARE_ROWS-1:0][BIT_IDX_W-1:0] old_col;
  logic [NUM_SPARE_ROWS-1:0] old_cand;
  logic old_spio_cand;
  /* verilator lint_off UNUSEDSIGNAL */
  img_entry_t old_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign old_entry = img_entry_t'(i_img_rsp.rdata);
  assign old_valid = rd_pipe_r[IMG_RD_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pipe_r <= '0;
    end else begin
      rd_pipe_r <= {rd_pipe_r[IMG_RD_LATENCY-2:0], img_req_r.valid & ~img_req_r.write & i_img_rsp.gnt};
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      old_retired[i] = old_entry.retired[i];
      old_exception[i] = old_entry.retired[i] & ~old_entry.spare[i].valid &
                         old_entry.spare[i].row[RETIRE_COL_BIT];
      old_col[i] = old_entry.spare[i].row[BIT_IDX_W-1:0];
      old_cand[i] = old_entry.retired[i] & old_entry.spare[i].cand;
    end
    old_spio_cand = old_entry.spio_retired & old_entry.col.cand;
  end

  // Candidate exclusion of this step
  logic cand_valid;
  logic [COL_W-1:0] cand_col;
  logic [CNT_W-1:0] num_slots;
  logic [CNT_W-1:0] rows_needed;
  logic [CNT_W-1:0] num_usable;
  logic [CNT_W-1:0] cand_cost;
  logic [KEY_W-1:0] cand_key;
  logic cand_better;
  logic pcand_valid_r;
  logic [COL_W-1:0] pcand_col_r;
  logic best_valid_r;
  logic [COL_W-1:0] best_col_r;
  logic [CNT_W-1:0] best_cost_r;
  logic [KEY_W-1:0] best_key_r;

  always_comb begin
    cand_valid = 1'b0;
    cand_col   = spio;
    if (step_r == '0) begin
      cand_valid = 1'b1;
      cand_col   = ws_decided ? ws.excl_col : spio;
    end else if (int'(step_r) <= RA_CELLS) begin
      cand_valid = ~ws_decided & ws.cells[CELL_W'(step_r-1'b1)].valid;
      cand_col   = ws.cells[CELL_W'(step_r-1'b1)].col;
    end else if (int'(step_r) < NUM_CAND) begin
      cand_valid = ~ws_decided & (ws.spare_cols[SPARE_W'(step_r-STEP_W'(RA_CELLS+1))] < SUM_RETIRED);
      cand_col = ws.spare_cols[SPARE_W'(step_r-STEP_W'(RA_CELLS+1))];
    end
  end

  // The candidate picked in one cycle is costed in the next, to keep the
  // pick, the row count and the comparison with the best out of one cycle
  always_comb begin
    num_slots  = '0;
    num_usable = '0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      num_slots  = num_slots + CNT_W'(ws.slot[i].valid);
      num_usable = num_usable + CNT_W'(sum_usable(ws.spare_cols[i], pcand_col_r));
    end
    rows_needed = num_slots;
    for (int j = 0; j < RA_CELLS; j++) begin
      rows_needed = rows_needed + CNT_W'(ws.cells[j].valid & (ws.cells[j].col != pcand_col_r));
    end
    cand_cost = rows_needed + CNT_W'(pcand_col_r != spio);
    cand_key = (pcand_col_r == spio) ? '0 : KEY_W'(pcand_col_r) + 1'b1;
    cand_better = pcand_valid_r & ~ws_unrep & (rows_needed <= num_usable) &
                  (~best_valid_r | (cand_cost < best_cost_r) |
                   ((cand_cost == best_cost_r) & (cand_key < best_key_r)));
  end

  // Chosen exclusion and the spares usable under it
  logic [COL_W-1:0] excl;
  logic unrep;
  logic [NUM_SPARE_ROWS-1:0] usable;

  assign unrep = ~best_valid_r;
  assign excl  = best_valid_r ? best_col_r : (ws_decided ? ws.excl_col : spio);

  // A retired spare row is bad only when it failed in the run
  logic [NUM_SPARE_ROWS-1:0] retired_clean;

  always_comb begin
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      usable[i] = sum_usable(ws.spare_cols[i], excl);
      retired_clean[i] = ws.spare_cols[i] == SUM_RETIRED;
    end
  end

  // Row placement
  logic [NUM_SPARE_ROWS-1:0] map_valid_r;
  logic [NUM_SPARE_ROWS-1:0] map_fused_r;
  logic [NUM_SPARE_ROWS-1:0] map_was_fused_r;
  logic [NUM_SPARE_ROWS-1:0] map_wide_r;
  logic [NUM_SPARE_ROWS-1:0] map_move_hard_r;
  logic [NUM_SPARE_ROWS-1:0][ROW_W-1:0] map_row_r;
  logic [NUM_SPARE_ROWS-1:0] retire_r;
  logic [NUM_SPARE_ROWS-1:0] retire_cand_r;
  logic map_error_r;

  logic item_valid;
  logic [ROW_W-1:0] item_row;
  logic item_fused;
  logic item_retire_hard;
  logic [NUM_SPARE_ROWS-1:0] free_usable;
  logic [SPARE_W-1:0] free_spare;

  always_comb begin
    item_valid = 1'b0;
    item_row   = '0;
    item_fused = 1'b0;
    if (int'(step_r) > 0 && int'(step_r) <= NUM_SPARE_ROWS) begin
      item_valid = ws.slot[SPARE_W'(step_r-1'b1)].valid & ~usable[SPARE_W'(step_r-1'b1)];
      item_row   = ws.slot[SPARE_W'(step_r-1'b1)].row;
      item_fused = ws.slot[SPARE_W'(step_r-1'b1)].fused;
    end else if (int'(step_r) > NUM_SPARE_ROWS && int'(step_r) <= NUM_ITEMS) begin
      item_valid = ws.cells[CELL_W'(step_r-STEP_W'(NUM_SPARE_ROWS+1))].valid &
                   (ws.cells[CELL_W'(step_r-STEP_W'(NUM_SPARE_ROWS+1))].col != excl);
      item_row = ws.cells[CELL_W'(step_r-STEP_W'(NUM_SPARE_ROWS+1))].row;
    end
    free_usable = usable & ~map_valid_r;
    free_spare  = '0;
    for (int i = NUM_SPARE_ROWS - 1; i >= 0; i--) begin
      if (free_usable[i]) free_spare = SPARE_W'(i);
    end
  end

  // A fused spare retired now is hard when the first run counted its row
  // as failing in a column that the kept repair includes. The first run's
  // summary misses fails in a column it had already excluded, but such a
  // column is then a new one of the first run, which counts in every row.
  always_comb begin
    item_retire_hard = (first_run.excl_state == EXCL_UNREP) |
                       ((first_run.excl_state == EXCL_SET) & (first_run.excl_col != excl)) |
                       ~sum_usable(first_run.spare_cols[SPARE_W'(step_r-1'b1)], excl);
  end

  // Comparison with the first run
  logic [NUM_SPARE_ROWS-1:0] cand_r;
  logic col_cand_r;
  logic transient_r;
  logic spio_bad_r;
  logic row_hard;
  logic col_hard;
  logic spio_seen;
  logic [SPARE_W-1:0] class_spare;

  assign class_spare = SPARE_W'(step_r);

  // A new spare row is hard when its row failed in both runs outside the
  // kept excluded column. Each run kept a table cell's column, but a row that
  // took a slot at once (two columns or several bits) only as a row, and none
  // of the rows of a column it excluded, so such a row counts as failing in
  // every column and such a column in every row. An unrepairable first run
  // stopped recording, so every new allocation counts as hard: a hard row
  // left out of the fuses is worse than a spare fused in vain.
  logic [ROW_W-1:0] class_row;
  logic kept_cell_hit;
  logic [COL_W-1:0] kept_cell_col;
  logic first_slot_hit;
  logic first_cell_any;
  logic first_cell_match;
  logic first_col_match;

  assign class_row = map_row_r[class_spare];

  always_comb begin
    kept_cell_hit = 1'b0;
    kept_cell_col = '0;
    for (int j = 0; j < RA_CELLS; j++) begin
      if (ws.cells[j].valid && ws.cells[j].row == class_row && ws.cells[j].col != excl) begin
        kept_cell_hit = 1'b1;
        kept_cell_col = ws.cells[j].col;
      end
    end
    first_slot_hit = 1'b0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      first_slot_hit = first_slot_hit | (first_run.slot[i].valid & (first_run.slot[i].row == class_row));
    end
    first_cell_any   = 1'b0;
    first_cell_match = 1'b0;
    for (int j = 0; j < RA_CELLS; j++) begin
      if (first_run.cells[j].valid && first_run.cells[j].row == class_row) begin
        first_cell_any = 1'b1;
        if (first_run.cells[j].col != excl && (!kept_cell_hit || first_run.cells[j].col == kept_cell_col)) begin
          first_cell_match = 1'b1;
        end
      end
    end
    first_col_match = (first_run.excl_state == EXCL_SET) &
                      (kept_cell_hit ? (first_run.excl_col == kept_cell_col) : (first_run.excl_col != excl));
    // A row moved off a retired fused spare follows the retire
    if (map_was_fused_r[class_spare]) begin
      row_hard = map_move_hard_r[class_spare];
    end else begin
      row_hard = (first_run.excl_state == EXCL_UNREP) | (first_slot_hit & ~first_cell_any) |
                 first_cell_match | first_col_match;
    end
  end

  // A new column is hard when the first run failed anywhere in it. A row
  // with several failing columns counts as failing in every column, unless
  // it is a spare row the kept repair leaves unused, or a main row the kept
  // repair spares, whose own spare row is then a candidate. The main rows
  // are checked one per class step, with the lost-row compares below.
  always_comb begin
    col_hard  = (first_run.excl_state == EXCL_UNREP) |
                ((first_run.excl_state == EXCL_SET) & (first_run.excl_col == excl));
    spio_seen = (ws.excl_state == EXCL_SET) & (ws.excl_col == spio);
    for (int j = 0; j < RA_CELLS; j++) begin
      col_hard  = col_hard | (first_run.cells[j].valid & (first_run.cells[j].col == excl));
      spio_seen = spio_seen | (ws.cells[j].valid & (ws.cells[j].col == spio));
    end
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      col_hard  = col_hard | (first_run.spare_cols[i] == excl) |
                  ((first_run.spare_cols[i] == SUM_SEVERAL) & ~first_run.slot[i].valid & map_valid_r[i]);
      spio_seen = spio_seen | (ws.spare_cols[i] == spio);
    end
  end

  // Spares failing in a screen. A spare row fails when the chosen repair
  // includes a column it failed in, and only retired spares and spares of
  // fused rows are left to the older rules. In the retest such a spare is
  // retired when the first run counted it as failing too, with the column
  // when both runs saw that one main column alone.
  logic spio_retired_now;
  logic [NUM_SPARE_ROWS-1:0] spare_failing;
  logic [NUM_SPARE_ROWS-1:0] first_spare_failing;
  logic [NUM_SPARE_ROWS-1:0] screen_retire;
  logic [NUM_SPARE_ROWS-1:0] retire_one_col;
  logic first_coarse;
  logic first_spio_failing;
  logic spio_retire;
  logic screen_change;

  assign spio_retired_now = ws_fused & (ws.excl_col == spio);
  assign first_coarse = (first_run.excl_state == EXCL_UNREP) |
                        ((first_run.excl_state == EXCL_SET) & (first_run.excl_col != excl));

  always_comb begin
    first_spio_failing = (first_run.excl_state == EXCL_UNREP) |
                         ((first_run.excl_state == EXCL_OPEN) & (first_run.excl_col == spio));
    for (int j = 0; j < RA_CELLS; j++) begin
      first_spio_failing = first_spio_failing |
                           (first_run.cells[j].valid & (first_run.cells[j].col == spio));
    end
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      spare_failing[i] = ~usable[i] & ~(ws.slot[i].valid & ws.slot[i].fused) &
                         (~old_retired[i] | ~sum_retired(ws.spare_cols[i]));
      first_spare_failing[i] = first_coarse |
                               (~first_run.slot[i].valid & ~sum_usable(first_run.spare_cols[i], excl));
      screen_retire[i] = i_screen & i_second & ~unrep & spare_failing[i] & first_spare_failing[i];
      retire_one_col[i] = (ws.spare_cols[i] < spio) & (first_run.spare_cols[i] == ws.spare_cols[i]) &
                          ~first_run.slot[i].valid & ~first_coarse;
      first_spio_failing = first_spio_failing | (first_run.spare_cols[i] == spio) |
                           (first_run.spare_cols[i] == SUM_SEVERAL);
    end
  end

  // A spare I/O that replaces a column is never retired, because its column
  // repair would go with it
  assign spio_retire = i_screen & i_second & ~unrep & (excl == spio) & ~spio_retired_now &
                       spio_bad_r & first_spio_failing;
  assign screen_change = i_screen & ((|spare_failing) | (spio_bad_r & ~spio_retired_now));

  // Outcome of the lane
  logic col_new;
  logic [NUM_SPARE_ROWS-1:0] new_rows;
  logic adds_nothing;
  logic overflow;
  logic [2:0] rows_used;
  result_t result;
  img_entry_t image;
  ra_state_t first_state;

  assign col_new = ~unrep & (excl != spio) & ~ws_fused;
  assign new_rows = map_valid_r & ~map_fused_r;
  assign adds_nothing = ~unrep & ~|new_rows & ~|retire_r & ~col_new;
  assign overflow = i_overflow[lane_r];

  always_comb begin
    rows_used = '0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      rows_used = rows_used + 3'(map_valid_r[i]);
    end

    result = '0;
    result.tested = 1'b1;
    result.fail_count = i_fail_count[lane_r];
    result.failed = i_fail_count[lane_r] != '0;
    if (overflow) begin
      result.overflow = 1'b1;
      result.unrepairable = 1'b1;
    end else begin
      result.unrepairable = unrep;
      result.transient = i_second & (transient_r | first_lost_r);
      result.repaired = ~unrep & ((rows_used != '0) | (excl != spio));
      result.rows_used = unrep ? '0 : rows_used;
      result.spio_used = ~unrep & (excl != spio);
      result.spare_bad = ~usable & ~retired_clean;
      result.spio_bad = spio_bad_r;
      result.hard = i_second & ~unrep & ((|cand_r) | col_cand_r | (|retire_cand_r) |
                                         (|screen_retire) | spio_retire);
    end

    // A retired spare row in use again is one retired except in the fused
    // column, and its entry reads as an ordinary spare from then on
    image = '0;
    image.spio_retired = spio_retired_now | spio_retire;
    image.col.cand = spio_retire | (spio_retired_now & old_spio_cand);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      image.retired[i] = (old_retired[i] & ~map_valid_r[i]) | retire_r[i] | screen_retire[i];
      image.spare[i].valid = map_valid_r[i];
      image.spare[i].fused = map_fused_r[i];
      image.spare[i].cand = cand_r[i] | retire_cand_r[i] | screen_retire[i];
      if (map_valid_r[i]) begin
        image.spare[i].row = map_row_r[i];
      end else if (screen_retire[i]) begin
        if (retire_one_col[i]) image.spare[i].row = retired_col_row(ws.spare_cols[i][BIT_IDX_W-1:0]);
      end else if (old_retired[i]) begin
        image.spare[i].cand = old_cand[i];
        if (old_exception[i]) image.spare[i].row = retired_col_row(old_col[i]);
      end
    end
    if (excl != spio) begin
      image.col.valid = 1'b1;
      image.col.idx   = excl[BIT_IDX_W-1:0];
      image.col.fused = ws_fused;
      image.col.cand  = col_cand_r;
    end

    // First-run state for the retest: slots hold the final placement. The
    // summary of a spare in use matters to the retest only through the
    // excluded column, so there it marks a row that took its slot during
    // the run, which counts as failing in every column.
    // With the spare I/O itself excluded the column field is free, so it
    // says whether a cell of the spare I/O failed.
    first_state = ws;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (map_wide_r[i]) first_state.spare_cols[i] = SUM_SEVERAL;
    end
    if (unrep) begin
      first_state.excl_state = EXCL_UNREP;
    end else begin
      first_state.excl_state = (excl == spio) ? EXCL_OPEN : (ws_fused ? EXCL_FUSED : EXCL_SET);
      first_state.excl_col   = ((excl == spio) && !spio_bad_r) ? SUM_NONE : excl;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        first_state.slot[i].valid = map_valid_r[i];
        first_state.slot[i].fused = map_fused_r[i];
        first_state.slot[i].row   = map_row_r[i];
      end
    end
  end

  // Sequencer
  res_wr_t res_wr_r;
  logic res_first_unrep_r;
  logic done_r;
  logic unrep_pulse_r;
  logic transient_pulse_r;
  logic [NUM_LANES-1:0] retest_r;
  logic first_wr_en_r;
  ra_state_t first_wr_state_r;

  // A run that a retest or rerun replaces writes no result entry, so that a
  // stopped RUN leaves the entry as it was. A drop is honoured until the
  // session's first entry or status pulse goes out, and the rest of the
  // session is then written whole.
  logic lane_final;
  logic lane_shown;
  logic drop_now;
  logic commit_r;

  assign lane_final = overflow ? i_rerun_final : (i_second | (adds_nothing & ~screen_change));
  assign lane_shown = lane_final | (overflow & i_single);
  assign drop_now = i_drop & ~commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= 1'b0;
    end else if (i_clear) begin
      commit_r <= 1'b0;
    end else if (fstate_r == F_WRITE && (overflow || old_valid) && lane_shown && !drop_now) begin
      commit_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fstate_r <= F_IDLE;
      remaining_r <= '0;
      lane_r <= '0;
      step_r <= '0;
      best_valid_r <= 1'b0;
      pcand_valid_r <= 1'b0;
      map_valid_r <= '0;
      map_fused_r <= '0;
      map_was_fused_r <= '0;
      map_wide_r <= '0;
      map_move_hard_r <= '0;
      retire_r <= '0;
      retire_cand_r <= '0;
      map_error_r <= 1'b0;
      cand_r <= '0;
      col_cand_r <= 1'b0;
      transient_r <= 1'b0;
      spio_bad_r <= 1'b0;
      img_pending_r <= 1'b0;
      img_req_r <= '0;
      res_wr_r <= '0;
      res_first_unrep_r <= 1'b0;
      done_r <= 1'b0;
      unrep_pulse_r <= 1'b0;
      transient_pulse_r <= 1'b0;
      retest_r <= '0;
      first_wr_en_r <= 1'b0;
    end else begin
      res_wr_r.valid <= 1'b0;
      done_r <= 1'b0;
      unrep_pulse_r <= 1'b0;
      transient_pulse_r <= 1'b0;
      first_wr_en_r <= 1'b0;
      if (img_pending_r && i_img_rsp.gnt) begin
        img_pending_r   <= 1'b0;
        img_req_r.valid <= 1'b0;
      end

      case (fstate_r)
        // A dropped session visits no lane
        F_IDLE: begin
          if (i_start) begin
            remaining_r <= i_drop ? '0 : i_active;
            retest_r <= '0;
            fstate_r <= F_READ;
          end
        end

        F_READ: begin
          if (img_pending_r) begin
            fstate_r <= F_READ;
          end else if (remaining_r == '0) begin
            fstate_r <= F_DONE;
          end else begin
            lane_r <= next_lane;
            remaining_r[next_lane] <= 1'b0;
            fstate_r <= F_LATCH;
          end
        end

        F_LATCH: begin
          best_valid_r <= 1'b0;
          pcand_valid_r <= 1'b0;
          step_r <= '0;
          fstate_r <= overflow ? F_WRITE : F_CAND;
        end

        F_CAND: begin
          pcand_valid_r <= cand_valid;
          pcand_col_r   <= cand_col;
          if (cand_better) begin
            best_valid_r <= 1'b1;
            best_col_r   <= pcand_col_r;
            best_cost_r  <= cand_cost;
            best_key_r   <= cand_key;
          end

          // One step past the last candidate costs it
          if (int'(step_r) == NUM_CAND) begin
            step_r   <= '0;
            fstate_r <= F_MAP;
          end else begin
            step_r <= step_r + 1'b1;
          end
        end

        F_MAP: begin
          if (step_r == '0) begin
            // Rows that stay on their own slot's spare
            for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
              map_valid_r[i] <= ~unrep & ws.slot[i].valid & usable[i];
              map_fused_r[i] <= ~unrep & ws.slot[i].valid & usable[i] & ws.slot[i].fused;
              map_was_fused_r[i] <= 1'b0;
              map_wide_r[i] <= ~unrep & ws.slot[i].valid & usable[i] & ~ws.slot[i].fused;
              map_row_r[i] <= ws.slot[i].row;
              retire_r[i] <= ~unrep & ws.slot[i].valid & ws.slot[i].fused & ~usable[i];
            end
            map_move_hard_r <= '0;
            retire_cand_r <= '0;
            map_error_r <= 1'b0;
            cand_r <= '0;
            col_cand_r <= 1'b0;
            transient_r <= 1'b0;
            spio_bad_r <= spio_seen | i_spio_seen[lane_r];
          end else if (item_valid && !unrep) begin
            if (item_fused) retire_cand_r[SPARE_W'(step_r-1'b1)] <= item_retire_hard;
            if (free_usable != '0) begin
              map_valid_r[free_spare] <= 1'b1;
              map_fused_r[free_spare] <= 1'b0;
              map_was_fused_r[free_spare] <= item_fused;
              map_move_hard_r[free_spare] <= item_fused & item_retire_hard;
              map_wide_r[free_spare] <= (int'(step_r) <= NUM_SPARE_ROWS) & ~item_fused;
              map_row_r[free_spare] <= item_row;
            end else begin
              map_error_r <= 1'b1;
            end
          end
          if (int'(step_r) == NUM_ITEMS) begin
            step_r   <= '0;
            fstate_r <= F_CLASS;
          end else begin
            step_r <= step_r + 1'b1;
          end
        end

        F_CLASS: begin
          if (int'(step_r) == IMG_RD_STEP) begin
            img_pending_r <= 1'b1;
            img_req_r <= '0;
            img_req_r.valid <= 1'b1;
            img_req_r.id <= lane_id;
          end
          if (i_second && map_valid_r[class_spare] && !map_fused_r[class_spare]) begin
            cand_r[class_spare] <= row_hard;
            if (!row_hard) transient_r <= 1'b1;
          end
          if (col_new && i_second && (col_hard || first_wide_lost)) col_cand_r <= 1'b1;
          if (int'(step_r) == NUM_SPARE_ROWS - 1 && col_new && i_second &&
              !(col_cand_r || col_hard || first_wide_lost)) begin
            transient_r <= 1'b1;
          end
          if (int'(step_r) == NUM_SPARE_ROWS - 1) begin
            step_r   <= '0;
            fstate_r <= F_WRITE;
          end else begin
            step_r <= step_r + 1'b1;
          end
        end

        F_WRITE: begin
          if (overflow || old_valid) begin
            res_wr_r.valid <= lane_final & ~drop_now;
            res_wr_r.id <= lane_id;
            res_wr_r.data <= result;
            res_first_unrep_r <= i_second & (first_run.excl_state == EXCL_UNREP);
            unrep_pulse_r <= ~drop_now & ((overflow & i_single) | (~overflow & unrep & i_second));
            transient_pulse_r <= ~drop_now & ~overflow & i_second & (transient_r | first_lost_r) & ~unrep;
            if (!overflow && !i_second) begin
              retest_r[lane_r] <= ~adds_nothing | screen_change;
              first_wr_en_r <= 1'b1;
              first_wr_state_r <= first_state;
            end
            if (!overflow && i_second && !unrep && !drop_now) begin
              img_pending_r <= 1'b1;
              img_req_r.valid <= 1'b1;
              img_req_r.write <= 1'b1;
              img_req_r.id <= lane_id;
              img_req_r.wdata <= image;
            end
            fstate_r <= F_READ;
          end
        end

        F_DONE: begin
          done_r   <= 1'b1;
          fstate_r <= F_IDLE;
        end

        default: fstate_r <= F_IDLE;
      endcase

      // A dropped session asks for no retest
      if (drop_now) retest_r <= '0;
    end
  end

  // First-run allocations the kept repair lacks
  // One first-run slot is checked per class step, so a cycle holds only four
  // row compares. A moved fused row is looked for too, and is always found,
  // so a fused spare that only the first run retired is caught by its slot:
  // the kept run keeps it, and the first run's copy has it empty. The flag
  // has its own flop because transient_r already ends the latest path of
  // this module.
  assign first_col_lost = i_second & ~unrep & (first_run.excl_state == EXCL_SET) &
                          (first_run.excl_col != excl);

  always_comb begin
    first_slot_kept = 1'b0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (map_valid_r[i] && map_row_r[i] == first_run.slot[class_spare].row) first_slot_kept = 1'b1;
    end
    first_row_lost = i_second & ~unrep & (first_run.excl_state != EXCL_UNREP) &
                     first_run.slot[class_spare].valid & ~first_run.slot[class_spare].fused &
                     ~first_slot_kept;
    first_retire_lost = i_second & map_fused_r[class_spare] & ~first_run.slot[class_spare].valid &
                        (first_run.excl_state != EXCL_UNREP);
    first_wide_lost = first_run.slot[class_spare].valid &
                      (first_run.spare_cols[class_spare] == SUM_SEVERAL) & ~first_slot_kept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_lost_r <= 1'b0;
    end else if (fstate_r == F_MAP && step_r == '0) begin
      first_lost_r <= first_col_lost;
    end else if (fstate_r == F_CLASS && (first_row_lost || first_retire_lost)) begin
      first_lost_r <= 1'b1;
    end
  end

  // Read port, held on the lane while its word is in use
  logic lane_held;

  assign lane_held = (fstate_r == F_LATCH) | (fstate_r == F_CAND) | (fstate_r == F_MAP) |
                     (fstate_r == F_CLASS) | ((fstate_r == F_WRITE) & ~overflow & ~old_valid);
  assign o_rd_en = ((fstate_r == F_READ) & ~img_pending_r & (remaining_r != '0)) | lane_held;
  assign o_rd_lane = lane_held ? lane_r : next_lane;
  assign o_first_wr_en = first_wr_en_r;
  assign o_first_wr_lane = lane_r;
  assign o_first_wr_state = first_wr_state_r;
  assign o_img_req = img_req_r;
  assign o_res_wr = res_wr_r;
  assign o_res_first_unrep = res_first_unrep_r;
  assign o_done = done_r;
  assign o_commit = commit_r;
  assign o_retest = retest_r;
  assign o_unrep = unrep_pulse_r;
  assign o_transient = transient_pulse_r;

  // Assertions
`ifndef SYNTHESIS
  a_map_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !map_error_r);
  a_img_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    img_req_r.valid && !i_img_rsp.gnt |=> img_req_r.valid && $stable(
      img_req_r.wdata
  ));
  a_one_entry_per_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) img_req_r.valid |-> no_row_twice(
      img_req_r.wdata
  ));
  a_first_lost_on_retest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fstate_r == F_WRITE && !overflow && first_lost_r |-> i_second && !unrep);
  a_write_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_wr.valid || o_unrep || o_transient || (img_req_r.valid && img_req_r.write) |-> commit_r);
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !img_pending_r);
  a_lane_read_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fstate_r inside {F_CAND, F_MAP, F_CLASS, F_WRITE} |-> $past(
      o_rd_en
  ) && $past(
      o_rd_lane
  ) == lane_r);

  a_read_back_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_pipe_r[IMG_RD_LATENCY-1] |-> i_img_rsp.rvalid);
  a_read_back_in_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_pipe_r[IMG_RD_LATENCY-1] |-> fstate_r == F_WRITE && !overflow);
  a_write_waits_for_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fstate_r == F_WRITE && !overflow && !rd_pipe_r[IMG_RD_LATENCY-1] |=> fstate_r == F_WRITE);

  // Reads only the spare entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic no_row_twice(input img_entry_t e);
    for (int a = 0; a < NUM_SPARE_ROWS; a++) begin
      for (int b = a + 1; b < NUM_SPARE_ROWS; b++) begin
        if (e.spare[a].valid && e.spare[b].valid && e.spare[a].row == e.spare[b].row) return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
