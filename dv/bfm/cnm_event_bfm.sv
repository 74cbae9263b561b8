// Coherence-event source of the eight banks
package cnm_event_bfm_pkg;
  import cnm_pkg::*;

  typedef struct {
    longint unsigned cycle;  // the BFM's cycle count at the edge that sampled it
    int unsigned bank;
    coh_evt_t evt;
    bit in_reset;  // i_rst_n was low at that edge
  } evt_log_t;

endpackage

module cnm_event_bfm
  import cnm_pkg::*;
  import cnm_event_bfm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output coh_evt_t [NUM_BANKS-1:0] o_evt
);

  longint unsigned cycle = 0;
  int unsigned error_count = 0;

  // One queue entry per cycle and bank; an entry with valid clear is a gap
  coh_evt_t pending[NUM_BANKS][$];

  // Every event sampled at a rising edge, in cycle order and bank order
  evt_log_t log[$];
  int unsigned sent = 0;

  int unsigned rng = 1;

  initial o_evt = '0;

  // Drive at the falling edge, so the next rising edge samples it
  always @(negedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pending[b].size() != 0) o_evt[b] <= pending[b].pop_front();
      else o_evt[b] <= '0;
    end
  end

  always @(posedge i_clk) begin
    evt_log_t entry;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (o_evt[b].valid === 1'b1) begin
        entry.cycle = cycle;
        entry.bank = b;
        entry.evt = o_evt[b];
        entry.in_reset = (i_rst_n !== 1'b1);
        log.push_back(entry);
        sent++;
      end
    end
    cycle <= cycle + 1;
  end

  function automatic void seed(input int unsigned value);
    rng = value * 32'h9E37_79B9 + 32'h632B_E5AB;
    if (rng == 0) rng = 1;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (limit == 0) ? 0 : rng % limit;
  endfunction

  function automatic coh_evt_t make(input int unsigned kind, input int unsigned set,
                                    input int unsigned way, input int unsigned own);
    coh_evt_t evt;
    evt.valid = 1'b1;
    evt.kind  = EVT_TYPE_W'(kind);
    evt.set   = SET_W'(set);
    evt.way   = WAY_W'(way);
    evt.own   = EVT_OWN_W'(own);
    return evt;
  endfunction

  function automatic coh_evt_t random_event();
    return make(below(1 << EVT_TYPE_W), below(TAG_ROWS), below(NUM_WAYS), below(1 << EVT_OWN_W));
  endfunction

  // Appends one cycle to a bank's queue
  function automatic void post(input int unsigned bank, input coh_evt_t evt);
    pending[bank].push_back(evt);
  endfunction

  function automatic void post_gap(input int unsigned bank, input int unsigned cycles);
    repeat (cycles) pending[bank].push_back('0);
  endfunction

  // Pads every bank's queue to the same length, so what is posted next
  // starts in the same cycle on all banks
  function automatic void align();
    int unsigned longest = 0;
    for (int b = 0; b < NUM_BANKS; b++)
    if (pending[b].size() > longest) longest = pending[b].size();
    for (int b = 0; b < NUM_BANKS; b++) post_gap(b, longest - pending[b].size());
  endfunction

  // A burst of `cycles` cycles on fixed seeds: each bank of bank_mask sends
  // in a cycle with probability percent/100
  function automatic void post_burst(
      input int unsigned cycles, input logic [NUM_BANKS-1:0] bank_mask, input int unsigned percent);
    align();
    for (int c = 0; c < cycles; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_mask[b] && below(100) < percent) post(b, random_event());
        else post(b, '0);
      end
    end
  endfunction

  function automatic bit idle();
    for (int b = 0; b < NUM_BANKS; b++) if (pending[b].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge i_clk);
    @(posedge i_clk);
  endtask

  task automatic burst(input int unsigned cycles, input logic [NUM_BANKS-1:0] bank_mask,
                       input int unsigned percent);
    post_burst(cycles, bank_mask, percent);
    wait_idle();
  endtask

  function automatic void flush();
    for (int b = 0; b < NUM_BANKS; b++) pending[b].delete();
  endfunction

  // The source never holds an event back, so a valid bit must be known
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_known
    a_known :
    assert property (@(posedge i_clk) !$isunknown(o_evt[b].valid))
    else begin
      error_count++;
      $display("ERROR: cnm_event_bfm: bank %0d valid unknown", b);
    end
  end

endmodule
