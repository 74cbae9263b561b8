// Way-lock handshake proof: the engine's lock unit against any controller
module cnm_fml_way_lock
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      func_en,
    input logic [BANK_W-1:0]         bank,
    input logic [WAY_W-1:0]          way,
    input logic                      wait_lock,
    input logic                      release_lock,
    input logic [23:0]               timeout,
    input logic [NUM_BANKS-1:0]      lock_gnt
);

  logic req;
  logic locked;
  logic gnt;
  logic timed_out;
  lock_req_t [NUM_BANKS-1:0] lock_req;

  cnm_online_lock u_lock (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_func_en (func_en),
      .i_bank    (bank),
      .i_way     (way),
      .i_wait    (wait_lock),
      .i_release (release_lock),
      .i_timeout (timeout),
      .o_req     (req),
      .o_locked  (locked),
      .o_gnt     (gnt),
      .o_timeout (timed_out),
      .o_lock_req(lock_req)
  );

  // The trace starts in reset
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // The engine holds the bank, the way and the timeout while it requests,
  // with a timeout of at least one cycle
  logic req_q;
  logic locked_q;
  logic gnt_q;
  logic [BANK_W-1:0] bank_q;
  logic [WAY_W-1:0] way_q;
  logic [23:0] timeout_q;

  always @(posedge clk) begin
    req_q <= req;
    locked_q <= locked;
    gnt_q <= gnt;
    bank_q <= bank;
    way_q <= way;
    timeout_q <= timeout;
  end

  always @(*) begin
    assume (timeout != '0);
    if (started && req_q) assume (bank == bank_q && way == way_q && timeout == timeout_q);
    if (req && !locked) assume (wait_lock);
  end

  // Reference counters: cycles since the request rose, cycles since it fell,
  // and whether the grant has been seen low since it fell
  logic [23:0] since_rise;
  logic [1:0] since_fall;
  logic gnt_low_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_rise   <= '0;
      since_fall   <= 2'd2;
      gnt_low_seen <= 1'b1;
    end else if (req) begin
      if (since_rise != '1) since_rise <= since_rise + 24'd1;
      since_fall   <= '0;
      gnt_low_seen <= 1'b0;
    end else begin
      since_rise <= '0;
      if (since_fall != 2'd2) since_fall <= since_fall + 2'd1;
      if (since_fall != '0 && !gnt) gnt_low_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // A new request only after two quiet cycles with the grant seen low
      if (req && !req_q) assert (since_fall == 2'd2 && (gnt_low_seen || !gnt));

      // The lock is held only under a request, and taken only on a grant
      assert (!locked || req);
      if (locked && !locked_q) assert (gnt_q && req_q);

      // One request line, for the engine's bank, with its way
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (lock_req[b].req == (req && bank == BANK_W'(b)));
        if (lock_req[b].req) assert (lock_req[b].way == way);
      end

      // An ungranted request ends within the timeout
      if (req && !locked) assert (since_rise < timeout);

      // The counters agree with the unit's own
      assert (since_rise == u_lock.cnt_r);
      if (!req) assert (since_fall == u_lock.quiet_r && gnt_low_seen == u_lock.gnt_low_seen_r);
    end
  end

endmodule
