// APB4 requester with a checker of the completer's side
package cnm_apb_bfm_pkg;
  import cnm_pkg::*;

  typedef struct {
    bit write;
    logic [APB_ADDR_W-1:0] paddr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [2:0] prot;
    logic [31:0] rdata;
    logic err;
    int unsigned waits;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    bit reset_seen;  // i_rst_n was low in some cycle of the transfer
    bit timed_out;  // abandoned after max_wait cycles without pready
  } apb_txn_t;

endpackage

module cnm_apb_bfm
  import cnm_pkg::*;
  import cnm_apb_bfm_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    output apb_req_t o_apb,
    input  apb_rsp_t i_apb
);

  int unsigned error_count = 0;

  // Wait states after which a transfer is given up as hung
  int unsigned max_wait = 256;
  longint unsigned cycle = 0;

  // Idle cycles before each transfer: gap_min, plus a random 0 to gap_random
  int unsigned gap_min = 0;
  int unsigned gap_random = 0;
  int unsigned rng = 32'h1234_5679;

  // Every finished transfer, while log_enable is set
  apb_txn_t log[$];
  bit log_enable = 1'b1;

  bit active = 1'b0;

  initial o_apb = '0;

  always @(posedge i_clk) cycle <= cycle + 1;

  // The bus returns to idle at a falling edge unless a transfer owns it.
  // Blocking assignments, so a transfer starting at the same edge wins
  // whichever process runs first.
  always @(negedge i_clk) begin
    if (!active) begin
      o_apb.psel = 1'b0;
      o_apb.penable = 1'b0;
    end
  end

  function automatic void fail(input string msg);
    error_count++;
    $display("ERROR: cnm_apb_bfm [%0t]: %s", $realtime, msg);
  endfunction

  function automatic void seed(input int unsigned value);
    rng = value * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng == 0) rng = 1;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (limit == 0) ? 0 : rng % limit;
  endfunction

  // Transfer at a byte address. The body sits in a class, because a module
  // task is copied into every call by Verilator, and a class method is not.
  // The log is written here, because the simulator's random start state
  // refuses a queue that a class method writes.
  class apb_calls;
    static task transfer(input bit write, input logic [APB_ADDR_W-1:0] paddr,
                         input logic [31:0] wdata, input logic [3:0] strb,
                         input logic [2:0] prot, output apb_txn_t txn);
      int unsigned gap;
      txn.write = write;
      txn.paddr = paddr;
      txn.wdata = wdata;
      txn.strb = write ? strb : 4'b0000;
      txn.prot = prot;
      txn.rdata = 'x;
      txn.err = 1'bx;
      txn.waits = 0;
      txn.reset_seen = 1'b0;
      txn.timed_out = 1'b0;

      gap = gap_min + below(gap_random + 1);
      repeat (gap) @(posedge i_clk);

      // Setup phase
      @(negedge i_clk);
      active = 1'b1;
      o_apb.psel = 1'b1;
      o_apb.penable = 1'b0;
      o_apb.pwrite = write;
      o_apb.paddr = paddr;
      o_apb.pprot = prot;
      o_apb.pstrb = txn.strb;
      o_apb.pwdata = write ? wdata : 32'h0;
      @(posedge i_clk);
      txn.start_cycle = cycle;
      if (!i_rst_n) txn.reset_seen = 1'b1;

      // Access phase until pready
      @(negedge i_clk);
      o_apb.penable = 1'b1;
      forever begin
        @(posedge i_clk);
        if (!i_rst_n) txn.reset_seen = 1'b1;
        if (i_apb.pready === 1'b1) break;
        txn.waits++;
        if (txn.waits >= max_wait) begin
          txn.timed_out = 1'b1;
          fail($sformatf("no pready within %0d cycles at 0x%04h", max_wait, paddr));
          break;
        end
      end
      txn.end_cycle = cycle;
      if (!txn.timed_out) begin
        txn.err   = i_apb.pslverr;
        txn.rdata = i_apb.prdata;
      end
      active = 1'b0;
    endtask
  endclass

  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] paddr,
                          input logic [31:0] wdata, input logic [3:0] strb, input logic [2:0] prot,
                          output apb_txn_t txn);
    apb_calls::transfer(write, paddr, wdata, strb, prot, txn);
    if (log_enable) log.push_back(txn);
  endtask

  // Register accesses at word addresses
  task automatic write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data, output logic err,
                       input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b001);
    apb_txn_t txn;
    transfer(1'b1, {addr, 2'b00}, data, strb, prot, txn);
    err = txn.err;
  endtask

  task automatic read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data, output logic err,
                      input logic [2:0] prot = 3'b001);
    apb_txn_t txn;
    transfer(1'b0, {addr, 2'b00}, 32'h0, 4'h0, prot, txn);
    data = txn.rdata;
    err  = txn.err;
  endtask

  // Accesses that must end with the given error flag
  task automatic write_check(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                             input bit expect_err = 1'b0, input logic [3:0] strb = 4'hF,
                             input logic [2:0] prot = 3'b001);
    logic err;
    write(addr, data, err, strb, prot);
    if (err !== expect_err)
      fail($sformatf("write 0x%03h: pslverr %b, expected %0b", addr, err, expect_err));
  endtask

  task automatic read_check(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                            input bit expect_err = 1'b0, input logic [2:0] prot = 3'b001);
    logic err;
    read(addr, data, err, prot);
    if (err !== expect_err)
      fail($sformatf("read 0x%03h: pslverr %b, expected %0b", addr, err, expect_err));
    else if (!expect_err && $isunknown(data)) fail($sformatf("read 0x%03h: data %h", addr, data));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

  // Completer checks
  property p_pready_known;
    @(posedge i_clk) o_apb.psel && o_apb.penable |-> !$isunknown(
        i_apb.pready
    );
  endproperty
  a_pready_known :
  assert property (p_pready_known)
  else fail("pready unknown in an access phase");

  property p_response_known;
    @(posedge i_clk) o_apb.psel && o_apb.penable && i_apb.pready |-> !$isunknown(
        i_apb.pslverr
    );
  endproperty
  a_response_known :
  assert property (p_response_known)
  else fail("pslverr unknown at pready");

  property p_read_data_known;
    @(posedge i_clk)
      o_apb.psel && o_apb.penable && i_apb.pready && !o_apb.pwrite && !i_apb.pslverr
      |-> !$isunknown(
        i_apb.prdata
    );
  endproperty
  a_read_data_known :
  assert property (p_read_data_known)
  else fail("prdata unknown at the end of a read");

  property p_no_transfer_in_reset;
    @(posedge i_clk) !i_rst_n && o_apb.psel && o_apb.penable |-> i_apb.pready !== 1'b1;
  endproperty
  a_no_transfer_in_reset :
  assert property (p_no_transfer_in_reset)
  else fail("a transfer completed while i_rst_n was low");

  // Requester rules, kept as a check on this model
  property p_setup_then_access;
    @(posedge i_clk) o_apb.psel && !o_apb.penable |=> o_apb.psel && o_apb.penable;
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access)
  else fail("setup phase not followed by an access phase");

  property p_stable_while_waiting;
    @(posedge i_clk) o_apb.psel && o_apb.penable && i_apb.pready !== 1'b1 |=> $stable(
        o_apb
    );
  endproperty
  a_stable_while_waiting :
  assert property (p_stable_while_waiting)
  else fail("request changed before pready");

endmodule
