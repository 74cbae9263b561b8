// I/O shift around a failing column, write side (logical to physical) or read
// side (physical to logical), with one thermometer decode of the column entry
module cnm_io_shift
  import cnm_pkg::*;
#(
    parameter int unsigned BITS = DAT_BITS,  // logical word
    parameter bit WRITE = 1'b1,
    localparam int unsigned IN_W = WRITE ? BITS : BITS + 1,
    localparam int unsigned OUT_W = WRITE ? BITS + 1 : BITS
) (
    input  col_entry_t             i_col,
    input  logic       [ IN_W-1:0] i_data,
    output logic       [OUT_W-1:0] o_data
);

  // Logical bits at and above the failing I/O. Bit i is above when its upper
  // index bits exceed those of the entry, or equal them with its lower three
  // bits at or above the entry's, which takes one AND-OR per bit after two
  // small decodes.
  localparam int unsigned LOW_W = 3;
  localparam int unsigned HIGH_W = BIT_IDX_W - LOW_W;
  localparam int unsigned NUM_HIGH = 2 ** HIGH_W;
  localparam int unsigned NUM_LOW = 2 ** LOW_W;

  logic [HIGH_W-1:0] col_high;
  logic [LOW_W-1:0] col_low;
  logic [NUM_HIGH-1:0] high_above;
  logic [NUM_HIGH-1:0] high_equal;
  logic [NUM_LOW-1:0] low_above;
  logic [BITS-1:0] above;

  assign {col_high, col_low} = i_col.idx;

  always_comb begin
    for (int h = 0; h < NUM_HIGH; h++) begin
      high_above[h] = col_high < HIGH_W'(h);
      high_equal[h] = col_high == HIGH_W'(h);
    end
    for (int l = 0; l < NUM_LOW; l++) begin
      low_above[l] = col_low <= LOW_W'(l);
    end
    for (int i = 0; i < BITS; i++) begin
      above[i] = i_col.valid & (high_above[i>>LOW_W]
                                | (high_equal[i>>LOW_W] & low_above[i&(NUM_LOW-1)]));
    end
  end

  // Word-wide selects, so that simulation and coverage see one select per
  // word and not one per bit
  if (WRITE) begin : g_write
    logic [OUT_W-1:0] shifted;
    logic [OUT_W-1:0] straight;
    logic [OUT_W-1:0] take_lower;

    assign shifted = {i_data, 1'b0};
    assign straight = {1'b0, i_data};
    assign take_lower = {above, 1'b0};
    assign o_data = (take_lower & shifted) | (~take_lower & straight);
  end else begin : g_read
    assign o_data = (above & i_data[BITS:1]) | (~above & i_data[BITS-1:0]);
  end

endmodule
