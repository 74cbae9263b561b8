# The reset value of the TAP's accept_r. Both copies of the TAP power up in
# one state, TRST* is asserted in the first step, and from then on every
# output of the two must agree for any TCK, TMS, TDI and access status.
[options]
mode prove
# TDO and its enable change on the falling edge and TRST* is asynchronous
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal miter_check.v
read_slang -D SYNTHESIS --ignore-assertions cnm_pkg.sv gold/cnm_tap.sv --libfile gate=gate/cnm_tap.sv miter.sv --top miter_config
prep -flatten -top miter

[file miter.sv]
module miter
  import cnm_pkg::*;
(
    input logic                    i_tck,
    input logic                    i_trst_n,
    input logic                    i_tms,
    input logic                    i_tdi,
    input logic [TAP_STATUS_W-1:0] i_acc_status,
    input logic [            31:0] i_acc_rdata
);

  typedef struct packed {
    logic                  tdo;
    logic                  tdo_oe;
    logic                  logic_reset;
    logic                  acc_valid;
    logic                  acc_write;
    logic [REG_ADDR_W-1:0] acc_addr;
    logic [31:0]           acc_wdata;
  } tap_out_t;

  tap_out_t gold_out;
  tap_out_t gate_out;

  cnm_tap gold (
      .i_tck       (i_tck),
      .i_trst_n    (i_trst_n),
      .i_tms       (i_tms),
      .i_tdi       (i_tdi),
      .o_tdo       (gold_out.tdo),
      .o_tdo_oe    (gold_out.tdo_oe),
      .o_logic_reset(gold_out.logic_reset),
      .o_acc_valid (gold_out.acc_valid),
      .o_acc_write (gold_out.acc_write),
      .o_acc_addr  (gold_out.acc_addr),
      .o_acc_wdata (gold_out.acc_wdata),
      .i_acc_status(i_acc_status),
      .i_acc_rdata (i_acc_rdata)
  );

  cnm_tap gate (
      .i_tck       (i_tck),
      .i_trst_n    (i_trst_n),
      .i_tms       (i_tms),
      .i_tdi       (i_tdi),
      .o_tdo       (gate_out.tdo),
      .o_tdo_oe    (gate_out.tdo_oe),
      .o_logic_reset(gate_out.logic_reset),
      .o_acc_valid (gate_out.acc_valid),
      .o_acc_write (gate_out.acc_write),
      .o_acc_addr  (gate_out.acc_addr),
      .o_acc_wdata (gate_out.acc_wdata),
      .i_acc_status(i_acc_status),
      .i_acc_rdata (i_acc_rdata)
  );

  // Every register of the TAP
  logic same_start;
  assign same_start = gold.state_r == gate.state_r && gold.ir_r == gate.ir_r &&
      gold.ir_shift_r == gate.ir_shift_r && gold.dr_shift_r == gate.dr_shift_r &&
      gold.accept_r == gate.accept_r && gold.dropped_r == gate.dropped_r &&
      gold.tdo_r == gate.tdo_r && gold.tdo_oe_r == gate.tdo_oe_r;

  miter_check u_check (
      .same_start  (same_start),
      .reset       (!i_trst_n),
      .same_outputs(gold_out == gate_out),
      .lemmas      (1'b1)
  );

endmodule

// The gate instance takes its modules from the mutated copy
config miter_config;
  design work.miter;
  instance miter.gate liblist gate;
endconfig

[files]
miter_check.v dv/mutants/equiv/miter_check.v
cnm_pkg.sv gold_rtl/cnm_pkg.sv
gold/cnm_tap.sv gold_rtl/cnm_tap.sv
gate/cnm_tap.sv rtl/cnm_tap.sv
