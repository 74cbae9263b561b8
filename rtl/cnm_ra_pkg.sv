// Types of fail capture and redundancy analysis
package cnm_ra_pkg;
  import cnm_pkg::*;

  // Column code: main I/O 0 to W-1, spare I/O W (128 for data, so one bit
  // wider than a failing-bit index)
  localparam int unsigned COL_W = BIT_IDX_W + 1;

  // Lane to analysis: one pending report, or a column the lane found
  // must-repair, given as a one-cell report in that column (multi set means
  // a second column was found while the first was still pending)
  typedef struct packed {
    logic valid;
    logic col_mr;
    logic [LANE_W-1:0] lane;
    logic [PHYS_ADDR_W-1:0] row;
    fail_rpt_t rpt;
  } lane_evt_t;

  // Analysis to lane: filter settings of one lane
  typedef struct packed {
    logic valid;
    logic [LANE_W-1:0] lane;
    logic excl_valid;
    logic [COL_W-1:0] excl_col;
    logic unrep;
  } lane_ctl_t;

  // Failing columns of one spare row: a column code when exactly one column
  // failed, else one of these. A retired spare row keeps only whether it
  // failed outside the excluded column, for its result bit.
  localparam logic [COL_W-1:0] SUM_NONE = 8'hFF;
  localparam logic [COL_W-1:0] SUM_SEVERAL = 8'hFE;
  localparam logic [COL_W-1:0] SUM_RETIRED_BAD = 8'hFD;
  localparam logic [COL_W-1:0] SUM_RETIRED = 8'hFC;

  // Excluded column and the unrepairable mark share one field, because an
  // unrepairable lane needs nothing else
  typedef enum logic [1:0] {
    EXCL_OPEN  = 2'd0,
    EXCL_SET   = 2'd1,
    EXCL_FUSED = 2'd2,
    EXCL_UNREP = 2'd3
  } excl_state_e;

  // Row that needs a spare row; slot i is spare i when the final allocation
  // can keep it there
  typedef struct packed {
    logic valid;
    logic fused;
    logic [ROW_W-1:0] row;
  } ra_slot_t;

  // Uncovered single-cell fail of a main row
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } ra_cell_t;

  localparam int unsigned RA_CELLS = 8;

  // Lane state word, one register-file row per lane (230 bits, five macros).
  // A retired spare I/O is kept as the spare I/O fused as excluded column.
  typedef struct packed {
    excl_state_e excl_state;
    logic [COL_W-1:0] excl_col;
    logic [NUM_SPARE_ROWS-1:0][COL_W-1:0] spare_cols;
    ra_slot_t [NUM_SPARE_ROWS-1:0] slot;
    ra_cell_t [RA_CELLS-1:0] cells;
  } ra_state_t;

  localparam int unsigned RA_STATE_W = $bits(ra_state_t);

  // Lane window. The four data arrays of a lane differ only in way / 4, so
  // a session keeps those two bits per lane and rebuilds the id from them.
  // A tag, snoop-filter or spare lane has one array and window 0.
  localparam int unsigned WINDOW_W = 2;

  function automatic logic [WINDOW_W-1:0] array_window(input logic [ARRAY_ID_W-1:0] id);
    return (array_type(id) == ARR_DAT) ? id[3:2] : '0;
  endfunction

  function automatic logic [ARRAY_ID_W-1:0] lane_array(
      input arr_type_e t, input logic [WINDOW_W-1:0] w, input logic [LANE_W-1:0] l);
    case (t)
      ARR_DAT: return {1'b0, l[4:2], w, l[1:0]};
      ARR_TAG: return ARRAY_ID_W'(TAG_ID_BASE) + ARRAY_ID_W'(l);
      ARR_SPARE: return ARRAY_ID_W'(SPARE_ID_BASE) + ARRAY_ID_W'(l[4:3]);
      default: return ARRAY_ID_W'(SF_ID_BASE) + ARRAY_ID_W'({l[4:2], l[0]});
    endcase
  endfunction

  // Column code of the spare I/O
  function automatic logic [COL_W-1:0] spio_col(input arr_type_e t);
    case (t)
      ARR_DAT, ARR_SPARE: return COL_W'(DAT_BITS);
      ARR_TAG: return COL_W'(TAG_BITS);
      default: return COL_W'(SF_BITS);
    endcase
  endfunction

  // First physical row of the spares
  function automatic logic [PHYS_ADDR_W-1:0] spare_base(input arr_type_e t);
    return (t == ARR_DAT || t == ARR_SPARE) ? PHYS_ADDR_W'(DAT_ROWS) : PHYS_ADDR_W'(TAG_ROWS);
  endfunction

  // Column of a one-cell report
  function automatic logic [COL_W-1:0] rpt_col(input logic fail, input logic [BIT_IDX_W-1:0] idx,
                                               input logic [COL_W-1:0] spio);
    return fail ? COL_W'(idx) : spio;
  endfunction

  function automatic logic sum_retired(input logic [COL_W-1:0] sum);
    return (sum == SUM_RETIRED) | (sum == SUM_RETIRED_BAD);
  endfunction

  // Whether a spare row can serve with column excl excluded
  function automatic logic sum_usable(input logic [COL_W-1:0] sum, input logic [COL_W-1:0] excl);
    return (sum == SUM_NONE) | (sum == excl);
  endfunction

  // Row field of a spare row retired except in main column col
  function automatic logic [ROW_W-1:0] retired_col_row(input logic [BIT_IDX_W-1:0] col);
    logic [ROW_W-1:0] row;
    row = '0;
    row[RETIRE_COL_BIT] = 1'b1;
    row[BIT_IDX_W-1:0] = col;
    return row;
  endfunction

endpackage
