# The reset value of the online port's abort_r. Both copies of the port
# power up in one state, reset is asserted in the first cycle, and from then
# on every output of the two must agree for any controller request, bank
# port response and engine command.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal miter_check.v
read_slang -D SYNTHESIS --ignore-assertions cnm_pkg.sv cnm_online_pkg.sv gold/cnm_online_port.sv --libfile gate=gate/cnm_online_port.sv miter.sv --top miter_config
prep -flatten -top miter

[file miter.sv]
module miter
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input dat_req_t   i_dat_req,
    input logic       i_bp_ready,
    input logic       i_bp_test_mode,
    input dat_rdata_t i_bp_rdata,
    input onl_cmd_t   i_cmd
);

  typedef struct packed {
    logic       dat_ready;
    dat_rdata_t dat_rdata;
    dat_req_t   bp_req;
    logic       bp_spare;
    onl_rsp_t   rsp;
  } port_out_t;

  port_out_t gold_out;
  port_out_t gate_out;

  cnm_online_port gold (
      .i_clk      (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dat_req  (i_dat_req),
      .o_dat_ready(gold_out.dat_ready),
      .o_dat_rdata(gold_out.dat_rdata),
      .o_bp_req   (gold_out.bp_req),
      .o_bp_spare (gold_out.bp_spare),
      .i_bp_ready (i_bp_ready),
      .i_bp_test_mode(i_bp_test_mode),
      .i_bp_rdata (i_bp_rdata),
      .i_cmd      (i_cmd),
      .o_rsp      (gold_out.rsp)
  );

  cnm_online_port gate (
      .i_clk      (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dat_req  (i_dat_req),
      .o_dat_ready(gate_out.dat_ready),
      .o_dat_rdata(gate_out.dat_rdata),
      .o_bp_req   (gate_out.bp_req),
      .o_bp_spare (gate_out.bp_spare),
      .i_bp_ready (i_bp_ready),
      .i_bp_test_mode(i_bp_test_mode),
      .i_bp_rdata (i_bp_rdata),
      .i_cmd      (i_cmd),
      .o_rsp      (gate_out.rsp)
  );

  // Every register of the port
  logic same_start;
  assign same_start = gold.active_r == gate.active_r && gold.way_r == gate.way_r &&
      gold.ptr_r == gate.ptr_r && gold.low_pol_r == gate.low_pol_r &&
      gold.high_pol_r == gate.high_pol_r && gold.cur_pol_r == gate.cur_pol_r &&
      gold.restoring_r == gate.restoring_r && gold.rptr_r == gate.rptr_r &&
      gold.rcur_pol_r == gate.rcur_pol_r && gold.abort_r == gate.abort_r &&
      gold.cancel_r == gate.cancel_r && gold.wait_ahead_r == gate.wait_ahead_r &&
      gold.steal_r == gate.steal_r && gold.rd_pol_q == gate.rd_pol_q &&
      gold.rd_pin_q == gate.rd_pin_q;

  miter_check u_check (
      .same_start  (same_start),
      .reset       (!i_rst_n),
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
cnm_online_pkg.sv gold_rtl/cnm_online_pkg.sv
gold/cnm_online_port.sv gold_rtl/cnm_online_port.sv
gate/cnm_online_port.sv rtl/cnm_online_port.sv
