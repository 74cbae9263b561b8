`timescale 1ns / 1ps
// Cache controller model behind the logic BIST ports, sharing bank 0's tag
// and data ports with the cache BFM. The model's request takes the port
// whenever it is valid, and the BFM sees that port not ready meanwhile.
// Check failures go to the fail() of the harness instance u_h, which both
// testbenches use, so the hookup is placed inside that harness.
module cnm_cc_hookup
  import cnm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Logic BIST ports of the subsystem
    input  logic                      i_cc_test_mode,
    input  logic                      i_cc_clk_en,
    input  logic                      i_cc_scan_en,
    input  logic                      i_cc_tp_en,
    input  logic [NUM_SCAN_PATHS-1:0] i_cc_scan_in,
    output logic [NUM_SCAN_PATHS-1:0] o_cc_scan_out,
    input  logic                      i_cc_rst,
    input  logic                      i_func_ready,

    // Requests of the cache BFM, and ready as the BFM sees it
    input  dat_req_t [NUM_BANKS-1:0] i_bfm_dat_req,
    output logic     [NUM_BANKS-1:0] o_bfm_dat_ready,
    input  tag_req_t [NUM_BANKS-1:0] i_bfm_tag_req,
    output logic     [NUM_BANKS-1:0] o_bfm_tag_ready,

    // Bank ports of the subsystem
    output dat_req_t   [NUM_BANKS-1:0] o_dat_req,
    input  logic       [NUM_BANKS-1:0] i_dat_ready,
    input  dat_rdata_t [NUM_BANKS-1:0] i_dat_rdata,
    output tag_req_t   [NUM_BANKS-1:0] o_tag_req,
    input  logic       [NUM_BANKS-1:0] i_tag_ready,
    input  tag_rdata_t [NUM_BANKS-1:0] i_tag_rdata,
    input  logic       [NUM_BANKS-1:0] i_sf_ready,
    input  sf_rdata_t  [NUM_BANKS-1:0] i_sf_rdata
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CC_BANK = 0;
  localparam int unsigned LOOKUP_TIMEOUT = 64;

  // Root clock gate
  logic cc_clk;

  cnm_clock_gate u_cc_gate (
      .i_clk (i_clk),
      .i_en  (i_cc_clk_en),
      .o_gclk(cc_clk)
  );

  // Host side, driven by the tasks below
  logic                        host_valid = 1'b0;
  logic                        host_write = 1'b0;
  logic     [       SET_W-1:0] host_set = '0;
  logic     [TAG_WAY_BITS-1:0] host_tag = '0;
  logic                        host_done;
  logic                        host_hit;
  logic     [       WAY_W-1:0] host_way;

  tag_req_t                    cc_tag_req;
  dat_req_t                    cc_dat_req;

  cnm_cc_model u_cc (
      .i_clk       (i_clk),
      .i_cc_clk    (cc_clk),
      .i_rst       (i_cc_rst),
      .i_test_mode (i_cc_test_mode),
      .i_scan_en   (i_cc_scan_en),
      .i_tp_en     (i_cc_tp_en),
      .i_scan_in   (i_cc_scan_in),
      .o_scan_out  (o_cc_scan_out),
      .i_host_valid(host_valid),
      .i_host_write(host_write),
      .i_host_set  (host_set),
      .i_host_tag  (host_tag),
      .o_host_done (host_done),
      .o_host_hit  (host_hit),
      .o_host_way  (host_way),
      .o_tag_req   (cc_tag_req),
      .i_tag_ready (i_tag_ready[CC_BANK]),
      .i_tag_rdata (i_tag_rdata[CC_BANK]),
      .o_dat_req   (cc_dat_req),
      .i_dat_ready (i_dat_ready[CC_BANK]),
      .i_dat_rdata (i_dat_rdata[CC_BANK])
  );

  // Port sharing
  always_comb begin
    o_dat_req = i_bfm_dat_req;
    o_tag_req = i_bfm_tag_req;
    o_bfm_dat_ready = i_dat_ready;
    o_bfm_tag_ready = i_tag_ready;
    if (cc_dat_req.valid) begin
      o_dat_req[CC_BANK] = cc_dat_req;
      o_bfm_dat_ready[CC_BANK] = 1'b0;
    end
    if (cc_tag_req.valid) begin
      o_tag_req[CC_BANK] = cc_tag_req;
      o_bfm_tag_ready[CC_BANK] = 1'b0;
    end
  end

  // Host lookup
  // The request is held for one cycle, so the model's request register takes
  // it once. The caller makes sure that the queue has room.
  task automatic host_lookup(input bit write, input int unsigned set,
                             input logic [TAG_WAY_BITS-1:0] tag, output bit done, output bit hit,
                             output int unsigned way, output int unsigned latency);
    @(negedge i_clk);
    host_valid = 1'b1;
    host_write = write;
    host_set   = SET_W'(set);
    host_tag   = tag;
    @(negedge i_clk);
    host_valid = 1'b0;
    host_write = 1'b0;
    host_set = '0;
    host_tag = '0;
    done = 1'b0;
    hit = 1'b0;
    way = 0;
    latency = 1;
    while (!done && latency < LOOKUP_TIMEOUT) begin
      if (host_done === 1'b1) begin
        done = 1'b1;
        hit  = host_hit;
        way  = int'(host_way);
      end else begin
        @(negedge i_clk);
        latency++;
      end
    end
  endtask

  // Request bookkeeping
  // Offers count the cycles in which the model presents a valid request, and
  // takes those in which the port was ready as well.
  longint unsigned tag_offers = 0;
  longint unsigned tag_takes = 0;
  longint unsigned dat_offers = 0;
  longint unsigned dat_takes = 0;
  longint unsigned session_offers = 0;
  longint unsigned session_takes = 0;

  always @(posedge i_clk) begin
    if (cc_tag_req.valid === 1'b1) begin
      tag_offers <= tag_offers + 1;
      if (i_tag_ready[CC_BANK] === 1'b1) tag_takes <= tag_takes + 1;
    end
    if (cc_dat_req.valid === 1'b1) begin
      dat_offers <= dat_offers + 1;
      if (i_dat_ready[CC_BANK] === 1'b1) dat_takes <= dat_takes + 1;
    end
    if (i_cc_test_mode === 1'b1 && (cc_tag_req.valid === 1'b1 || cc_dat_req.valid === 1'b1)) begin
      session_offers <= session_offers + 1;
      if ((cc_tag_req.valid && i_tag_ready[CC_BANK]) !== 1'b0 ||
          (cc_dat_req.valid && i_dat_ready[CC_BANK]) !== 1'b0)
        session_takes <= session_takes + 1;
    end
  end

  // Session window
  // Read data must be zero from cycle 1 of a session, where test mode rises,
  // to the cycle in which its results are set, the first cycle after the
  // controller's reset pulse. A read taken just before cycle 0 still returns
  // its data in cycle 0. A power-on session is followed by March C- or the
  // sweep with the ports still off, so the window does not wait for
  // func_ready.
  logic armed = 1'b0;
  logic test_mode_q = 1'b0;
  logic cc_rst_q = 1'b0;
  logic any_ready;
  logic any_rdata;
  logic in_session = 1'b0;
  logic session_end;
  longint unsigned sessions_seen = 0;
  longint unsigned zero_checks = 0;

  always_comb begin
    any_ready = (i_dat_ready != '0) || (i_tag_ready != '0) || (i_sf_ready != '0);
    any_rdata = (i_dat_rdata != '0) || (i_tag_rdata != '0) || (i_sf_rdata != '0);
  end

  assign session_end = in_session && cc_rst_q && i_cc_rst !== 1'b1;

  always @(posedge i_clk) begin
    if (!i_rst_n) armed <= 1'b1;
    test_mode_q <= i_cc_test_mode === 1'b1;
    cc_rst_q <= i_cc_rst === 1'b1;
    if (i_rst_n !== 1'b1 || session_end) begin
      in_session <= 1'b0;
    end else if (i_cc_test_mode === 1'b1 && !test_mode_q) begin
      in_session <= 1'b1;
      sessions_seen <= sessions_seen + 1;
    end
  end

  // Checks
  always @(posedge i_clk) begin
    if (armed) begin
      if ((i_cc_test_mode !== 1'b0 || i_func_ready !== 1'b1) && any_ready !== 1'b0)
        u_h.fail($sformatf(
                 "port ready with test_mode %b func_ready %b: dat %h tag %h sf %h",
                 i_cc_test_mode,
                 i_func_ready,
                 i_dat_ready,
                 i_tag_ready,
                 i_sf_ready
                 ));
      if (i_rst_n === 1'b1 && (in_session || i_cc_test_mode === 1'b1)) begin
        zero_checks++;
        if (any_rdata !== 1'b0)
          u_h.fail("bank port read data not zero during a logic BIST session");
      end
    end
  end

endmodule
