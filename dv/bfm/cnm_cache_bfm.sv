// Cache controller bus-functional model for the eight bank ports
//
// Each port of each bank serves its own queue in order. Tasks block until
// their request completes: data_write, data_read, tag_write, tag_read,
// sf_write, sf_read, raw_strobe_write, fill and snoop. post() queues a
// request without waiting, and wait_serial() or wait_idle() wait for it.
//
// Write hold (i_write_hold[bank][way]): while a way's bit is set, no new data
// write or fill word to that way is presented. Held writes stay queued, and
// later requests to other words go past them, while a request to the same
// (way, addr) keeps its order behind a held one. A write already presented
// stays on the port until taken, and o_write_busy[bank][way] shows it. The
// hold is sampled at the rising edge, so drive it with nonblocking
// assignments or at the falling edge.
//
// snoop() is a data read that goes ahead of queued requests to other words.
// It is posted at the next falling edge, and its latency runs from that post
// to the cycle of its read data. On an idle port that is ready it is 2
// cycles. snoop_stats() returns the largest latency and the count since
// snoop_stats_clear(), and snoop_latencies keeps every value.
package cnm_cache_bfm_pkg;
  import cnm_pkg::*;

  typedef enum int unsigned {
    PORT_DAT,
    PORT_TAG,
    PORT_SF
  } port_e;

  localparam int unsigned NUM_PORTS = 3;

  // One request and, once complete, its outcome. For a write, target is the
  // way (data) or the array index (tag, snoop filter). For a read, rdata[0]
  // is the data word, or rdata[i] the word of tag or snoop-filter array i.
  typedef struct {
    int unsigned serial;
    port_e port;
    int unsigned bank;
    bit write;
    int unsigned target;
    logic [SFS_PER_BANK+1:0] strobe;  // raw write strobe, tag and snoop filter
    bit raw_strobe;  // use strobe as given, for malformed requests
    int unsigned addr;
    logic [DAT_BITS-1:0] wdata;
    logic [DAT_BITS-1:0] rdata[TAGS_PER_BANK];
    longint unsigned post_cycle;
    longint unsigned accept_cycle;
    bit reset_hit;  // reset was asserted at acceptance or in the read data cycle
    bit ghost;  // offered only while ready was low, never to be taken
    bit snoop;  // a host snoop, served ahead of other words
    bit gap;  // an idle cycle on the port, in queue order
  } txn_t;

endpackage

module cnm_cache_bfm
  import cnm_pkg::*;
  import cnm_cache_bfm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output dat_req_t   [NUM_BANKS-1:0] o_dat_req,
    input  logic       [NUM_BANKS-1:0] i_dat_ready,
    input  dat_rdata_t [NUM_BANKS-1:0] i_dat_rdata,
    output tag_req_t   [NUM_BANKS-1:0] o_tag_req,
    input  logic       [NUM_BANKS-1:0] i_tag_ready,
    input  tag_rdata_t [NUM_BANKS-1:0] i_tag_rdata,
    output sf_req_t    [NUM_BANKS-1:0] o_sf_req,
    input  logic       [NUM_BANKS-1:0] i_sf_ready,
    input  sf_rdata_t  [NUM_BANKS-1:0] i_sf_rdata,

    // Write hold and writes in flight, one bit per way of each bank
    input  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] i_write_hold,
    output logic [NUM_BANKS-1:0][NUM_WAYS-1:0] o_write_busy
);

  // Request state per port and bank
  txn_t waiting[NUM_PORTS][NUM_BANKS][$];
  txn_t current[NUM_PORTS][NUM_BANKS];
  bit current_valid[NUM_PORTS][NUM_BANKS] = '{default: '0};
  txn_t capture[NUM_PORTS][NUM_BANKS];
  bit capture_valid[NUM_PORTS][NUM_BANKS] = '{default: '0};
  txn_t ghost[NUM_PORTS][NUM_BANKS];
  bit ghost_valid[NUM_PORTS][NUM_BANKS] = '{default: '0};
  bit ghost_armed[NUM_PORTS][NUM_BANKS] = '{default: '0};
  bit ghost_random = 1'b0;
  int unsigned ghost_offers = 0;

  // Completed transactions: `completed` is the scoreboard's queue, filled
  // while log_completed is set, and `finished` holds those a task waits on
  txn_t completed[$];
  bit log_completed = 1'b1;
  txn_t finished[int unsigned];
  bit awaited[int unsigned];
  txn_t ghosts[$];
  event completion;

  longint unsigned cycle = 0;
  int unsigned next_serial = 1;
  int unsigned outstanding = 0;
  int unsigned violations = 0;
  longint unsigned reset_release_cycle = 0;
  logic rst_seen_n = 1'b1;

  // Snoop latency record
  int unsigned snoops_waiting[NUM_BANKS] = '{default: 0};
  int unsigned snoop_latencies[$];
  int unsigned snoop_max_latency = 0;

  function automatic logic port_ready(input port_e port, input int unsigned bank);
    case (port)
      PORT_DAT: return i_dat_ready[bank];
      PORT_TAG: return i_tag_ready[bank];
      default:  return i_sf_ready[bank];
    endcase
  endfunction

  function automatic void violation(input string what);
    violations++;
    $display("ERROR %t cnm_cache_bfm: %s", $time, what);
  endfunction

  function automatic void complete(input txn_t txn);
    int unsigned latency;
    if (txn.gap) begin
      outstanding--;
      ->completion;
      return;
    end
    if (txn.snoop) begin
      latency = int'(cycle - txn.post_cycle);
      snoop_latencies.push_back(latency);
      if (latency > snoop_max_latency) snoop_max_latency = latency;
    end
    if (log_completed) completed.push_back(txn);
    if (awaited.exists(txn.serial)) finished[txn.serial] = txn;
    outstanding--;
    ->completion;
  endfunction

  function automatic int unsigned word_key(input txn_t txn);
    return txn.target * 1024 + txn.addr;
  endfunction

  function automatic bit held(input txn_t txn);
    return txn.port == PORT_DAT && txn.write && i_write_hold[txn.bank][txn.target] === 1'b1;
  endfunction

  // Takes the next request to present off the waiting queue: the first snoop
  // with no earlier request to its word, else the first request that is not
  // held and has no earlier held request to its word
  function automatic bit next_request(input int unsigned p, input int unsigned b, output txn_t txn);
    bit passed[int unsigned];
    int pick = -1;
    int unsigned key;
    if (waiting[p][b].size() == 0) return 1'b0;

    if (p == PORT_DAT && snoops_waiting[b] != 0) begin
      for (int i = 0; i < waiting[p][b].size(); i++) begin
        key = word_key(waiting[p][b][i]);
        if (waiting[p][b][i].snoop && !passed.exists(key)) begin
          pick = i;
          break;
        end
        passed[key] = 1'b1;
      end
      passed.delete();
    end

    if (pick < 0) begin
      for (int i = 0; i < waiting[p][b].size(); i++) begin
        key = word_key(waiting[p][b][i]);
        if (!held(waiting[p][b][i]) && !passed.exists(key)) begin
          pick = i;
          break;
        end
        passed[key] = 1'b1;
      end
    end

    if (pick < 0) return 1'b0;
    txn = waiting[p][b][pick];
    waiting[p][b].delete(pick);
    if (txn.snoop) snoops_waiting[b]--;
    return 1'b1;
  endfunction

  // Requests on the ports, a posted request ahead of a ghost offer
  function automatic txn_t offered(input port_e port, input int unsigned bank);
    return current_valid[port][bank] ? current[port][bank] : ghost[port][bank];
  endfunction

  always_comb begin
    txn_t txn;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_write_busy[b] = '0;
      if (current_valid[PORT_DAT][b] && current[PORT_DAT][b].write && !current[PORT_DAT][b].gap) begin
        o_write_busy[b][current[PORT_DAT][b].target] = 1'b1;
      end
      o_dat_req[b] = '0;
      o_tag_req[b] = '0;
      o_sf_req[b] = '0;
      txn = offered(PORT_DAT, b);
      if ((current_valid[PORT_DAT][b] && !current[PORT_DAT][b].gap) ||
          (ghost_valid[PORT_DAT][b] && !i_dat_ready[b])) begin
        txn = offered(PORT_DAT, b);
        o_dat_req[b].valid = 1'b1;
        o_dat_req[b].write = txn.write;
        o_dat_req[b].way = WAY_W'(txn.target);
        o_dat_req[b].addr = ROW_W'(txn.addr);
        o_dat_req[b].wdata = txn.wdata;
      end
      if ((current_valid[PORT_TAG][b] && !current[PORT_TAG][b].gap) ||
          (ghost_valid[PORT_TAG][b] && !i_tag_ready[b])) begin
        txn = offered(PORT_TAG, b);
        o_tag_req[b].valid = 1'b1;
        o_tag_req[b].wstrb = txn.raw_strobe ? txn.strobe[TAGS_PER_BANK-1:0] :
            txn.write ? TAGS_PER_BANK'(1) << txn.target : '0;
        o_tag_req[b].set = SET_W'(txn.addr);
        o_tag_req[b].wdata = txn.wdata[TAG_BITS-1:0];
      end
      if ((current_valid[PORT_SF][b] && !current[PORT_SF][b].gap) ||
          (ghost_valid[PORT_SF][b] && !i_sf_ready[b])) begin
        txn = offered(PORT_SF, b);
        o_sf_req[b].valid = 1'b1;
        o_sf_req[b].wstrb = txn.raw_strobe ? txn.strobe[SFS_PER_BANK-1:0] :
            txn.write ? SFS_PER_BANK'(1) << txn.target : '0;
        o_sf_req[b].set = SET_W'(txn.addr);
        o_sf_req[b].wdata = txn.wdata[SF_BITS-1:0];
      end
    end
  end

  // Handshake. Ready, read data and reset are sampled at the rising edge
  // that ends the cycle; a read taken in cycle t returns data in cycle t+1.
  // The loop builds the next request and capture state in copies that are
  // assigned whole after it, because Verilator cannot schedule nonblocking
  // writes of struct array elements inside a loop it does not unroll.
  txn_t current_next[NUM_PORTS][NUM_BANKS];
  txn_t capture_next[NUM_PORTS][NUM_BANKS];

  always @(posedge i_clk) begin
    txn_t txn;
    txn_t next_txn;
    current_next = current;
    capture_next = capture;
    cycle <= cycle + 1;
    rst_seen_n <= i_rst_n;
    if (i_rst_n && !rst_seen_n) reset_release_cycle <= cycle;

    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!i_rst_n && port_ready(port_e'(p), b)) begin
          violation($sformatf("bank %0d port %0d ready during reset", b, p));
        end

        // Read data of the read taken in the previous cycle
        if (capture_valid[p][b]) begin
          txn = capture[p][b];
          txn.reset_hit |= !i_rst_n;
          case (port_e'(p))
            PORT_DAT: txn.rdata[0] = i_dat_rdata[b];
            PORT_TAG:
            for (int i = 0; i < TAGS_PER_BANK; i++) txn.rdata[i] = 128'(i_tag_rdata[b][i]);
            default: for (int i = 0; i < SFS_PER_BANK; i++) txn.rdata[i] = 128'(i_sf_rdata[b][i]);
          endcase
          complete(txn);
        end
        capture_valid[p][b] <= 1'b0;

        // Offers made only while ready was low
        if (ghost_valid[p][b] && !current_valid[p][b]) begin
          if (port_ready(port_e'(p), b))
            violation($sformatf("bank %0d port %0d took a ghost", b, p));
          else if (!ghost_random) ghosts.push_back(ghost[p][b]);
          ghost_offers++;
        end

        // Request taken
        if (current_valid[p][b] && (current[p][b].gap || port_ready(port_e'(p), b))) begin
          txn = current[p][b];
          txn.accept_cycle = cycle;
          txn.reset_hit = !i_rst_n;
          if (txn.write || txn.gap) begin
            complete(txn);
          end else begin
            capture_next[p][b] = txn;
            capture_valid[p][b] <= 1'b1;
          end
          if (next_request(p, b, next_txn)) current_next[p][b] = next_txn;
          else current_valid[p][b] <= 1'b0;
        end else if (!current_valid[p][b] && next_request(p, b, next_txn)) begin
          current_next[p][b] = next_txn;
          current_valid[p][b] <= 1'b1;
        end
      end
    end
    current <= current_next;
    capture <= capture_next;
  end

  // Ghost offers start after a falling edge at which ready is low, so they
  // are seen only at a rising edge with ready low. Ready also gates them at
  // once, so that a port whose ready rises never shows one to its logic.
  always @(negedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ghost_random && ghost_armed[p][b]) ghost[p][b] = random_ghost(port_e'(p), b);
        ghost_valid[p][b] = ghost_armed[p][b] && !current_valid[p][b] &&
            !port_ready(port_e'(p), b) && waiting[p][b].size() == 0;
      end
    end
  end

  // Any request, strobes included, different in every cycle
  function automatic txn_t random_ghost(input port_e port, input int unsigned bank);
    txn_t txn;
    txn =
        new_txn(port, bank, 1'(rng_below(2)), rng_below(NUM_WAYS), rng_below(DAT_ROWS), rng_word());
    txn.raw_strobe = port != PORT_DAT;
    txn.strobe = (SFS_PER_BANK + 2)'(rng_below(16));
    txn.ghost = 1'b1;
    return txn;
  endfunction

  // Posting and waiting

  task automatic wait_serial(input int unsigned serial, output txn_t txn);
    while (!finished.exists(serial)) @(completion);
    txn = finished[serial];
    finished.delete(serial);
    awaited.delete(serial);
  endtask

  task automatic run(input txn_t request, output txn_t result);
    int unsigned serial = post(request, 1'b1);
    wait_serial(serial, result);
  endtask

  task automatic wait_idle();
    while (outstanding != 0) @(completion);
  endtask

  // Single accesses

  task automatic data_write(input int unsigned bank, input int unsigned way,
                            input int unsigned addr, input logic [DAT_BITS-1:0] data);
    txn_t result;
    run(new_txn(PORT_DAT, bank, 1'b1, way, addr, data), result);
  endtask

  task automatic data_read(input int unsigned bank, input int unsigned way, input int unsigned addr,
                           output logic [DAT_BITS-1:0] data);
    txn_t result;
    run(new_txn(PORT_DAT, bank, 1'b0, way, addr, '0), result);
    data = result.rdata[0];
  endtask

  task automatic tag_write(input int unsigned bank, input int unsigned t, input int unsigned set,
                           input logic [TAG_BITS-1:0] data);
    txn_t result;
    run(new_txn(PORT_TAG, bank, 1'b1, t, set, DAT_BITS'(data)), result);
  endtask

  task automatic tag_read(input int unsigned bank, input int unsigned set, output tag_rdata_t data);
    txn_t result;
    run(new_txn(PORT_TAG, bank, 1'b0, 0, set, '0), result);
    for (int i = 0; i < TAGS_PER_BANK; i++) data[i] = result.rdata[i][TAG_BITS-1:0];
  endtask

  task automatic sf_write(input int unsigned bank, input int unsigned s, input int unsigned set,
                          input logic [SF_BITS-1:0] data);
    txn_t result;
    run(new_txn(PORT_SF, bank, 1'b1, s, set, DAT_BITS'(data)), result);
  endtask

  task automatic sf_read(input int unsigned bank, input int unsigned set, output sf_rdata_t data);
    txn_t result;
    run(new_txn(PORT_SF, bank, 1'b0, 0, set, '0), result);
    for (int i = 0; i < SFS_PER_BANK; i++) data[i] = result.rdata[i][SF_BITS-1:0];
  endtask

  // One idle cycle on a port between the requests around it
  function automatic int unsigned post_gap(input port_e port, input int unsigned bank);
    txn_t txn = new_txn(port, bank, 1'b0, NUM_WAYS, 0, '0);
    txn.gap = 1'b1;
    return post(txn);
  endfunction

  // Host snoop of a data word
  task automatic snoop(input int unsigned bank, input int unsigned way, input int unsigned addr,
                       output logic [DAT_BITS-1:0] data);
    txn_t request;
    txn_t result;
    @(negedge i_clk);
    request = new_txn(PORT_DAT, bank, 1'b0, way, addr, '0);
    request.snoop = 1'b1;
    run(request, result);
    data = result.rdata[0];
  endtask

  function automatic void snoop_stats(output int unsigned max_latency, output int unsigned count);
    max_latency = snoop_max_latency;
    count = snoop_latencies.size();
  endfunction

  function automatic void snoop_stats_clear();
    snoop_latencies.delete();
    snoop_max_latency = 0;
  endfunction

  // Requests waiting on a port, not counting the one presented
  function automatic int unsigned queued(input port_e port, input int unsigned bank);
    return waiting[port][bank].size();
  endfunction

  // Tag or snoop-filter request with a strobe as given, e.g. two bits set
  task automatic raw_strobe_write(input port_e port, input int unsigned bank,
                                  input logic [TAGS_PER_BANK-1:0] strobe, input int unsigned set,
                                  input logic [DAT_BITS-1:0] data);
    txn_t request = new_txn(port, bank, 1'b1, 0, set, data);
    txn_t result;
    request.raw_strobe = 1'b1;
    request.strobe = strobe;
    run(request, result);
  endtask

  // Line fill: a burst of data writes, one per cycle while ready is high
  task automatic fill(input int unsigned bank, input int unsigned way, input int unsigned first,
                      input logic [DAT_BITS-1:0] words[$]);
    txn_t result;
    int unsigned serial;
    if (words.size() == 0) return;
    foreach (words[i]) begin
      serial = post(
          new_txn(
              PORT_DAT, bank, 1'b1, way, (first + i) % DAT_ROWS, words[i]
          ),
          i == words.size() - 1
      );
    end
    wait_serial(serial, result);
  endtask

  // Random traffic

  int unsigned rng = 1;

  function automatic int unsigned rng_below(input int unsigned limit);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (limit == 0) ? 0 : rng % limit;
  endfunction

  function automatic logic [DAT_BITS-1:0] rng_word();
    logic [DAT_BITS-1:0] word;
    for (int i = 0; i < DAT_BITS; i += 32) begin
      void'(rng_below(0));
      word[i+:32] = rng;
    end
    return word;
  endfunction

  // The calls that tests make most keep their bodies in a class. A module
  // task or function is copied into every call by Verilator, which compiles
  // a class method once. Queues stay written by module functions only,
  // because the simulator's random start state refuses a queue that a class
  // method writes.
  class cache_calls;
    static function txn_t new_txn(input port_e port, input int unsigned bank, input bit write,
                                  input int unsigned target, input int unsigned addr,
                                  input logic [DAT_BITS-1:0] wdata);
      txn_t txn;
      txn.serial = next_serial++;
      txn.port = port;
      txn.bank = bank;
      txn.write = write;
      txn.target = target;
      txn.strobe = '0;
      txn.raw_strobe = 1'b0;
      txn.addr = addr;
      txn.wdata = wdata;
      foreach (txn.rdata[i]) txn.rdata[i] = 'x;
      txn.post_cycle = cycle;
      txn.accept_cycle = 0;
      txn.reset_hit = 1'b0;
      txn.ghost = 1'b0;
      txn.snoop = 1'b0;
      txn.gap = 1'b0;
      return txn;
    endfunction

    static task random_traffic(
        input int unsigned seed, input int unsigned count, input logic [NUM_BANKS-1:0] bank_mask = '1,
        input int unsigned span = DAT_ROWS, input int unsigned ways = NUM_WAYS);
      int unsigned bank;
      int unsigned way;
      int unsigned addr;
      int unsigned rows;
      int unsigned sets;
      rng = seed * 32'h9E37_79B9 + 32'h632B_E5AB;
      if (rng == 0) rng = 1;
      if (bank_mask == '0) return;
      rows = (span < 4) ? 4 : (span > DAT_ROWS) ? DAT_ROWS : span;
      sets = (rows > TAG_ROWS) ? TAG_ROWS : rows;
      if (ways == 0 || ways > NUM_WAYS) ways = NUM_WAYS;
      for (int n = 0; n < count; n++) begin
        do bank = rng_below(NUM_BANKS); while (!bank_mask[bank]);
        way = rng_below(ways);
        case (rng_below(
            8
        ))
          0: begin
            addr = rng_below(rows) & ~3;
            for (int w = 0; w < 4; w++)
            void'(post(new_txn(PORT_DAT, bank, 1'b1, way, addr + w, rng_word())));
          end
          1, 2: void'(post(new_txn(PORT_DAT, bank, 1'b1, way, rng_below(rows), rng_word())));
          3, 4: void'(post(new_txn(PORT_DAT, bank, 1'b0, way, rng_below(rows), '0)));
          5:
          void'(post(
              new_txn(
                  PORT_TAG,
                  bank,
                  1'(rng_below(
                      2
                  )),
                  rng_below(
                      TAGS_PER_BANK
                  ),
                  rng_below(
                      sets
                  ),
                  rng_word())
          ));
          default:
          void'(post(
              new_txn(
                  PORT_SF,
                  bank,
                  1'(rng_below(
                      2
                  )),
                  rng_below(
                      SFS_PER_BANK
                  ),
                  rng_below(
                      sets
                  ),
                  rng_word())
          ));
        endcase
      end
      wait_idle();
    endtask
  endclass

  function automatic txn_t new_txn(input port_e port, input int unsigned bank, input bit write,
                                   input int unsigned target, input int unsigned addr,
                                   input logic [DAT_BITS-1:0] wdata);
    return cache_calls::new_txn(port, bank, write, target, addr, wdata);
  endfunction

  // Queues a request behind the earlier ones of its port and returns its
  // serial number
  function automatic int unsigned post(input txn_t txn, input bit wait_for = 1'b0);
    if (wait_for) awaited[txn.serial] = 1'b1;
    if (txn.snoop) snoops_waiting[txn.bank]++;
    waiting[txn.port][txn.bank].push_back(txn);
    outstanding++;
    return txn.serial;
  endfunction

  // `count` requests spread over the banks in bank_mask and all three ports,
  // about half writes and an eighth of them as four-word fills, from a seed
  // that gives the same stream in every simulator. Addresses fall in the
  // first `span` rows and the first `ways` ways, so that a small span makes
  // reads meet earlier writes. Returns when all are done.
  task automatic random_traffic(
      input int unsigned seed, input int unsigned count, input logic [NUM_BANKS-1:0] bank_mask = '1,
      input int unsigned span = DAT_ROWS, input int unsigned ways = NUM_WAYS);
    cache_calls::random_traffic(seed, count, bank_mask, span, ways);
  endtask

  // Reset probes

  // Waits for a reset, keeps a read on each port of the bank from then on,
  // and returns how many cycles after the reset ended each was taken (0 is
  // the first cycle after the reset)
  task automatic reset_probe(input int unsigned bank, output longint unsigned delay[NUM_PORTS]);
    int unsigned serial[NUM_PORTS];
    txn_t result;
    while (i_rst_n !== 1'b0) @(posedge i_clk);
    for (int p = 0; p < NUM_PORTS; p++)
      serial[p] = post(new_txn(port_e'(p), bank, 1'b0, 0, 0, '0), 1'b1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      wait_serial(serial[p], result);
      delay[p] = result.accept_cycle - reset_release_cycle;
    end
  endtask

  // Offers writes on every idle port of the bank whose ready is low, for
  // `cycles` cycles. Each offer is withdrawn before ready can rise and is
  // kept in `ghosts`, so a test can check that none of them landed.
  task automatic ghost_probe(input int unsigned bank, input int unsigned way,
                             input int unsigned addr, input int unsigned cycles);
    for (int p = 0; p < NUM_PORTS; p++) begin
      ghost[p][bank] = new_txn(
          port_e'(p),
          bank,
          1'b1,
          (p == PORT_DAT) ? way : (p == PORT_TAG) ? way % TAGS_PER_BANK : way % SFS_PER_BANK,
          (p == PORT_DAT) ? addr : addr % TAG_ROWS,
          rng_word()
      );
      ghost[p][bank].ghost = 1'b1;
      ghost_armed[p][bank] = 1'b1;
    end
    repeat (cycles) @(posedge i_clk);
    @(negedge i_clk);
    for (int p = 0; p < NUM_PORTS; p++) ghost_armed[p][bank] = 1'b0;
  endtask

  // Random offers on every port of the banks in bank_mask in every cycle in
  // which the port is idle and not ready, until ghost_stop. They are counted
  // in ghost_offers, not kept.
  function automatic void ghost_start(input logic [NUM_BANKS-1:0] bank_mask);
    ghost_random = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++)
    for (int p = 0; p < NUM_PORTS; p++) ghost_armed[p][b] = bank_mask[b];
  endfunction

  function automatic void ghost_stop();
    foreach (ghost_armed[p, b]) ghost_armed[p][b] = 1'b0;
    ghost_random = 1'b0;
  endfunction

  // A request that is not taken stays on the port unchanged
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hold
    assert property (@(posedge i_clk) o_dat_req[b].valid && !i_dat_ready[b] && !ghost_valid[PORT_DAT][b]
                     |=> $stable(
        o_dat_req[b]
    ))
    else violation($sformatf("bank %0d data request changed before it was taken", b));
    assert property (@(posedge i_clk) o_tag_req[b].valid && !i_tag_ready[b] && !ghost_valid[PORT_TAG][b]
                     |=> $stable(
        o_tag_req[b]
    ))
    else violation($sformatf("bank %0d tag request changed before it was taken", b));
    assert property (@(posedge i_clk) o_sf_req[b].valid && !i_sf_ready[b] && !ghost_valid[PORT_SF][b]
                     |=> $stable(
        o_sf_req[b]
    ))
    else violation($sformatf("bank %0d SF request changed before it was taken", b));
  end

endmodule
