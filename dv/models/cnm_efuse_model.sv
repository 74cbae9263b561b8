// eFuse array behind its digital interface, 128 words of 32 one-time bits
module cnm_efuse_model
  import cnm_pkg::*;
#(
  parameter int unsigned READ_CYCLES = 4,
  parameter int unsigned PROG_CYCLES = 12
) (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  efuse_req_t i_req,
  output efuse_rsp_t o_rsp
);

  logic [31:0] array[NUM_FUSE_RECORDS];
  logic [31:0] stuck_low[NUM_FUSE_RECORDS];  // bits that never program

  // When set, a program in flight while i_rst_n is low ends without
  // setting its bit, as if the reset also took away the programming pulse
  bit abort_on_reset;

  // Cycles of a bit program, which a test may lengthen to keep programming
  // busy across other work
  int unsigned prog_cycles;

  int unsigned busy_left;
  logic op_prog;
  logic [FUSE_ADDR_W-1:0] op_addr;
  logic [FUSE_BIT_W-1:0] op_bit;
  logic [31:0] rdata;

  int unsigned read_count;
  int unsigned prog_count;
  int unsigned abort_count;
  int unsigned error_count;

  initial begin
    abort_on_reset = 1'b0;
    prog_cycles = PROG_CYCLES;
    busy_left = 0;
    op_prog = 1'b0;
    op_addr = '0;
    op_bit = '0;
    rdata = '0;
    read_count = 0;
    prog_count = 0;
    abort_count = 0;
    error_count = 0;
    for (int slot = 0; slot < NUM_FUSE_RECORDS; slot++) begin
      array[slot] = '0;
      stuck_low[slot] = '0;
    end
  end

  always @(posedge i_clk) begin
    if (busy_left != 0) begin
      if (i_req.req) begin
        $error("efuse: request while busy");
        error_count++;
      end
      if (!i_rst_n && abort_on_reset && op_prog) begin
        busy_left <= 0;
        abort_count <= abort_count + 1;
      end else begin
        busy_left <= busy_left - 1;
        if (busy_left == 1) begin
          if (op_prog) begin
            if (!stuck_low[op_addr][op_bit]) begin
              array[op_addr][op_bit] <= 1'b1;
            end
          end else begin
            rdata <= array[op_addr];
          end
        end
      end
    end else if (i_req.req === 1'b1) begin
      if ($isunknown({i_req.prog, i_req.addr, i_req.bit_sel})) begin
        $error("efuse: unknown request fields");
        error_count++;
      end
      op_prog <= i_req.prog;
      op_addr <= i_req.addr;
      op_bit <= i_req.bit_sel;
      busy_left <= i_req.prog ? prog_cycles : READ_CYCLES;
      rdata <= 'x;
      if (i_req.prog) begin
        prog_count <= prog_count + 1;
      end else begin
        read_count <= read_count + 1;
      end
    end
  end

  assign o_rsp.busy = (busy_left != 0);
  assign o_rsp.rdata = rdata;

  // Testbench access
  task automatic preset(input logic [FUSE_ADDR_W-1:0] slot, input logic [31:0] word);
    array[slot] = word;
  endtask

  function automatic logic [31:0] peek(input logic [FUSE_ADDR_W-1:0] slot);
    return array[slot];
  endfunction

  task automatic erase_all();
    for (int slot = 0; slot < NUM_FUSE_RECORDS; slot++) begin
      array[slot] = '0;
      stuck_low[slot] = '0;
    end
  endtask

  task automatic set_stuck_low_bit(input logic [FUSE_ADDR_W-1:0] slot, input logic [FUSE_BIT_W-1:0] bit_index);
    stuck_low[slot][bit_index] = 1'b1;
  endtask

  task automatic set_abort_on_reset(input bit enable);
    abort_on_reset = enable;
  endtask

  initial begin
    assert (READ_CYCLES >= 1 && PROG_CYCLES >= 1)
    else $fatal(1, "efuse: operations take at least one cycle");
  end

endmodule
