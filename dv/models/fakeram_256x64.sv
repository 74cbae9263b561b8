// Simulation model of the fakeram_256x64 macro with fault injection: one port, read data registered
// Follows the platform's model: read data unknown after a cycle with ce_in low, and every word
// spoiled by an unknown write enable or address. A write returns unknown data, not the old word.
module fakeram_256x64 (
  input  logic             clk,
  input  logic             ce_in,
  input  logic             we_in,
  input  logic [7:0]       addr_in,
  input  logic [63:0]     wd_in,
  output logic [63:0]     rd_out
);

  // Keep one copy of the model code for all instances
  /* verilator no_inline_module */

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 64;

  logic [WIDTH-1:0] mem [DEPTH];

  // Place in an array, found once from the instance path at time 0
  cnm_fault_pkg::macro_map_t map;
  longint unsigned cycle;

  // The array's bits live in mem while the array has no fault, and in the
  // fault package while it has one. They move at a falling edge, so that
  // fault-free arrays behave exactly like the plain model, backdoor
  // accesses to mem included.
  bit in_package;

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
    for (int part = 0; part < (WIDTH + 63) / 64; part++) begin
      noise ^= noise << 13;
      noise ^= noise >> 7;
      noise ^= noise << 17;
      word = WIDTH'({word, noise});
    end
    return word;
  endfunction

  initial begin
    noise = seed_of($sformatf("%m"));
    cycle = 0;
    in_package = 1'b0;
    map = cnm_fault_pkg::macro_port::register($sformatf("%m"), "fakeram_256x64");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cnm_fault_pkg::macro_port::supply_check(map, ce_in, we_in, 128'(addr_in));
    if (ce_in === 1'b1 && $isunknown({we_in, addr_in})) begin
      for (int a = 0; a < DEPTH; a++) begin
        mem[a] <= 'x;
        if (in_package) cnm_fault_pkg::macro_port::store(map, a, 'x);
      end
      rd_out <= unknown_word();
    end else if (ce_in === 1'b1) begin
      cnm_fault_pkg::macro_port::note(map, we_in, 128'(addr_in));
      if (we_in) begin
        mem[addr_in] <= wd_in;
        if (in_package) cnm_fault_pkg::macro_port::write(map, 128'(addr_in), 128'(wd_in), cycle);
        rd_out <= unknown_word();
      end else if (in_package) begin
        rd_out <= WIDTH'(cnm_fault_pkg::macro_port::read(map, 128'(addr_in), 128'(mem[addr_in]), cycle));
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= unknown_word();
    end
  end

  // Writes of an edge land once every macro of the array has taken part
  always @(negedge clk) begin
    if (map.mapped && cnm_fault_pkg::pins_wanted[map.id]) begin
      cnm_fault_pkg::macro_port::pins(map, ce_in, we_in, 128'(addr_in), 128'(wd_in));
    end
    if (map.mapped) begin
      if (in_package) cnm_fault_pkg::macro_port::commit();
      if (cnm_fault_pkg::array_faulty[map.id] != in_package) begin
        for (int a = 0; a < DEPTH; a++) begin
          if (in_package) mem[a] <= WIDTH'(cnm_fault_pkg::macro_port::fetch(map, a, 128'(mem[a])));
          else cnm_fault_pkg::macro_port::store(map, a, 128'(mem[a]));
        end
        in_package = !in_package;
      end
    end
  end

endmodule
