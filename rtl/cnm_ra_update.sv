// Lane state update for one fail event. Rows that fail in two columns, or in
// several bits at once, take a spare-row slot at once, single-cell fails go to
// the cell table, and a column whose uncovered fails outnumber the spare rows
// that could still serve it becomes the excluded column. Fails in spare rows
// only update that spare's failing-column summary. A single-cell fail keeps
// its column in the table even once a column is excluded, because the
// repeat-run rule compares such rows cell by cell.
module cnm_ra_update
  import cnm_pkg::*;
  import cnm_ra_pkg::*;
(
    input  arr_type_e i_type,
    input  ra_state_t i_state,
    /* verilator lint_off UNUSEDSIGNAL */
    // The lane number only selects the state word
    input  lane_evt_t i_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    output ra_state_t o_state
);

  localparam int unsigned CNT_W = 4;

  logic [COL_W-1:0] spio;
  logic [PHYS_ADDR_W-1:0] base;
  logic is_spare;
  logic [SPARE_W-1:0] spare;
  logic [ROW_W-1:0] row;
  logic two_cols;
  logic [COL_W-1:0] col;
  logic excl_valid;
  logic in_excl;

  assign spio = spio_col(i_type);
  assign base = spare_base(i_type);
  assign is_spare = i_evt.row >= base;
  assign spare = SPARE_W'(i_evt.row - base);
  assign row = i_evt.row[ROW_W-1:0];
  assign two_cols = i_evt.rpt.multi | (i_evt.rpt.fail & i_evt.rpt.spio);
  assign col = rpt_col(i_evt.rpt.fail, i_evt.rpt.idx, spio);
  assign excl_valid = (i_state.excl_state == EXCL_SET) | (i_state.excl_state == EXCL_FUSED);
  assign in_excl = excl_valid & ~two_cols & (col == i_state.excl_col);

  // Matches against the current state
  logic [NUM_SPARE_ROWS-1:0] slot_hit;
  logic [NUM_SPARE_ROWS-1:0] slot_free;
  logic [RA_CELLS-1:0] cell_row_hit;
  logic [RA_CELLS-1:0] cell_col_hit;
  logic [RA_CELLS-1:0] cell_free;
  logic [CNT_W-1:0] num_slots;
  logic [CNT_W-1:0] num_col_cells;
  logic [CNT_W-1:0] room;

  always_comb begin
    num_slots = '0;
    room = '0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      slot_hit[i] = i_state.slot[i].valid & (i_state.slot[i].row == row);
      slot_free[i] = ~i_state.slot[i].valid;
      num_slots = num_slots + CNT_W'(i_state.slot[i].valid);
      // Spares that could serve the column's rows while it stays included
      room = room + CNT_W'({(i_state.spare_cols[i] == SUM_NONE) |
                                      ((i_state.spare_cols[i] < SUM_RETIRED) & (i_state.spare_cols[i] != col))});
    end
    num_col_cells = CNT_W'(1);
    for (int j = 0; j < RA_CELLS; j++) begin
      cell_row_hit[j] = i_state.cells[j].valid & (i_state.cells[j].row == row);
      cell_col_hit[j] = i_state.cells[j].valid & (i_state.cells[j].col == col);
      cell_free[j] = ~i_state.cells[j].valid;
      num_col_cells = num_col_cells + CNT_W'(cell_col_hit[j]);
    end
  end

  // Lowest free slot and cell
  logic [SPARE_W-1:0] free_slot;
  logic [$clog2(RA_CELLS)-1:0] free_cell;

  always_comb begin
    free_slot = '0;
    for (int i = NUM_SPARE_ROWS - 1; i >= 0; i--) begin
      if (slot_free[i]) free_slot = SPARE_W'(i);
    end
    free_cell = '0;
    for (int j = RA_CELLS - 1; j >= 0; j--) begin
      if (cell_free[j]) free_cell = ($clog2(RA_CELLS))'(j);
    end
  end

  // Decision
  logic do_force;
  logic do_row;
  logic do_cell;

  always_comb begin
    do_force = 1'b0;
    do_row   = 1'b0;
    do_cell  = 1'b0;
    if (i_evt.col_mr) begin
      do_force = 1'b1;
    end else if (!is_spare && !(|slot_hit) && !in_excl) begin
      if (two_cols) begin
        do_row = 1'b1;
      end else if (|(cell_row_hit & cell_col_hit)) begin
        do_row = 1'b0;
      end else if (|cell_row_hit) begin
        do_row = 1'b1;
      end else if (!excl_valid && num_slots + num_col_cells > room) begin
        do_force = 1'b1;
      end else begin
        do_cell = 1'b1;
      end
    end
  end

  always_comb begin
    o_state = i_state;
    if (i_state.excl_state != EXCL_UNREP && i_evt.valid) begin
      if (i_evt.col_mr && i_evt.rpt.multi) begin
        o_state.excl_state = EXCL_UNREP;
      end else if (do_force) begin
        if (excl_valid && i_state.excl_col != col) begin
          o_state.excl_state = EXCL_UNREP;
        end else begin
          if (!excl_valid) o_state.excl_state = EXCL_SET;
          o_state.excl_col = col;
          for (int j = 0; j < RA_CELLS; j++) begin
            if (i_state.cells[j].col == col) o_state.cells[j].valid = 1'b0;
          end
        end
      end else if (do_row) begin
        if (|slot_free) begin
          o_state.slot[free_slot].valid = 1'b1;
          o_state.slot[free_slot].fused = 1'b0;
          o_state.slot[free_slot].row   = row;
        end else begin
          o_state.excl_state = EXCL_UNREP;
        end
        for (int j = 0; j < RA_CELLS; j++) begin
          if (cell_row_hit[j]) o_state.cells[j].valid = 1'b0;
        end
      end else if (do_cell) begin
        if (|cell_free) begin
          o_state.cells[free_cell].valid = 1'b1;
          o_state.cells[free_cell].row   = row;
          o_state.cells[free_cell].col   = col;
        end else begin
          o_state.excl_state = EXCL_UNREP;
        end
      end else if (is_spare && !in_excl) begin
        // Spare-row summary
        if (i_state.spare_cols[spare] == SUM_NONE) begin
          o_state.spare_cols[spare] = two_cols ? SUM_SEVERAL : col;
        end else if (i_state.spare_cols[spare] == SUM_RETIRED) begin
          o_state.spare_cols[spare] = SUM_RETIRED_BAD;
        end else if (i_state.spare_cols[spare] < SUM_RETIRED && (two_cols || i_state.spare_cols[spare] != col)) begin
          o_state.spare_cols[spare] = SUM_SEVERAL;
        end
      end
    end
  end

  // Assertions (combinational, so immediate)
`ifndef SYNTHESIS
  always_comb begin
    if (i_evt.valid) begin
      a_one_action : assert ($onehot0({do_force, do_row, do_cell}));
      a_row_not_doubled : assert (!do_row || !(|slot_hit));
      a_cell_new : assert (!do_cell || !(|cell_row_hit));
    end
  end
`endif

endmodule
