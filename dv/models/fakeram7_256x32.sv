// Simulation model of the fakeram7_256x32 macro: one port, read data registered
// Follows the platform's model: read data unknown after a cycle with ce_in low, and every word
// spoiled by an unknown write enable or address. A write returns unknown data, not the old word.
module fakeram7_256x32 (
  input  logic             clk,
  input  logic             ce_in,
  input  logic             we_in,
  input  logic [7:0]       addr_in,
  input  logic [31:0]     wd_in,
  output logic [31:0]     rd_out
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 32;

  logic [WIDTH-1:0] mem [DEPTH];

  // Unknown read data. A two-state simulator gets a new pseudo-random word
  // each time instead, from a generator of the model's own: in Verilator the
  // testbench draws from the same $urandom, and calls here would shift its
  // stimulus.
  bit [63:0] noise;

  function automatic bit [63:0] seed_of(input string path);
    bit [63:0] seed = 64'h9e37_79b9_7f4a_7c15;
    foreach (path[i]) seed = seed * 64'd31 + 64'(path[i]);
    return seed;
  endfunction

  function automatic logic [WIDTH-1:0] unknown_word();
    logic [WIDTH-1:0] word = 'x;
    if ($isunknown(word)) return word;
    noise ^= noise << 13;
    noise ^= noise >> 7;
    noise ^= noise << 17;
    return WIDTH'(noise);
  endfunction

  initial begin
    noise = seed_of($sformatf("%m"));
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && $isunknown({we_in, addr_in})) begin
      for (int a = 0; a < DEPTH; a++) mem[a] <= 'x;
      rd_out <= unknown_word();
    end else if (ce_in === 1'b1) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= unknown_word();
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= unknown_word();
    end
  end

endmodule
