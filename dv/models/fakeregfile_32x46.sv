// Simulation model of the fakeregfile_32x46 macro: one read and one write port
// Follows the platform's model: read data unknown after a cycle with ren_in low, and every word
// spoiled by an unknown write enable or address. A read of the word being written is unknown too.
module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic [4:0]  raddr_in,
  output logic [45:0] rdata_out,
  input  logic        wen_in,
  input  logic [4:0]  waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);

  localparam int unsigned DEPTH = 32;
  localparam int unsigned WIDTH = 46;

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

  // Write port
  always @(posedge wclk) begin
    if ($isunknown({wen_in, waddr_in})) begin
      for (int a = 0; a < DEPTH; a++) mem[a] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  always @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= unknown_word();
    end else if (wen_in !== 1'b0 && waddr_in == raddr_in) begin
      rdata_out <= unknown_word();
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
