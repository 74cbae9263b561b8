// Repair distribution unit test with a behavioural chain of every collar register and spare map
module tb_cnm_repair_dist;
  import cnm_pkg::*;
  import cnm_repair_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned MAX_GRANT_WAIT = NUM_PORTS + 1;

  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_STUCK0,
    FAULT_STUCK1,
    FAULT_INVERT
  } chain_fault_e;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  logic clear;
  logic clear_done;
  img_req_t req[NUM_PORTS];
  img_rsp_t rsp[NUM_PORTS];
  logic load;
  logic load_done;
  logic load_err;
  logic chain_shift;
  logic chain_si;
  logic chain_so;
  logic onl_hold;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL tb_cnm_repair_dist: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  cnm_repair_dist u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_clear        (clear),
    .o_clear_done   (clear_done),
    .i_fuse_img_req (req[0]),
    .o_fuse_img_rsp (rsp[0]),
    .i_ra_img_req   (req[1]),
    .o_ra_img_rsp   (rsp[1]),
    .i_reg_img_req  (req[2]),
    .o_reg_img_rsp  (rsp[2]),
    .i_onl_img_req  (req[3]),
    .o_onl_img_rsp  (rsp[3]),
    .i_prog_busy    (1'b0),
    .i_func_en      (1'b1),
    .o_onl_hold     (onl_hold),
    .i_load         (load),
    .o_load_done    (load_done),
    .o_load_err     (load_err),
    .o_chain_shift  (chain_shift),
    .o_chain_si     (chain_si),
    .i_chain_so     (chain_so)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // Shadow image and read checks, map words at 180 to 183
  logic [IMG_W-1:0] model[NUM_IMG_WORDS];
  logic [IMG_W-1:0] expect_data[NUM_PORTS][$];
  int unsigned expect_cycle[NUM_PORTS][$];
  int unsigned reads_checked;
  int unsigned max_wait;
  int unsigned wait_count[NUM_PORTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rsp[p].gnt && !req[p].valid) fail($sformatf("port %0d granted without a request", p));
        if (rsp[p].gnt && req[p].valid) begin
          if (req[p].write) begin
            model[req[p].id] <= req[p].wdata;
          end else begin
            expect_data[p].push_back(model[req[p].id]);
            expect_cycle[p].push_back(cycle + IMG_RD_LATENCY);
          end
        end
        if (rsp[p].rvalid) begin
          if (expect_data[p].size() == 0) begin
            fail($sformatf("port %0d read data without a read", p));
          end else begin
            logic [IMG_W-1:0] data;
            int unsigned due;
            data = expect_data[p].pop_front();
            due = expect_cycle[p].pop_front();
            reads_checked++;
            if (due != cycle) fail($sformatf("port %0d read data in cycle %0d, due %0d", p, cycle, due));
            if (rsp[p].rdata !== data) begin
              fail($sformatf("port %0d read %h, expected %h", p, rsp[p].rdata, data));
            end
          end
        end
        if (req[p].valid && !rsp[p].gnt) begin
          wait_count[p]++;
          if (wait_count[p] > max_wait) max_wait = wait_count[p];
        end else begin
          wait_count[p] = 0;
        end
      end
    end
  end

  // Port drivers
  task automatic port_access(input int unsigned p, input bit write, input int unsigned id,
                             input logic [IMG_W-1:0] entry);
    req[p].valid = 1'b1;
    req[p].write = write;
    req[p].id = ARRAY_ID_W'(id);
    req[p].wdata = entry;
    @(posedge clk);
    while (!rsp[p].gnt) @(posedge clk);
    @(negedge clk);
    req[p] = '0;
  endtask

  function automatic logic [IMG_W-1:0] random_entry(input int unsigned id);
    img_entry_t entry;
    img_map_t map_word;
    if (id >= IMG_MAP_BASE) begin
      map_word = '0;
      map_word.map = SPARE_MAP_W'($urandom);
      map_word.fused = $urandom % 2;
      map_word.cand = $urandom % 2;
      map_word.bad = ($urandom % 4) == 0;
      // Every image holds a valid map on a bad spare and one on a good spare
      if (id < IMG_MAP_BASE + 2) begin
        map_word.map.valid = 1'b1;
        map_word.bad = (id == IMG_MAP_BASE);
      end
      return map_word;
    end
    entry = img_entry_t'({$urandom, $urandom});
    entry.reserved = 1'b0;
    if (id >= TAG_ID_BASE && id < SPARE_ID_BASE) begin
      for (int sp = 0; sp < NUM_SPARE_ROWS; sp++) entry.spare[sp].row[ROW_W-1:SET_W] = '0;
      entry.col.idx = BIT_IDX_W'($urandom_range(0, (id >= SF_ID_BASE) ? SF_BITS : TAG_BITS));
    end else begin
      entry.col.idx = BIT_IDX_W'($urandom_range(0, DAT_BITS));
    end
    return entry;
  endfunction

  task automatic fill_image();
    for (int id = 0; id < NUM_IMG_WORDS; id++) begin
      port_access($urandom_range(0, NUM_PORTS - 1), 1'b1, id, random_entry(id));
    end
  endtask

  task automatic random_reads(input int unsigned p, input int unsigned count);
    repeat (count) begin
      port_access(p, 1'b0, $urandom_range(0, NUM_IMG_WORDS - 1), '0);
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
  endtask

  task automatic wait_idle();
    repeat (IMG_RD_LATENCY + 2) @(negedge clk);
  endtask

  // Behavioural chain, position 0 next to the distributor's si
  logic [CHAIN_LEN-1:0] chain;
  logic [CHAIN_LEN-1:0] chain_out;
  int unsigned collar_offset[NUM_ALL_ARRAYS];
  chain_fault_e fault_kind;
  int unsigned fault_pos;
  int unsigned shifts;

  always_comb begin
    chain_out = chain;
    case (fault_kind)
      FAULT_STUCK0: chain_out[fault_pos] = 1'b0;
      FAULT_STUCK1: chain_out[fault_pos] = 1'b1;
      FAULT_INVERT: chain_out[fault_pos] = ~chain[fault_pos];
      default: ;
    endcase
  end

  assign chain_so = chain_out[CHAIN_LEN-1];

  always @(posedge clk) begin
    if (chain_shift) begin
      chain <= {chain_out[CHAIN_LEN-2:0], chain_si};
      shifts <= shifts + 1;
    end
  end

  function automatic bit segment_end(input int unsigned id);
    if (id >= SPARE_ID_BASE) return 1'b1;
    if (id < TAG_ID_BASE) return (id % NUM_WAYS) == NUM_WAYS - 1;
    if (id < SF_ID_BASE) return ((id - TAG_ID_BASE) % TAGS_PER_BANK) == TAGS_PER_BANK - 1;
    return ((id - SF_ID_BASE) % SFS_PER_BANK) == SFS_PER_BANK - 1;
  endfunction

  task automatic map_chain();
    int unsigned pos;
    pos = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      collar_offset[id] = pos;
      pos += segment_bits(id);
      if (segment_end(id) && id != NUM_ALL_ARRAYS - 1) pos++;
    end
    if (pos != CHAIN_LEN) fail($sformatf("chain map covers %0d bits, CHAIN_LEN is %0d", pos, CHAIN_LEN));
  endtask

  // A spare array's segment is its data repair register with the map above
  function automatic int unsigned segment_bits(input int unsigned id);
    return (id >= SPARE_ID_BASE) ? SPARE_CHAIN_BITS : chain_bits(id);
  endfunction

  function automatic logic [SPARE_CHAIN_BITS-1:0] segment_value(input int unsigned id);
    logic [SPARE_CHAIN_BITS-1:0] value;
    img_map_t map_word;
    if (id < SPARE_ID_BASE) return SPARE_CHAIN_BITS'(collar_value(id, img_entry_t'(model[id])));
    value = SPARE_CHAIN_BITS'(collar_value(0, img_entry_t'(model[id])));
    map_word = img_map_t'(model[IMG_MAP_BASE+id-SPARE_ID_BASE]);
    for (int b = 0; b < WAY_W; b++) value[DAT_CHAIN_BITS+b] = map_word.map.way[b];
    value[DAT_CHAIN_BITS+WAY_W] = map_word.map.bank;
    value[DAT_CHAIN_BITS+WAY_W+1] = map_word.map.valid && !map_word.bad;
    return value;
  endfunction

  // Register R of a collar, R[0] being the bit nearest so
  function automatic logic [SPARE_CHAIN_BITS-1:0] collar_register(input int unsigned id);
    logic [SPARE_CHAIN_BITS-1:0] value;
    int unsigned width;
    width = segment_bits(id);
    value = '0;
    for (int k = 0; k < width; k++) value[k] = chain[collar_offset[id] + width - 1 - k];
    return value;
  endfunction

  task automatic chain_load(input bit expect_err, input string what);
    int unsigned start;
    int unsigned wrong;
    shifts = 0;
    @(negedge clk);
    load = 1'b1;
    start = cycle;
    @(negedge clk);
    load = 1'b0;
    fork
      begin
        while (!load_done) @(negedge clk);
      end
      begin
        // Reads on every port while the chain runs
        fork
          random_reads(0, 60);
          random_reads(1, 60);
          random_reads(2, 60);
        join
      end
    join
    if (shifts != 2 * CHAIN_LEN) fail($sformatf("%s: %0d shifts, expected %0d", what, shifts, 2 * CHAIN_LEN));
    if (load_err !== expect_err) fail($sformatf("%s: load error %b, expected %b", what, load_err, expect_err));
    $display("%s: %0d cycles, %0d shifts, error %b", what, cycle - start, shifts, load_err);
    if (fault_kind == FAULT_NONE) begin
      wrong = 0;
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
        logic [SPARE_CHAIN_BITS-1:0] expected;
        expected = segment_value(id);
        if (collar_register(id) !== expected) begin
          wrong++;
          if (wrong < 4) begin
            fail($sformatf("%s: collar %0d holds %h, expected %h", what, id, collar_register(id),
                           expected));
          end
        end
      end
      if (wrong != 0) fail($sformatf("%s: %0d collars wrong", what, wrong));
    end
    repeat (20) @(negedge clk);
    if (load_err !== expect_err) fail($sformatf("%s: load error did not hold", what));
  endtask

  task automatic do_clear();
    int unsigned start;
    @(negedge clk);
    clear = 1'b1;
    start = cycle;
    @(negedge clk);
    clear = 1'b0;
    while (!clear_done) @(negedge clk);
    if (cycle - start > NUM_IMG_WORDS + 4) fail($sformatf("clear took %0d cycles", cycle - start));
    foreach (model[id]) model[id] = '0;
  endtask

  task automatic check_image();
    for (int id = 0; id < NUM_IMG_WORDS; id++) port_access(2, 1'b0, id, '0);
    wait_idle();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    max_wait = 0;
    shifts = 0;
    fault_kind = FAULT_NONE;
    fault_pos = 0;
    chain = '0;
    rst_n = 1'b0;
    clear = 1'b0;
    load = 1'b0;
    foreach (req[p]) req[p] = '0;
    foreach (wait_count[p]) wait_count[p] = 0;
    map_chain();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Clear reads back as zero and loads an empty repair
    do_clear();
    check_image();
    chain = {CHAIN_LEN{1'b1}};
    chain_load(1'b0, "empty image");

    // Random image through all ports
    fill_image();
    check_image();
    chain_load(1'b0, "random image");

    // Broken chains
    for (int n = 0; n < 6; n++) begin
      fault_kind = chain_fault_e'(1 + n % 3);
      fault_pos = $urandom_range(0, CHAIN_LEN - 1);
      chain_load(1'b1, $sformatf("fault %s at %0d", fault_kind.name(), fault_pos));
    end
    fault_kind = FAULT_NONE;
    chain_load(1'b0, "repaired chain");

    // Reset in the middle of a load, then a read in the first cycle after it
    fill_image();
    @(negedge clk);
    load = 1'b1;
    @(negedge clk);
    load = 1'b0;
    repeat (3000) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (chain_shift) fail("chain still shifting in reset");
    foreach (expect_data[p]) begin
      expect_data[p].delete();
      expect_cycle[p].delete();
    end
    rst_n = 1'b1;
    port_access(1, 1'b0, 17, '0);
    wait_idle();
    chain_load(1'b0, "load after reset");

    // Write and read one entry per port back to back
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_access(p, 1'b1, p, random_entry(p));
      port_access(p, 1'b0, p, '0);
    end
    wait_idle();

    $display("repair dist: %0d reads checked, longest grant wait %0d cycles", reads_checked, max_wait);
    if (max_wait > MAX_GRANT_WAIT) fail("a port waited too long for a grant");
    if (reads_checked < 500) fail("too few reads checked");
    if (errors == 0) begin
      $display("PASS tb_cnm_repair_dist");
    end else begin
      $display("FAIL tb_cnm_repair_dist: %0d errors", errors);
    end
    $finish;
  end

endmodule
