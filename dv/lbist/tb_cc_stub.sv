// Small scan-path controller behind the logic BIST ports of the unit testbench
module tb_cc_stub
  import cnm_pkg::*;
#(
    parameter int unsigned MAX_LEN = LBIST_SHIFT_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_cc_clk,
    input  logic                             i_rst,
    input  logic                             i_test_mode,
    input  logic                             i_scan_en,
    input  logic                             i_tp_en,
    input  logic        [NUM_SCAN_PATHS-1:0] i_scan_in,
    output logic        [NUM_SCAN_PATHS-1:0] o_scan_out,
    // Path lengths and the X path, set by the test between sessions
    input  int unsigned                      i_length       [NUM_SCAN_PATHS],
    input  logic                             i_x_path,
    // Flip of one captured bit: mode 0 none, 1 at capture edge i_fault_capture
    // since the last i_arm edge, 2 at every capture edge
    input  logic                             i_arm,
    input  int unsigned                      i_fault_mode,
    input  int unsigned                      i_fault_path,
    input  int unsigned                      i_fault_pos,
    input  int unsigned                      i_fault_capture
);

  localparam int unsigned X_PATH = NUM_SCAN_PATHS - 1;
  localparam int unsigned X_WIDTH = 16;

  logic [MAX_LEN-1:0] flops[NUM_SCAN_PATHS];
  logic [X_WIDTH-1:0] x_source;
  int unsigned captures_seen;
  int unsigned shift_edges;
  int unsigned capture_edges;
  logic flip_now;

  // Counters from 0
  initial begin
    x_source = '0;
    captures_seen = 0;
    shift_edges = 0;
    capture_edges = 0;
  end

  // Free-running X source on the ungated clock
  always @(posedge i_clk) x_source <= x_source + X_WIDTH'(16'h9E37);

  function automatic int unsigned partner(input int unsigned path);
    return (path + 9) % (NUM_SCAN_PATHS - 1);
  endfunction

  // Capture function of lbist_stub_controller in the reference package
  function automatic logic next_bit(input int unsigned c, input int unsigned k);
    int unsigned len;
    int unsigned other;
    int unsigned other_len;
    len = i_length[c];
    other = partner(c);
    other_len = i_length[other];
    if (i_x_path && c == X_PATH) return x_source[k%X_WIDTH];
    return flops[c][k] ^ flops[c][(k+1)%len] ^ flops[other][k%other_len] ^
        (i_tp_en & flops[c][(k+2)%len] & ~flops[other][(k+1)%other_len]);
  endfunction

  assign flip_now = i_fault_mode == 2 || (i_fault_mode == 1 && captures_seen == i_fault_capture);

  always @(posedge i_cc_clk) begin
    if (i_scan_en) begin
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        flops[c] <= {flops[c][MAX_LEN-2:0], i_scan_in[c]};
      end
      shift_edges <= shift_edges + 1;
    end else if (i_test_mode) begin
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        for (int unsigned k = 0; k < i_length[c]; k++) flops[c][k] <= next_bit(c, k);
      end
      if (flip_now) flops[i_fault_path][i_fault_pos] <= ~next_bit(i_fault_path, i_fault_pos);
      captures_seen <= captures_seen + 1;
      capture_edges <= capture_edges + 1;
    end else if (i_rst) begin
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) flops[c] <= '0;
    end else begin
      // Functional mode: the state moves on, so the first load finds junk
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        flops[c] <= {flops[c][MAX_LEN-2:0], ~flops[c][MAX_LEN-1]} ^ MAX_LEN'(x_source);
      end
    end
    if (i_arm) captures_seen <= 0;
  end

  always_comb
    for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) o_scan_out[c] = flops[c][i_length[c]-1];

endmodule
