// Self-test of the cache controller BFM against a behavioural stand-in for the bank ports
module cnm_vinfra_bfm_tb;

  import cnm_pkg::*;

  // Test name for the result line, from +name=
  string test_name = "cnm_vinfra_bfm_tb";

  initial begin
    void'($value$plusargs("name=%s", test_name));
  end
  import cnm_cache_bfm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  logic rst_n;
  int unsigned ready_percent;
  int unsigned ready_delay;
  logic [NUM_BANKS-1:0] bank_stall;
  longint unsigned cycle;
  int unsigned errors;

  dat_req_t [NUM_BANKS-1:0] dat_req;
  logic [NUM_BANKS-1:0] dat_ready;
  dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
  tag_req_t [NUM_BANKS-1:0] tag_req;
  logic [NUM_BANKS-1:0] tag_ready;
  tag_rdata_t [NUM_BANKS-1:0] tag_rdata;
  sf_req_t [NUM_BANKS-1:0] sf_req;
  logic [NUM_BANKS-1:0] sf_ready;
  sf_rdata_t [NUM_BANKS-1:0] sf_rdata;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] write_hold;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] write_busy;

  cnm_cache_bfm u_bfm (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_dat_req   (dat_req),
      .i_dat_ready (dat_ready),
      .i_dat_rdata (dat_rdata),
      .o_tag_req   (tag_req),
      .i_tag_ready (tag_ready),
      .i_tag_rdata (tag_rdata),
      .o_sf_req    (sf_req),
      .i_sf_ready  (sf_ready),
      .i_sf_rdata  (sf_rdata),
      .i_write_hold(write_hold),
      .o_write_busy(write_busy)
  );

  // Writes taken to a held way, and in-flight flags that disagree with the
  // port. A write presented before its hold rose may still be taken, so
  // the check waits for the port to drop it.
  int unsigned held_writes_taken;
  int unsigned busy_mismatches;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] hold_settled;

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        hold_settled[b][w] <= write_hold[b][w] && (hold_settled[b][w] || !write_busy[b][w]);
        if (hold_settled[b][w] && write_hold[b][w] && dat_req[b].valid && dat_ready[b] &&
            dat_req[b].write && dat_req[b].way == w) begin
          held_writes_taken++;
        end
        if (write_busy[b][w] !== (dat_req[b].valid && dat_req[b].write && dat_req[b].way == w &&
                                  !u_bfm.ghost_valid[PORT_DAT][b])) begin
          busy_mismatches++;
        end
      end
    end
  end

  cnm_vinfra_port_stub u_stub (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ready_percent(ready_percent),
      .i_ready_delay  (ready_delay),
      .i_bank_stall   (bank_stall),
      .i_dat_req      (dat_req),
      .o_dat_ready    (dat_ready),
      .o_dat_rdata    (dat_rdata),
      .i_tag_req      (tag_req),
      .o_tag_ready    (tag_ready),
      .o_tag_rdata    (tag_rdata),
      .i_sf_req       (sf_req),
      .o_sf_ready     (sf_ready),
      .o_sf_rdata     (sf_rdata)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $error("watchdog");
      $finish;
    end
  end

  // Errors are counted and reported at the end, because some simulators
  // stop at the first $error
  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %t: %s", $time, what);
  endfunction

  // Scoreboard: replays the completed transactions in the order the ports
  // took them and checks every read that no reset disturbed
  logic [DAT_BITS-1:0] model[string];
  int unsigned reads_checked;

  function automatic string word_key(input port_e port, input int unsigned bank,
                                     input int unsigned index, input int unsigned row);
    return $sformatf("%0d.%0d.%0d.%0d", port, bank, index, row);
  endfunction

  function automatic logic [DAT_BITS-1:0] model_word(input string word);
    return model.exists(word) ? model[word] : '0;
  endfunction

  function automatic void score();
    txn_t done[$];
    logic [DAT_BITS-1:0] expected;
    int unsigned ways;
    int unsigned bits;
    done = u_bfm.completed;
    u_bfm.completed.delete();
    done.sort(t) with (t.accept_cycle);
    foreach (done[i]) begin
      ways = (done[i].port == PORT_TAG) ? TAGS_PER_BANK : SFS_PER_BANK;
      bits = (done[i].port == PORT_DAT) ? DAT_BITS : (done[i].port == PORT_TAG) ? TAG_BITS : SF_BITS;
      if (done[i].write) begin
        if (done[i].raw_strobe && $countones(done[i].strobe) != 1) continue;
        model[word_key(
            done[i].port,
            done[i].bank,
            done[i].raw_strobe?$clog2(
                done[i].strobe
            ) : done[i].target,
            done[i].addr
        )] = done[i].wdata & ((DAT_BITS'(1) << bits) - 1);
      end else if (!done[i].reset_hit) begin
        reads_checked++;
        if (done[i].port == PORT_DAT) begin
          expected = model_word(word_key(PORT_DAT, done[i].bank, done[i].target, done[i].addr));
          if (done[i].rdata[0] !== expected) begin
            fail($sformatf(
                 "data read bank %0d way %0d addr %0d: %h, expected %h",
                 done[i].bank,
                 done[i].target,
                 done[i].addr,
                 done[i].rdata[0],
                 expected
                 ));
          end
        end else begin
          for (int w = 0; w < ways; w++) begin
            expected = model_word(word_key(done[i].port, done[i].bank, w, done[i].addr));
            if (done[i].rdata[w] !== expected) begin
              fail($sformatf(
                   "port %0d read bank %0d array %0d set %0d: %h, expected %h",
                   done[i].port,
                   done[i].bank,
                   w,
                   done[i].addr,
                   done[i].rdata[w],
                   expected
                   ));
            end
          end
        end
      end
    end
  endfunction

  task automatic reset_for(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Sequence
  initial begin
    longint unsigned delay[NUM_PORTS];
    logic [DAT_BITS-1:0] word;
    logic [DAT_BITS-1:0] words[$];
    tag_rdata_t tags;
    sf_rdata_t sfs;
    txn_t done[$];
    int unsigned accepted_before;
    int unsigned ghost_count;
    longint unsigned first;
    int unsigned serial[$];
    txn_t result;
    int unsigned max_latency;
    int unsigned snoops;
    logic [DAT_BITS-1:0] snooped;
    logic [DAT_BITS-1:0] hold_words[$];

    errors = 0;
    held_writes_taken = 0;
    busy_mismatches = 0;
    write_hold = '0;
    hold_settled = '0;
    cycle = 0;
    reads_checked = 0;
    rst_n = 1'b1;
    ready_percent = 100;
    ready_delay = 0;
    bank_stall = '0;

    // A request held through reset is taken in the first cycle after it
    fork
      u_bfm.reset_probe(3, delay);
      reset_for(6);
    join
    foreach (delay[p])
    if (delay[p] != 0) fail($sformatf("port %0d taken %0d cycles after reset", p, delay[p]));
    ready_delay = 4;
    fork
      u_bfm.reset_probe(6, delay);
      reset_for(3);
    join
    foreach (delay[p])
    if (delay[p] != 4)
      fail($sformatf("port %0d taken %0d cycles after reset, expected 4", p, delay[p]));
    ready_delay = 0;

    // Single accesses
    u_bfm.data_write(1, 9, 300, {4{32'hCAFE_F00D}});
    u_bfm.data_read(1, 9, 300, word);
    if (word !== {4{32'hCAFE_F00D}}) fail($sformatf("data read %h", word));
    u_bfm.tag_write(2, 3, 77, 104'h12_3456_789A_BCDE_F012_3456_789A);
    u_bfm.tag_write(2, 0, 77, 104'h1);
    u_bfm.tag_read(2, 77, tags);
    if (tags[3] !== 104'h12_3456_789A_BCDE_F012_3456_789A || tags[0] !== 104'h1 || tags[1] !== '0)
      fail("tag read");
    u_bfm.sf_write(7, 1, 5, 60'hABC_DEF0_1234_5678);
    u_bfm.sf_read(7, 5, sfs);
    if (sfs[1] !== 60'hABC_DEF0_1234_5678 || sfs[0] !== '0) fail("SF read");

    // Two strobes: nothing written
    accepted_before = u_stub.port_errors;
    u_bfm.raw_strobe_write(PORT_TAG, 2, 4'b1001, 77, '1);
    u_bfm.tag_read(2, 77, tags);
    if (u_stub.port_errors != accepted_before + 1 || tags[0] !== 104'h1)
      fail("two-strobe tag write");
    score();

    // A fill with ready high runs one write per cycle
    for (int i = 0; i < 64; i++) words.push_back({$urandom, $urandom, $urandom, $urandom});
    u_bfm.fill(0, 2, 40, words);
    done  = u_bfm.completed;
    first = done[0].accept_cycle;
    foreach (done[i]) begin
      if (done[i].accept_cycle != first + i)
        fail($sformatf("fill word %0d taken in cycle %0d", i, done[i].accept_cycle - first));
    end
    score();
    u_bfm.data_read(0, 2, 103, word);
    if (word !== words[63]) fail("fill data");

    // Random traffic with backpressure
    ready_percent = 60;
    u_bfm.random_traffic(11, 3000);
    score();
    u_bfm.random_traffic(13, 3000, '1, 16, 3);
    score();

    // Reset in mid-traffic: requests are held, none is lost
    fork
      u_bfm.random_traffic(12, 2000, '1, 32, 4);
      begin
        repeat (300) @(negedge clk);
        reset_for(5);
      end
    join
    score();
    if (u_bfm.outstanding != 0) fail($sformatf("%0d requests outstanding", u_bfm.outstanding));

    // Offers while ready is low are never taken
    bank_stall[5] = 1'b1;
    ready_percent = 100;
    u_bfm.data_write(4, 0, 0, '0);
    accepted_before = u_stub.accepted[0] + u_stub.accepted[1] + u_stub.accepted[2];
    u_bfm.ghost_probe(5, 7, 21, 20);
    ghost_count = u_bfm.ghosts.size();
    if (ghost_count < 3 * 19) fail($sformatf("%0d ghost offers", ghost_count));
    if (u_stub.accepted[0] + u_stub.accepted[1] + u_stub.accepted[2] != accepted_before)
      fail("a ghost offer was taken");
    bank_stall[5] = 1'b0;
    u_bfm.data_read(5, 7, 21, word);
    if (word === u_bfm.ghosts[0].wdata) fail("ghost data landed");
    score();

    // Write hold: writes to the held way wait, everything else goes on
    ready_percent = 100;
    u_bfm.wait_idle();
    @(negedge clk);
    write_hold[2][5] = 1'b1;
    serial.delete();
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_DAT, 2, 1'b1, 5, 10, {4{32'h5A5A_0005}}), 1'b1));
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_DAT, 2, 1'b0, 5, 10, '0), 1'b1));
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_DAT, 2, 1'b1, 6, 10, {4{32'h5A5A_0006}}), 1'b1));
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_DAT, 2, 1'b0, 5, 11, '0), 1'b1));
    hold_words.delete();
    for (int i = 0; i < 4; i++) hold_words.push_back({4{32'hF111_0000 + i}});
    fork
      u_bfm.fill(2, 5, 20, hold_words);
    join_none
    repeat (40) @(negedge clk);
    if (u_bfm.finished.exists(serial[0]) || u_bfm.finished.exists(serial[1]))
      fail("a held write, or a read behind it to the same word, completed");
    if (!u_bfm.finished.exists(serial[2]) || !u_bfm.finished.exists(serial[3]))
      fail("requests past a held write did not complete");
    if (u_bfm.queued(PORT_DAT, 2) != 6)
      fail($sformatf("%0d requests queued under the hold, expected 6", u_bfm.queued(PORT_DAT, 2)));
    write_hold[2][5] = 1'b0;
    u_bfm.wait_serial(serial[1], result);
    if (result.rdata[0] !== {4{32'h5A5A_0005}})
      fail($sformatf("read behind a held write: %h", result.rdata[0]));
    foreach (serial[i]) if (i != 1) u_bfm.wait_serial(serial[i], result);
    wait fork;
    u_bfm.data_read(2, 5, 23, word);
    if (word !== hold_words[3]) fail($sformatf("held fill data %h", word));

    // Hold under random traffic with backpressure
    ready_percent = 70;
    fork
      u_bfm.random_traffic(21, 2000, 8'b0000_1100, 32, 8);
      begin
        for (int i = 0; i < 40; i++) begin
          @(negedge clk);
          write_hold[2] = 16'(1 << (i % 8));
          write_hold[3] = (i % 3 == 0) ? 16'h00FF : 16'h0000;
          repeat (20) @(negedge clk);
        end
        write_hold = '0;
      end
    join
    score();

    // A presented write stays in flight under a hold until it is taken
    ready_percent = 100;
    bank_stall[4] = 1'b1;
    serial.delete();
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_DAT, 4, 1'b1, 3, 7, '1), 1'b1));
    repeat (3) @(negedge clk);
    if (write_busy[4] !== 16'h0008)
      fail($sformatf("in-flight flags %h, expected 0008", write_busy[4]));
    write_hold[4][3] = 1'b1;
    repeat (3) @(negedge clk);
    if (write_busy[4] !== 16'h0008) fail("in-flight write withdrawn under a hold");
    bank_stall[4] = 1'b0;
    u_bfm.wait_serial(serial[0], result);
    @(negedge clk);
    if (write_busy[4] !== '0) fail("in-flight flag still set after the write was taken");
    write_hold[4][3] = 1'b0;
    score();

    // Random offers while not ready are never taken either
    bank_stall[3] = 1'b1;
    repeat (2) @(negedge clk);
    accepted_before = u_stub.accepted[0] + u_stub.accepted[1] + u_stub.accepted[2];
    ghost_count = u_bfm.ghost_offers;
    u_bfm.ghost_start(8'b0000_1000);
    repeat (30) @(negedge clk);
    u_bfm.ghost_stop();
    bank_stall[3] = 1'b0;
    if (u_bfm.ghost_offers - ghost_count < 3 * 28)
      fail($sformatf("%0d random offers in 30 cycles", u_bfm.ghost_offers - ghost_count));
    if (u_stub.accepted[0] + u_stub.accepted[1] + u_stub.accepted[2] != accepted_before)
      fail("a random offer was taken");

    // Gaps keep their place in the queue and take one cycle each
    serial.delete();
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_SF, 1, 1'b1, 1, 3, '1), 1'b1));
    void'(u_bfm.post_gap(PORT_SF, 1));
    void'(u_bfm.post_gap(PORT_SF, 1));
    serial.push_back(u_bfm.post(u_bfm.new_txn(PORT_SF, 1, 1'b0, 0, 3, '0), 1'b1));
    u_bfm.wait_serial(serial[0], result);
    first = result.accept_cycle;
    u_bfm.wait_serial(serial[1], result);
    if (result.accept_cycle != first + 3)
      fail($sformatf(
           "read after two gaps taken %0d cycles after the write", result.accept_cycle - first));
    if (result.rdata[1][SF_BITS-1:0] !== '1) fail("read after gaps");
    score();

    // Snoops: 2 cycles on an idle port, ahead of queued writes to other words
    u_bfm.snoop_stats_clear();
    u_bfm.data_write(6, 9, 100, {4{32'h0BAD_CAFE}});
    u_bfm.snoop(6, 9, 100, snooped);
    u_bfm.snoop_stats(max_latency, snoops);
    if (snooped !== {4{32'h0BAD_CAFE}} || max_latency != 2 || snoops != 1)
      fail($sformatf("idle snoop: data %h, latency %0d, count %0d", snooped, max_latency, snoops));
    for (int i = 0; i < 60; i++)
    void'(u_bfm.post(u_bfm.new_txn(PORT_DAT, 6, 1'b1, 9, 200 + i, '0)));
    void'(u_bfm.post(u_bfm.new_txn(PORT_DAT, 6, 1'b1, 9, 101, {4{32'h0000_0101}})));
    u_bfm.snoop(6, 9, 100, snooped);
    u_bfm.snoop_stats(max_latency, snoops);
    if (snooped !== {4{32'h0BAD_CAFE}} || max_latency != 2 || snoops != 2)
      fail($sformatf("snoop past queued writes: data %h, latency %0d", snooped, max_latency));
    u_bfm.snoop(6, 9, 101, snooped);
    if (snooped !== {4{32'h0000_0101}})
      fail($sformatf("snoop behind a write to its word: %h", snooped));
    u_bfm.wait_idle();

    // Snoop latency counts the cycles with ready low
    u_bfm.snoop_stats_clear();
    fork
      u_bfm.snoop(6, 9, 100, snooped);
      begin
        @(negedge clk);
        bank_stall[6] = 1'b1;
        repeat (5) @(negedge clk);
        bank_stall[6] = 1'b0;
      end
    join
    u_bfm.snoop_stats(max_latency, snoops);
    if (max_latency < 6 || max_latency > 8 || snoops != 1)
      fail($sformatf("stalled snoop latency %0d (count %0d), expected 6 to 8", max_latency, snoops
           ));
    score();

    if (held_writes_taken != 0)
      fail($sformatf("%0d writes taken to a held way", held_writes_taken));
    if (busy_mismatches != 0)
      fail($sformatf("%0d cycles with a wrong in-flight flag", busy_mismatches));
    if (u_bfm.violations != 0) fail($sformatf("%0d BFM violations", u_bfm.violations));
    if (reads_checked < 3000) fail($sformatf("only %0d reads checked", reads_checked));
    $display("cnm_vinfra_bfm_tb: %0d reads checked, %0d ghost offers", reads_checked, ghost_count);

    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $error("cnm_vinfra_bfm_tb failed");
    end
    $finish;
  end

endmodule
