// Formal views of the PDK memory macros, holding their first 8 rows only.
// Read data outside a read cycle is left undriven, and the proof scripts
// make undriven nets free, as the macros' read data is undefined then.

module cnm_fml_macro #(
    parameter int unsigned AW = 8,
    parameter int unsigned BITS = 128
) (
    input  logic            clk,
    input  logic            ce_in,
    input  logic            we_in,
    input  logic [  AW-1:0] addr_in,
    input  logic [BITS-1:0] wd_in,
    output logic [BITS-1:0] rd_out
);

  localparam int unsigned ROWS = 8;

  logic [BITS-1:0] mem[ROWS];
  logic [BITS-1:0] undefined;

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in[2:0]] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in[2:0]] : undefined;
  end

  // The reduced arrays stay inside the rows kept here, once the first reset
  // has reached the collars
  logic [1:0] age = '0;

  always @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
    if (ce_in && age == 2'd3) assert (addr_in < AW'(ROWS));
  end

endmodule

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);
  cnm_fml_macro #(.AW(8), .BITS(128)) u_macro (.*);
endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  cnm_fml_macro #(.AW(8), .BITS(64)) u_macro (.*);
endmodule

module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);
  cnm_fml_macro #(.AW(9), .BITS(8)) u_macro (.*);
endmodule

module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);
  cnm_fml_macro #(.AW(5), .BITS(46)) u_macro (.*);
endmodule
