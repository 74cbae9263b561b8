// Cache controller side of the way lock, one responder per bank
module cnm_lock_bfm
  import cnm_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  lock_req_t  [NUM_BANKS-1:0]         i_lock_req,
  output logic       [NUM_BANKS-1:0]         o_lock_gnt,

  // Write hold into the cache controller model, and its writes on the ports
  output logic       [NUM_BANKS-1:0][NUM_WAYS-1:0] o_write_hold,
  input  logic       [NUM_BANKS-1:0][NUM_WAYS-1:0] i_write_busy,
  input  dat_req_t   [NUM_BANKS-1:0]         i_dat_req,
  input  logic       [NUM_BANKS-1:0]         i_dat_ready
);

  typedef enum int {
    LOCK_OPEN,
    LOCK_DRAIN,
    LOCK_GRANTED,
    LOCK_CLOSING
  } lock_state_e;

  // Options, per bank. A grant comes grant_delay cycles after the request at
  // the earliest, and once no write to the way is on the port. With
  // grant_exact set the grant is raised in exactly cycle r + grant_delay,
  // whether or not the request is still up, to make a grant cross a timeout.
  int unsigned grant_delay[NUM_BANKS] = '{default: 2};
  bit grant_exact[NUM_BANKS] = '{default: 1'b0};
  bit never_grant[NUM_BANKS] = '{default: 1'b0};

  // Record of the handshakes
  typedef struct {
    int unsigned bank;
    int unsigned way;
    longint unsigned req_cycle;
    longint unsigned gnt_cycle;  // 0 when never granted
    longint unsigned release_cycle;
    int unsigned writes_before_grant;  // writes to the way taken between r and g
    bit crossed;  // the grant rose in the cycle the request fell
  } lock_rec_t;

  lock_rec_t history[$];
  lock_rec_t open_rec[NUM_BANKS];
  int unsigned violations = 0;
  int unsigned grants = 0;
  int unsigned releases_ungranted = 0;

  lock_state_e state[NUM_BANKS];
  logic [WAY_W-1:0] locked_way[NUM_BANKS];
  int unsigned waited[NUM_BANKS];
  longint unsigned cycle = 0;

  // Engine side of the crossing rules
  longint unsigned drop_cycle[NUM_BANKS];
  bit saw_low_after_drop[NUM_BANKS];

  function automatic void violation(input string what);
    violations++;
    $display("ERROR %t cnm_lock_bfm: %s", $time, what);
  endfunction

  // The hold follows req at once, so that no write is committed in the cycle
  // the request is seen, and stays until gnt drops
  always_comb begin
    o_write_hold = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (state[b] != LOCK_OPEN) o_write_hold[b][locked_way[b]] = 1'b1;
      else if (i_lock_req[b].req === 1'b1) o_write_hold[b][i_lock_req[b].way] = 1'b1;
    end
  end

  initial begin
    o_lock_gnt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      state[b] = LOCK_OPEN;
      locked_way[b] = '0;
      waited[b] = 0;
      drop_cycle[b] = 0;
      saw_low_after_drop[b] = 1'b1;
    end
  end

  function automatic bit write_taken(input int unsigned b, input logic [WAY_W-1:0] way);
    return i_dat_req[b].valid && i_dat_req[b].write && i_dat_ready[b] && i_dat_req[b].way == way;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        state[b] = LOCK_OPEN;
        o_lock_gnt[b] <= 1'b0;
        waited[b] = 0;
        saw_low_after_drop[b] = 1'b1;
        continue;
      end

      // Crossing rules on the engine side
      if (i_lock_req[b].req === 1'b1 && !saw_low_after_drop[b])
        violation($sformatf("bank %0d raised req before seeing gnt low after its drop", b));
      if (i_lock_req[b].req === 1'b1 && drop_cycle[b] != 0 && cycle - drop_cycle[b] < 2)
        violation($sformatf("bank %0d raised req within two cycles of dropping it", b));

      case (state[b])
        LOCK_OPEN: begin
          if (i_lock_req[b].req === 1'b1) begin
            state[b] = LOCK_DRAIN;
            locked_way[b] = i_lock_req[b].way;
            waited[b] = 0;
            open_rec[b] = '{b, i_lock_req[b].way, cycle, 0, 0, 0, 1'b0};
          end
        end

        LOCK_DRAIN: begin
          waited[b]++;
          if (write_taken(b, locked_way[b])) open_rec[b].writes_before_grant++;
          if (i_lock_req[b].req !== 1'b1) begin
            // released before any grant
            open_rec[b].release_cycle = cycle;
            history.push_back(open_rec[b]);
            releases_ungranted++;
            state[b] = LOCK_OPEN;
            drop_cycle[b] = cycle;
            saw_low_after_drop[b] = 1'b0;
          end else if (!never_grant[b] && waited[b] + 1 >= grant_delay[b] &&
                       (grant_exact[b] || i_write_busy[b][locked_way[b]] !== 1'b1)) begin
            o_lock_gnt[b] <= 1'b1;
            open_rec[b].gnt_cycle = cycle + 1;
            grants++;
            state[b] = LOCK_GRANTED;
          end
        end

        LOCK_GRANTED: begin
          if (write_taken(b, locked_way[b]))
            violation($sformatf("bank %0d way %0d written while the lock is granted", b,
                                locked_way[b]));
          if (i_lock_req[b].req !== 1'b1) begin
            open_rec[b].release_cycle = cycle;
            open_rec[b].crossed = open_rec[b].gnt_cycle == cycle;
            history.push_back(open_rec[b]);
            o_lock_gnt[b] <= 1'b0;
            state[b] = LOCK_CLOSING;
            drop_cycle[b] = cycle;
            saw_low_after_drop[b] = 1'b0;
          end
        end

        default: begin
          // gnt is low in this cycle; the hold ends with it
          state[b] = LOCK_OPEN;
        end
      endcase

      if (o_lock_gnt[b] == 1'b0 && drop_cycle[b] != 0 && cycle > drop_cycle[b])
        saw_low_after_drop[b] = 1'b1;
    end
  end

  // Grants that did not lead to a release, for the end-of-test check
  function automatic int unsigned open_locks();
    int unsigned count = 0;
    for (int b = 0; b < NUM_BANKS; b++) if (state[b] != LOCK_OPEN) count++;
    return count;
  endfunction

  function automatic void clear_history();
    history.delete();
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    // The engine keeps the way while it requests
    a_way_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   i_lock_req[b].req && $past(i_lock_req[b].req)
                                   |-> $stable(i_lock_req[b].way))
    else violation($sformatf("bank %0d lock way changed under req", b));

    // gnt never rises without req seen in the cycle before
    a_gnt_after_req: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      $rose(o_lock_gnt[b]) |-> $past(i_lock_req[b].req))
    else violation($sformatf("bank %0d grant without a request", b));
  end

endmodule
