// Simulation model of the fakeram_256x128 macro with fault injection: one port, read data registered
module fakeram_256x128 (
  input  logic             clk,
  input  logic             ce_in,
  input  logic             we_in,
  input  logic [7:0]       addr_in,
  input  logic [127:0]     wd_in,
  output logic [127:0]     rd_out
);

  // Keep one copy of the model code for all instances
  /* verilator no_inline_module */

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 128;

  logic [WIDTH-1:0] mem [DEPTH];

  // Place in an array, found once from the instance path at time 0
  cnm_fault_pkg::macro_map_t map;
  longint unsigned cycle;

  // The array's bits live in mem while the array has no fault, and in the
  // fault package while it has one. They move at a falling edge, so that
  // fault-free arrays behave exactly like the plain model, backdoor
  // accesses to mem included.
  bit in_package;

  initial begin
    cycle = 0;
    in_package = 1'b0;
    map = cnm_fault_pkg::macro_port::register($sformatf("%m"), "fakeram_256x128");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ce_in) begin
      cnm_fault_pkg::macro_port::note(map, we_in, 128'(addr_in));
      if (we_in) begin
        mem[addr_in] <= wd_in;
        if (in_package) cnm_fault_pkg::macro_port::write(map, 128'(addr_in), 128'(wd_in), cycle);
        rd_out <= 'x;
      end else if (in_package) begin
        rd_out <= WIDTH'(cnm_fault_pkg::macro_port::read(map, 128'(addr_in), 128'(mem[addr_in]), cycle));
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= 'x;
    end
  end

  // Writes of an edge land once every macro of the array has taken part
  always @(negedge clk) begin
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
