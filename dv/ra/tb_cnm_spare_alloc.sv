// Spare allocation unit test against a model of the specification's Allocation table
module tb_cnm_spare_alloc;
  import cnm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int N_ALL = 180;
  localparam int N_PAIRS = 4;
  localparam int SPARE_BASE = 176;
  localparam int MAP_BASE = 180;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  res_wr_t res_wr;
  logic res_first_unrep;
  logic run_second;
  logic rerun_final;
  logic start;
  logic done;
  img_req_t img_req;
  img_rsp_t img_rsp;
  res_wr_t alloc_wr;
  res_rd_t alloc_rd;
  logic [RESULT_W-1:0] res_rdata;
  logic res_rvalid;
  logic [N_PAIRS-1:0] spare_usable;
  logic in_use_unrep;
  logic transient;

  cnm_spare_alloc dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_res_wr          (res_wr),
    .i_res_first_unrep (res_first_unrep),
    .i_run_second      (run_second),
    .i_rerun_final     (rerun_final),
    .i_start           (start),
    .o_done            (done),
    .o_img_req         (img_req),
    .i_img_rsp         (img_rsp),
    .o_res_wr          (alloc_wr),
    .o_res_rd          (alloc_rd),
    .i_res_rdata       (res_rdata),
    .i_res_rvalid      (res_rvalid),
    .o_spare_usable    (spare_usable),
    .o_in_use_unrep    (in_use_unrep),
    .o_transient       (transient)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_cnm_spare_alloc: watchdog");
      $finish;
    end
  end

  // Repair image and result file, answering after random delays
  logic [IMG_W-1:0] image[MAP_BASE + N_PAIRS];
  result_t results[N_ALL];
  int in_use_unrep_pulses;
  int transient_pulses;
  int done_pulses;
  logic [1:0][IMG_W-1:0] img_pipe;
  logic [1:0] img_pipe_valid;
  bit res_busy;
  int res_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      img_rsp <= '0;
      img_pipe_valid <= '0;
      res_rvalid <= 1'b0;
      res_busy = 0;
    end else begin
      img_rsp.gnt <= img_req.valid && !img_rsp.gnt && ($urandom_range(0, 2) == 0);
      img_pipe_valid <= {img_pipe_valid[0], 1'b0};
      img_pipe <= {img_pipe[0], IMG_W'(0)};
      if (img_req.valid && img_rsp.gnt) begin
        if (img_req.write) begin
          image[img_req.id] = img_req.wdata;
        end else begin
          img_pipe_valid[0] <= 1'b1;
          img_pipe[0] <= image[img_req.id];
        end
      end
      img_rsp.rvalid <= img_pipe_valid[0];
      img_rsp.rdata <= img_pipe[0];

      // A held read is answered in the cycle after a random wait
      res_rvalid <= 1'b0;
      if (alloc_rd.valid && !res_rvalid && !res_busy) begin
        res_busy = 1;
        res_wait = $urandom_range(0, 3);
      end
      if (res_busy) begin
        if (res_wait == 0) begin
          res_rvalid <= 1'b1;
          res_rdata <= results[alloc_rd.id];
          res_busy = 0;
        end else begin
          res_wait--;
        end
      end
      if (alloc_wr.valid) begin
        if (alloc_rd.valid) fail("result write while a read is held");
        results[alloc_wr.id] = result_t'(alloc_wr.data);
      end
      if (in_use_unrep) in_use_unrep_pulses++;
      if (transient) transient_pulses++;
      if (done) done_pulses++;
    end
  end

  // Model: what each array did in the pass, as the specification's cases
  typedef enum {
    K_NONE,      // not in the pass, or its kept result is repairable
    K_HARD,      // unrepairable in both runs
    K_KEPT,      // unrepairable in the kept run only
    K_OVERFLOW,  // overflowed in its first run and alone in its rerun
    K_FIRST      // unrepairable in the first run only, repairable in the retest
  } kind_e;

  kind_e kind[N_ALL];
  bit spare_good_model[N_PAIRS];  // kept result since power-on tested and repairable
  int order[$];
  int passes;

  function automatic result_t make_result(input bit unrep, input bit overflow);
    result_t r;
    r = '0;
    r.tested = 1'b1;
    r.failed = unrep;
    r.unrepairable = unrep;
    r.overflow = overflow;
    r.fail_count = unrep ? 8'd200 : 8'd0;
    return r;
  endfunction

  task automatic write_result(input int id, input result_t r, input bit second, input bit first_unrep,
                              input bit final_rerun);
    @(negedge clk);
    res_wr.valid = 1'b1;
    res_wr.id = ARRAY_ID_W'(id);
    res_wr.data = r;
    res_first_unrep = first_unrep;
    run_second = second;
    rerun_final = final_rerun;
    results[id] = r;
    @(negedge clk);
    res_wr = '0;
    res_first_unrep = 1'b0;
    run_second = $urandom_range(0, 1);
    rerun_final = $urandom_range(0, 1);
  endtask

  // The writes the analysis makes for one array of a kind
  task automatic play(input int id);
    case (kind[id])
      K_HARD: begin
        write_result(id, make_result(1, 0), 0, 0, 0);
        write_result(id, make_result(1, 0), 1, 1, 0);
      end
      K_KEPT: begin
        write_result(id, make_result(0, 0), 0, 0, 0);
        write_result(id, make_result(1, 0), 1, 0, 0);
      end
      K_OVERFLOW: begin
        write_result(id, make_result(1, 1), 0, 0, 0);
        write_result(id, make_result(1, 1), 0, 0, 1);
      end
      K_FIRST: begin
        write_result(id, make_result(1, 0), 0, 0, 0);
        write_result(id, make_result(0, 0), 1, 1, 0);
      end
      default: write_result(id, make_result(0, 0), 0, 0, 0);
    endcase
  endtask

  function automatic bit is_need(input kind_e k);
    return k == K_HARD || k == K_KEPT || k == K_OVERFLOW;
  endfunction

  function automatic bit is_hard(input kind_e k);
    return k == K_HARD || k == K_OVERFLOW;
  endfunction

  // One pass: the writes, the allocation, and the checks. A directed pass
  // writes the arrays of order in that order, a random one every array of a
  // kind and some others, shuffled.
  task automatic pass(input string ctx, input int directed[$] = {});
    img_map_t maps_before[N_PAIRS];
    logic [IMG_W-1:0] image_before[N_ALL];
    result_t results_before[N_ALL];
    int unrep_before;
    int transient_before;
    int done_before;
    bit expect_unrep;
    int expect_transient;

    if (directed.size() != 0) begin
      order = directed;
    end else begin
      order.delete();
      for (int id = 0; id < N_ALL; id++) order.push_back(id);
      order.shuffle();
    end
    foreach (order[i]) begin
      if (directed.size() != 0) begin
        play(order[i]);
        if (order[i] >= SPARE_BASE) spare_good_model[order[i] - SPARE_BASE] = !is_need(kind[order[i]]);
      end else if (order[i] >= SPARE_BASE) begin
        if (kind[order[i]] != K_NONE || $urandom_range(0, 1) == 0) begin
          play(order[i]);
          spare_good_model[order[i] - SPARE_BASE] = !is_need(kind[order[i]]);
        end
      end else if (kind[order[i]] != K_NONE || $urandom_range(0, 9) == 0) begin
        play(order[i]);
      end
    end

    for (int p = 0; p < N_PAIRS; p++) begin
      maps_before[p] = img_map_t'(image[MAP_BASE + p]);
      if (spare_usable[p] != spare_good_model[p]) fail($sformatf("%s: spare_usable[%0d]", ctx, p));
    end
    foreach (image_before[id]) image_before[id] = image[id];
    foreach (results_before[id]) results_before[id] = results[id];
    unrep_before = in_use_unrep_pulses;
    transient_before = transient_pulses;
    done_before = done_pulses;

    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (done_pulses == done_before) @(negedge clk);
    repeat (2) @(negedge clk);

    // Expected outcome, pair by pair
    expect_unrep = 0;
    expect_transient = 0;
    for (int id = 128; id < SPARE_BASE; id++) if (is_need(kind[id])) expect_unrep = 1;
    for (int p = 0; p < N_PAIRS; p++) begin
      img_map_t m;
      img_map_t want_map;
      int best;
      int target;
      bit mapped;
      m = maps_before[p];
      want_map = m;
      best = -1;
      for (int id = 32 * p; id < 32 * p + 32; id++) begin
        if (!is_need(kind[id])) continue;
        if (m.map.valid && !m.bad && id == 32 * p + 16 * m.map.bank + m.map.way) continue;
        if (best < 0 || (is_hard(kind[id]) && !is_hard(kind[best]))) best = id;
      end
      for (int id = 32 * p; id < 32 * p + 32; id++) begin
        if (is_need(kind[id]) && id != best &&
            !(m.map.valid && !m.bad && id == 32 * p + 16 * m.map.bank + m.map.way)) begin
          expect_unrep = 1;
        end
      end
      target = -1;
      if (m.map.valid && !m.bad) begin
        target = 32 * p + 16 * m.map.bank + m.map.way;
        if (best >= 0) expect_unrep = 1;
      end else if (best >= 0 && !m.map.valid && !m.bad && spare_good_model[p]) begin
        target = best;
        want_map = '0;
        want_map.map.valid = 1'b1;
        want_map.map.bank = 1'((best % 32) / 16);
        want_map.map.way = 4'(best % 16);
        want_map.cand = is_hard(kind[best]);
        if (!is_hard(kind[best])) expect_transient++;
      end else if (best >= 0) begin
        expect_unrep = 1;
      end
      mapped = target >= 0;
      if (mapped && is_need(kind[SPARE_BASE + p])) expect_unrep = 1;

      if (image[MAP_BASE + p] != IMG_W'(want_map)) begin
        fail($sformatf("%s: map word %0d is %h, expected %h", ctx, p, image[MAP_BASE + p], want_map));
      end
      for (int id = 32 * p; id < 32 * p + 32; id++) begin
        img_entry_t want_img;
        result_t want_res;
        want_img = img_entry_t'(image_before[id]);
        want_res = results_before[id];
        if (id == target) begin
          for (int i = 0; i < NUM_SPARE_ROWS; i++) want_img.spare[i].cand = 1'b0;
          want_img.col.cand = 1'b0;
          want_res.replaced = 1'b1;
          want_res.spare = 2'(p);
          if (id == best && !(m.map.valid && !m.bad) && !is_hard(kind[id])) want_res.transient = 1'b1;
        end
        if (image[id] != IMG_W'(want_img)) fail($sformatf("%s: image entry %0d", ctx, id));
        if (results[id] != want_res) begin
          fail($sformatf("%s: result %0d is %h, expected %h", ctx, id, results[id], want_res));
        end
      end
      begin
        result_t want_spare;
        want_spare = results_before[SPARE_BASE + p];
        if (mapped) want_spare.in_use = 1'b1;
        if (results[SPARE_BASE + p] != want_spare) fail($sformatf("%s: result of spare %0d", ctx, p));
      end
    end
    if ((in_use_unrep_pulses - unrep_before) != int'(expect_unrep)) begin
      fail($sformatf("%s: %0d in-use-unrepairable pulses, expected %0d", ctx,
                     in_use_unrep_pulses - unrep_before, expect_unrep));
    end
    if (transient_pulses - transient_before != expect_transient) begin
      fail($sformatf("%s: %0d transient pulses, expected %0d", ctx, transient_pulses - transient_before,
                     expect_transient));
    end
    foreach (kind[id]) kind[id] = K_NONE;
    passes++;
  endtask

  // Image entries of data arrays with candidates, so the clearing shows
  task automatic fill_image();
    for (int id = 0; id < N_ALL; id++) begin
      img_entry_t e;
      e = '0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        e.spare[i].valid = $urandom_range(0, 1);
        e.spare[i].row = ROW_W'($urandom());
        e.spare[i].cand = $urandom_range(0, 1);
        e.spare[i].fused = !e.spare[i].cand && $urandom_range(0, 1);
      end
      e.col.valid = $urandom_range(0, 1);
      e.col.idx = BIT_IDX_W'($urandom());
      e.col.cand = $urandom_range(0, 1);
      image[id] = e;
      results[id] = '0;
    end
    for (int p = 0; p < N_PAIRS; p++) image[MAP_BASE + p] = '0;
  endtask

  task automatic set_map(input int p, input int id, input bit fused, input bit bad);
    img_map_t m;
    m = '0;
    m.map.valid = id >= 0;
    if (id >= 0) begin
      m.map.bank = 1'((id % 32) / 16);
      m.map.way = 4'(id % 16);
    end
    m.fused = fused;
    m.bad = bad;
    image[MAP_BASE + p] = m;
  endtask

  function automatic spare_map_t map_at(input int p);
    img_map_t m;
    m = img_map_t'(image[MAP_BASE + p]);
    return m.map;
  endfunction

  task automatic power_on();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    foreach (spare_good_model[p]) spare_good_model[p] = 0;
    @(negedge clk);
    if (spare_usable != '0) fail("spare_usable not cleared by reset");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    passes = 0;
    cycle = 0;
    rst_n = 1'b0;
    start = 1'b0;
    res_wr = '0;
    res_first_unrep = 1'b0;
    run_second = 1'b0;
    rerun_final = 1'b0;
    in_use_unrep_pulses = 0;
    transient_pulses = 0;
    done_pulses = 0;
    for (int id = 0; id < N_ALL; id++) kind[id] = K_NONE;
    fill_image();
    power_on();

    // Hard beats kept only though the kept-only array has the lower id
    // (pair 0), equal needs go to the lower id (pair 1), a spare whose own
    // kept result is unrepairable is not free (pair 2), and a spare never
    // tested since power-on is not free (pair 3)
    kind[5] = K_KEPT;
    kind[20] = K_HARD;
    kind[40] = K_HARD;
    kind[35] = K_HARD;
    kind[64] = K_KEPT;
    kind[178] = K_HARD;
    kind[100] = K_HARD;
    pass("hard, equal and not free", '{176, 177, 178, 5, 20, 40, 35, 64, 100});
    if (map_at(0).way != 4'd4) fail("pair 0 not mapped to id 20");
    if (map_at(1).way != 4'd3) fail("pair 1 not mapped to id 35");
    if (map_at(3).valid) fail("untested spare 3 mapped");

    // Existing maps stay: pair 0 keeps id 20 whatever it does now, and id 7
    // stays unrepairable. A kept-only need gets a free spare, flagged
    // transient (pair 2 after its spare tests good). An overflow alone
    // counts as hard (pair 3 beats a kept-only need).
    kind[20] = K_HARD;
    kind[7] = K_HARD;
    kind[70] = K_KEPT;
    kind[100] = K_KEPT;
    kind[110] = K_OVERFLOW;
    kind[179] = K_NONE;
    kind[178] = K_NONE;
    pass("existing map, kept only and overflow", '{20, 7, 70, 100, 110, 178, 179});
    if (map_at(3).way != 4'd14) fail("pair 3 not mapped to id 110");
    if (!results[70].transient || !results[70].replaced) fail("id 70 not replaced as transient");

    // Unrepairable in the first run only is no need; a bad spare is never
    // mapped; a mapped spare found unrepairable leaves its way unrepairable
    power_on();
    fill_image();
    set_map(1, -1, 1, 1);
    set_map(2, 85, 1, 0);
    kind[33] = K_FIRST;
    kind[50] = K_HARD;
    kind[177] = K_NONE;
    kind[176] = K_NONE;
    pass("first run only and bad spare", '{33, 50, 177, 176});
    kind[178] = K_HARD;
    pass("unrepairable spare in use", '{178});

    // A tag or snoop-filter array unrepairable is in use
    kind[140] = K_HARD;
    pass("tag array unrepairable", '{140});
    kind[170] = K_OVERFLOW;
    pass("snoop-filter array overflowed", '{170});

    // Random passes, with resets between some of them
    for (int n = 0; n < 300; n++) begin
      if ($urandom_range(0, 9) == 0) begin
        power_on();
        fill_image();
        for (int p = 0; p < N_PAIRS; p++) begin
          case ($urandom_range(0, 5))
            0: set_map(p, 32 * p + $urandom_range(0, 31), 1, 0);
            1: set_map(p, -1, 1, 1);
            default: ;
          endcase
        end
      end
      for (int k = 0; k < $urandom_range(0, 6); k++) begin
        kind[$urandom_range(0, N_ALL - 1)] = kind_e'($urandom_range(0, 4));
      end
      pass($sformatf("random pass %0d", n));
    end

    $display("%0d passes checked in %0d cycles", passes, cycle);
    if (passes < 300) fail("passes skipped");
    if (errors == 0) $display("PASS tb_cnm_spare_alloc");
    else $display("FAIL tb_cnm_spare_alloc: %0d errors", errors);
    $finish;
  end

endmodule
