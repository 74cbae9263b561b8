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

  // Logical bits at and above the failing I/O. The thermometer is built one
  // index bit at a time, which keeps it seven gates deep.
  localparam int unsigned SPAN = 2 ** BIT_IDX_W;

  logic [SPAN-1:0] therm;
  logic [BITS-1:0] above;

  always_comb begin
    therm = '0;
    therm[0] = 1'b1;
    for (int level = 0; level < BIT_IDX_W; level++) begin
      for (int i = 2 ** level; i < 2 ** (level + 1); i++) begin
        therm[i] = i_col.idx[level] ? therm[i-2**level] : 1'b1;
      end
      for (int i = 0; i < 2 ** level; i++) begin
        therm[i] = therm[i] & ~i_col.idx[level];
      end
    end
  end

  assign above = therm[BITS-1:0] & {BITS{i_col.valid}};

  if (WRITE) begin : g_write
    assign o_data[0] = i_data[0];
    for (genvar p = 1; p < BITS; p++) begin : g_bit
      assign o_data[p] = above[p-1] ? i_data[p-1] : i_data[p];
    end
    assign o_data[BITS] = above[BITS-1] & i_data[BITS-1];
  end else begin : g_read
    for (genvar i = 0; i < BITS; i++) begin : g_bit
      assign o_data[i] = above[i] ? i_data[i+1] : i_data[i];
    end
  end

endmodule
