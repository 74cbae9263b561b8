// Fuse controller unit test with the eFuse model and the real image RAM
module tb_cnm_fuse_ctrl;
  import cnm_pkg::*;
  import cnm_repair_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned READ_CYCLES = 3;
  localparam int unsigned PROG_CYCLES = 5;
  localparam int unsigned LOAD_TIMEOUT = 4_000;
  localparam int unsigned PROG_TIMEOUT = 200_000;
  localparam int unsigned RANDOM_SETS = 6;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  efuse_req_t efuse_req;
  efuse_rsp_t efuse_rsp;
  logic load;
  logic load_done;
  logic prog;
  logic prog_busy;
  logic prog_done;
  logic prog_err;
  logic full;
  logic [7:0] used;
  logic [7:0] bad;
  img_req_t fuse_img_req;
  img_rsp_t fuse_img_rsp;
  img_req_t tb_img_req;
  img_rsp_t tb_img_rsp;
  img_rsp_t ra_img_rsp;
  logic img_clear;
  logic img_clear_done;
  logic chain_shift;
  logic chain_si;
  logic chain_done;
  logic chain_err;
  img_req_t onl_img_req;
  img_rsp_t onl_img_rsp;
  logic func_en;
  logic img_hold;
  string case_name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL tb_cnm_fuse_ctrl: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  cnm_fuse_ctrl u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .o_efuse     (efuse_req),
    .i_efuse     (efuse_rsp),
    .i_load      (load),
    .o_load_done (load_done),
    .i_prog      (prog),
    .o_prog_busy (prog_busy),
    .o_prog_done (prog_done),
    .o_prog_err  (prog_err),
    .o_full      (full),
    .o_used      (used),
    .o_bad       (bad),
    .o_img_req   (fuse_img_req),
    .i_img_rsp   (fuse_img_rsp),
    .i_img_hold  (img_hold)
  );

  cnm_repair_dist u_dist (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_clear        (img_clear),
    .o_clear_done   (img_clear_done),
    .i_fuse_img_req (fuse_img_req),
    .o_fuse_img_rsp (fuse_img_rsp),
    .i_ra_img_req   ('0),
    .o_ra_img_rsp   (ra_img_rsp),
    .i_reg_img_req  (tb_img_req),
    .o_reg_img_rsp  (tb_img_rsp),
    .i_onl_img_req  (onl_img_req),
    .o_onl_img_rsp  (onl_img_rsp),
    .i_prog_busy    (prog_busy),
    .i_func_en      (func_en),
    .o_onl_hold     (img_hold),
    .i_load         (1'b0),
    .o_load_done    (chain_done),
    .o_load_err     (chain_err),
    .o_chain_shift  (chain_shift),
    .o_chain_si     (chain_si),
    .i_chain_so     (1'b0)
  );

  cnm_efuse_model #(
    .READ_CYCLES (READ_CYCLES),
    .PROG_CYCLES (PROG_CYCLES)
  ) u_efuse (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_req   (efuse_req),
    .o_rsp   (efuse_rsp)
  );

  // Pulse counters
  int unsigned err_pulses;
  int unsigned full_pulses;
  int unsigned done_pulses;

  always @(posedge clk) begin
    if (rst_n) begin
      if (prog_err) err_pulses <= err_pulses + 1;
      if (full) full_pulses <= full_pulses + 1;
      if (prog_done) done_pulses <= done_pulses + 1;
    end
  end

  // Cycles of the last fuse load
  int unsigned last_load_cycles;

  // Soft repair against programming
  localparam int unsigned REPAIR_ID = 60;
  localparam int unsigned REPAIR_WORK = 40;

  int unsigned onl_read_cycle;
  int unsigned onl_write_cycle;
  int unsigned prog_cycle;
  int unsigned first_busy_cycle;
  int unsigned first_fuse_img_cycle;
  int unsigned done_cycle;
  int unsigned idle_cycle;
  bit watch;

  // Test steps are static methods of a class, so that Verilator builds each
  // body once instead of inlining it at every call
  class fuse_tests;

    static task fail(input string what);
      errors++;
      $error("%s", what);
    endtask

    // Image access through the register port
    static task img_access(input bit write, input int unsigned id, input img_entry_t wdata,
                           output img_entry_t rdata);
      @(negedge clk);
      tb_img_req.valid = 1'b1;
      tb_img_req.write = write;
      tb_img_req.id = ARRAY_ID_W'(id);
      tb_img_req.wdata = wdata;
      @(posedge clk);
      while (!tb_img_rsp.gnt) @(posedge clk);
      @(negedge clk);
      tb_img_req = '0;
      rdata = '0;
      if (!write) begin
        while (!tb_img_rsp.rvalid) @(negedge clk);
        rdata = img_entry_t'(tb_img_rsp.rdata);
      end
    endtask

    static task write_entry(input int unsigned id, input img_entry_t entry);
      img_entry_t unused;
      img_access(1'b1, id, entry, unused);
    endtask

    static task read_image(output image_t image);
      for (int id = 0; id < NUM_IMG_WORDS; id++) img_access(1'b0, id, '0, image[id]);
    endtask

    static task snapshot(output logic [31:0] fuses[NUM_FUSE_RECORDS]);
      for (int slot = 0; slot < NUM_FUSE_RECORDS; slot++) fuses[slot] = u_efuse.peek(FUSE_ADDR_W'(slot));
    endtask

    // Power-on: image clear, then the fuse load
    static task power_on();
      int unsigned start;
      @(negedge clk);
      img_clear = 1'b1;
      @(negedge clk);
      img_clear = 1'b0;
      while (!img_clear_done) @(negedge clk);
      load = 1'b1;
      start = cycle;
      @(negedge clk);
      load = 1'b0;
      while (!load_done && cycle - start < LOAD_TIMEOUT) @(negedge clk);
      if (!load_done) fail("fuse load did not finish");
      last_load_cycles = cycle - start;
    endtask

    // The image, used and bad counts after a load must match the model of the eFuse contents
    static task check_load(input string what);
      logic [31:0] fuses[NUM_FUSE_RECORDS];
      image_t expected;
      image_t seen;
      int unsigned exp_used;
      int unsigned exp_bad;
      int unsigned wrong;
      snapshot(fuses);
      model_load(fuses, expected, exp_used, exp_bad);
      read_image(seen);
      if (used != exp_used) fail($sformatf("%s: used %0d, expected %0d", what, used, exp_used));
      if (bad != exp_bad) fail($sformatf("%s: bad %0d, expected %0d", what, bad, exp_bad));
      wrong = 0;
      for (int id = 0; id < NUM_IMG_WORDS; id++) begin
        if (seen[id] !== expected[id]) begin
          wrong++;
          if (wrong < 4) fail($sformatf("%s: image %0d is %h, expected %h", what, id, seen[id], expected[id]));
        end
      end
      if (wrong != 0) fail($sformatf("%s: %0d image entries wrong", what, wrong));
      $display("%s: used %0d, bad %0d, load %0d cycles", what, used, bad, last_load_cycles);
    endtask

    static task run_prog(input string what);
      int unsigned start;
      @(negedge clk);
      prog = 1'b1;
      start = cycle;
      @(negedge clk);
      prog = 1'b0;
      if (!prog_busy) fail($sformatf("%s: not busy after the command", what));
      while (!prog_done && cycle - start < PROG_TIMEOUT) @(negedge clk);
      if (!prog_done) fail($sformatf("%s: programming did not finish", what));
      @(negedge clk);
      if (prog_busy) fail($sformatf("%s: still busy after done", what));
    endtask

    static function int unsigned ones(input logic [31:0] word);
      return $countones(word);
    endfunction

    // Candidate builders
    static function img_entry_t row_candidate(input img_entry_t entry, input int unsigned sp,
                                              input int unsigned row);
      entry.spare[sp].valid = 1'b1;
      entry.spare[sp].row = ROW_W'(row);
      entry.spare[sp].fused = 1'b0;
      entry.spare[sp].cand = 1'b1;
      return entry;
    endfunction

    static function img_entry_t retire_candidate(input img_entry_t entry, input int unsigned sp);
      entry.retired[sp] = 1'b1;
      entry.spare[sp].valid = 1'b0;
      entry.spare[sp].cand = 1'b1;
      return entry;
    endfunction

    static function img_entry_t col_candidate(input img_entry_t entry, input int unsigned idx);
      entry.col.valid = 1'b1;
      entry.col.idx = BIT_IDX_W'(idx);
      entry.col.fused = 1'b0;
      entry.col.cand = 1'b1;
      return entry;
    endfunction

    static function img_entry_t mark_programmed(input img_entry_t entry, input int unsigned elem);
      img_map_t word;
      if (elem == ELEM_MAP) begin
        word = img_map_t'(entry);
        word.fused = 1'b1;
        word.cand = 1'b0;
        return img_entry_t'(word);
      end
      if (elem >= ELEM_SPIO) begin
        entry.col.fused = 1'b1;
        entry.col.cand = 1'b0;
      end else begin
        entry.spare[elem % NUM_SPARE_ROWS].fused = 1'b1;
        entry.spare[elem % NUM_SPARE_ROWS].cand = 1'b0;
      end
      return entry;
    endfunction

    // Programs the candidates of the current image and checks records, counts and the image
    static task program_and_check(input string what, input int unsigned fail_expected);
      image_t prior;
      image_t updated;
      image_t expected;
      logic [31:0] records[$];
      int unsigned ids[$];
      int unsigned elems[$];
      int unsigned used_before;
      int unsigned bad_before;
      int unsigned prog_before;
      int unsigned err_before;
      int unsigned prog_expected;
      read_image(prior);
      model_candidates(prior, records, ids, elems);
      used_before = used;
      bad_before = bad;
      prog_before = u_efuse.prog_count;
      err_before = err_pulses;
      run_prog(what);
      if (err_pulses - err_before != fail_expected) begin
        fail($sformatf("%s: %0d verify failures, expected %0d", what, err_pulses - err_before, fail_expected));
      end
      if (fail_expected == 0) begin
        prog_expected = 0;
        for (int n = 0; n < records.size(); n++) begin
          logic [31:0] word;
          word = u_efuse.peek(FUSE_ADDR_W'(used_before + n));
          prog_expected += ones(records[n]);
          if (word !== records[n]) begin
            fail($sformatf("%s: slot %0d holds %h, expected %h", what, used_before + n, word, records[n]));
          end
          if (word[7:0] != sw_crc(word)) fail($sformatf("%s: slot %0d CRC wrong", what, used_before + n));
        end
        if (used != used_before + records.size()) begin
          fail($sformatf("%s: used %0d, expected %0d", what, used, used_before + records.size()));
        end
        if (bad != bad_before) fail($sformatf("%s: bad changed to %0d", what, bad));
        if (u_efuse.prog_count - prog_before != prog_expected) begin
          fail($sformatf("%s: %0d bits programmed, expected %0d", what, u_efuse.prog_count - prog_before,
                         prog_expected));
        end
        expected = prior;
        foreach (ids[n]) expected[ids[n]] = mark_programmed(expected[ids[n]], elems[n]);
        read_image(updated);
        foreach (updated[id]) begin
          if (updated[id] !== expected[id]) fail($sformatf("%s: image %0d is %h after programming, expected %h",
                                                       what, id, updated[id], expected[id]));
        end
      end
      $display("%s: %0d records programmed, used %0d", what, records.size(), used);
    endtask

    // Record sets
    static function logic [31:0] random_good_record();
      int unsigned id;
      int unsigned kind;
      int unsigned pair;
      id = $urandom_range(0, 15) * 11 % NUM_ARRAYS;
      if ($urandom_range(0, 7) == 0) id = SPARE_ID_BASE + $urandom_range(0, NUM_SPARE_ARRAYS - 1);
      kind = $urandom_range(0, 11);
      pair = $urandom_range(0, NUM_SPARE_ARRAYS - 1);
      if (kind == 10) begin
        return make_record(FREC_MAP, pair * WAYS_PER_PAIR + $urandom_range(0, WAYS_PER_PAIR - 1), pair, 0, 1);
      end else if (kind == 11) begin
        return make_record(FREC_MAP, 0, pair, MAP_BAD_ADDR, 1);
      end else if (kind < 6) begin
        return make_record(FREC_ROW, id, $urandom_range(0, 3),
                           is_narrow(id) ? $urandom_range(0, 7) * 16 : $urandom_range(0, 7) * 64, 1);
      end else if (kind < 8) begin
        return make_record(FREC_COL, id, 0, $urandom_range(0, DAT_BITS), 1);
      end else if (kind < 9) begin
        return make_record(FREC_RETIRE, id, $urandom_range(0, 3), 0, 1);
      end
      return make_record(FREC_RETIRE, id, 0, 256, 1);
    endfunction

    static task load_random_set(input int unsigned round);
      int unsigned count;
      u_efuse.erase_all();
      count = $urandom_range(1, NUM_FUSE_RECORDS);
      for (int slot = 0; slot < count; slot++) begin
        int unsigned pick;
        logic [31:0] word;
        pick = $urandom_range(0, 99);
        word = random_good_record();
        if (pick < 60) ;
        else if (pick < 70) word[31] = 1'b0;
        else if (pick < 80) word[0] = ~word[0];
        else if (pick < 95) word = '0;
        else word = $urandom;
        u_efuse.preset(FUSE_ADDR_W'(slot), word);
      end
      power_on();
      check_load($sformatf("random set %0d", round));
    endtask

    static task load_directed_set();
      logic [31:0] bad_crc;
      image_t seen;
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_ROW, 3, 0, 100, 1));
      u_efuse.preset(1, make_record(FREC_COL, 3, 0, 77, 1));
      u_efuse.preset(3, make_record(FREC_ROW, 3, 0, 200, 1));
      u_efuse.preset(4, make_record(FREC_ROW, 140, 2, 55, 1));
      u_efuse.preset(5, make_record(FREC_ROW, 5, 1, 9, 0));
      bad_crc = make_record(FREC_ROW, 6, 0, 10, 1);
      bad_crc[3] = ~bad_crc[3];
      u_efuse.preset(6, bad_crc);
      u_efuse.preset(8, make_record(FREC_ROW, 21, 0, 300, 1));
      u_efuse.preset(9, make_record(FREC_RETIRE, 21, 0, 0, 1));
      u_efuse.preset(10, make_record(FREC_ROW, 21, 1, 300, 1));
      u_efuse.preset(11, make_record(FREC_ROW, 30, 0, 40, 1));
      u_efuse.preset(12, make_record(FREC_ROW, 30, 2, 40, 1));
      u_efuse.preset(13, make_record(FREC_RETIRE, 170, 0, 256, 1));
      u_efuse.preset(14, make_record(FREC_MAP, 44, 0, 1, 1));
      u_efuse.preset(15, make_record(FREC_ROW, 200, 0, 1, 1));
      u_efuse.preset(16, make_record(FREC_COL, 170, 0, 12, 1));
      u_efuse.preset(17, make_record(FREC_ROW, 141, 1, 300, 1));
      u_efuse.preset(20, make_record(FREC_ROW, 127, 3, 511, 1));
      power_on();
      check_load("directed set");

      // The same outcome spelled out
      read_image(seen);
      if (used != 21 || bad != 4) fail($sformatf("directed set: used %0d bad %0d, expected 21 and 4", used, bad));
      if (!(seen[3].spare[0].valid && seen[3].spare[0].row == 200 && seen[3].spare[0].fused)) begin
        fail("directed set: the later record for spare 0 of array 3 did not win");
      end
      if (!(seen[3].col.valid && seen[3].col.idx == 77)) fail("directed set: column of array 3 missing");
      if (seen[5] != '0 || seen[6] != '0 || seen[44] != '0) fail("directed set: a bad record was applied");
      if (!(seen[21].retired[0] && !seen[21].spare[0].valid && seen[21].spare[1].valid &&
            seen[21].spare[1].row == 300)) begin
        fail("directed set: retire and remap of array 21 wrong");
      end
      if (!(seen[30].spare[2].valid && !seen[30].spare[0].valid)) begin
        fail("directed set: older entry for row 40 of array 30 not cleared");
      end
      if (!(seen[170].spio_retired && seen[170].col.valid && seen[170].col.idx == 12)) begin
        fail("directed set: array 170 wrong");
      end
      if (!(seen[127].spare[3].valid && seen[127].spare[3].row == 511)) fail("directed set: array 127 wrong");
      if (!(seen[141].spare[1].valid && seen[141].spare[1].row == 44)) fail("directed set: tag row not cut to 7 bits");
    endtask

    // Array-map records and records of the spare arrays
    static task load_map_set();
      logic [31:0] word;
      image_t seen;
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_MAP, 37, 1, 0, 1));
      u_efuse.preset(1, make_record(FREC_MAP, 60, 1, 0, 1));
      u_efuse.preset(2, make_record(FREC_MAP, 0, 2, MAP_BAD_ADDR, 1));
      u_efuse.preset(3, make_record(FREC_MAP, 70, 2, 0, 1));
      u_efuse.preset(4, make_record(FREC_MAP, 100, 3, 0, 1));
      u_efuse.preset(5, make_record(FREC_MAP, 0, 3, MAP_BAD_ADDR, 1));
      u_efuse.preset(6, make_record(FREC_MAP, 40, 0, 0, 1));
      u_efuse.preset(7, make_record(FREC_MAP, 5, 0, 5, 1));
      u_efuse.preset(8, make_record(FREC_MAP, 3, 0, MAP_BAD_ADDR, 1));
      u_efuse.preset(9, make_record(FREC_MAP, 130, 0, 0, 1));
      u_efuse.preset(10, make_record(FREC_ROW, 177, 2, 300, 1));
      u_efuse.preset(11, make_record(FREC_COL, 179, 0, 100, 1));
      u_efuse.preset(12, make_record(FREC_RETIRE, 176, 1, 0, 1));
      u_efuse.preset(13, make_record(FREC_ROW, 180, 0, 1, 1));
      u_efuse.preset(14, make_record(FREC_MAP, 0, 0, 0, 1));
      u_efuse.preset(15, make_record(FREC_MAP, 20, 0, 0, 0));
      word = make_record(FREC_MAP, 21, 0, 0, 1);
      word[5] = ~word[5];
      u_efuse.preset(16, word);
      u_efuse.preset(17, make_record(FREC_MAP, 0, 1, MAP_BAD_ADDR + 1, 1));
      power_on();
      check_load("map set");

      // The same outcome spelled out
      read_image(seen);
      if (used != 18 || bad != 8) fail($sformatf("map set: used %0d bad %0d, expected 18 and 8", used, bad));
      if (seen[IMG_MAP_BASE + 0] !== map_word(1, 0, 1, 0, 0)) fail("map set: spare 0 not mapped to array 0");
      if (seen[IMG_MAP_BASE + 1] !== map_word(1, 0, 1, 0, 60)) fail("map set: the later map of spare 1 did not win");
      if (seen[IMG_MAP_BASE + 2] !== map_word(1, 0, 1, 0, 70)) fail("map set: map after a bad mark did not map");
      if (seen[IMG_MAP_BASE + 3] !== map_word(0, 1, 1, 0, 0)) fail("map set: bad mark did not clear the map");
      if (!(seen[177].spare[2].valid && seen[177].spare[2].row == 300)) fail("map set: row of spare array 177 wrong");
      if (!(seen[179].col.valid && seen[179].col.idx == 100)) fail("map set: column of spare array 179 wrong");
      if (!seen[176].retired[1]) fail("map set: retire of spare array 176 missing");
    endtask

    // Candidate map words are programmed after every array, spare 0 first,
    // and marked fused. A cand word that is neither valid nor bad gets no
    // record. A bad mark and a later map of the same spare both reach the
    // fuses, and the map wins at the next power-on.
    static task program_map_words();
      image_t seen;
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_MAP, 33, 1, 0, 1));
      power_on();
      check_load("map words, preset");
      write_entry(IMG_MAP_BASE + 3, map_word(1, 0, 0, 1, 126));
      write_entry(IMG_MAP_BASE + 0, map_word(0, 1, 0, 1, 0));
      write_entry(IMG_MAP_BASE + 2, map_word(0, 0, 0, 1, 77));
      write_entry(178, row_candidate('0, 3, 500));
      write_entry(12, col_candidate('0, 7));
      program_and_check("map words", 0);
      if (u_efuse.peek(3) !== make_record(FREC_MAP, 0, 0, MAP_BAD_ADDR, 1) ||
          u_efuse.peek(4) !== make_record(FREC_MAP, 126, 3, 0, 1) || u_efuse.peek(5) !== '0) begin
        fail("map words: map records not last, spare 0 first");
      end
      power_on();
      check_load("map words, reload");
      read_image(seen);
      if (seen[IMG_MAP_BASE + 1] !== map_word(1, 0, 1, 0, 33)) fail("map words: fused map of spare 1 lost");
      program_and_check("map words, nothing left", 0);
      if (used != 5) fail($sformatf("map words: %0d slots used after a second programming", used));

      // Map after bad, through programming
      write_entry(IMG_MAP_BASE + 0, map_word(1, 0, 0, 1, 9));
      program_and_check("map after bad", 0);
      power_on();
      check_load("map after bad, reload");
      read_image(seen);
      if (seen[IMG_MAP_BASE + 0] !== map_word(1, 0, 1, 0, 9)) fail("map after bad: spare 0 not mapped again");
    endtask

    // Candidates spread over the image, some of them decoys that must not be programmed
    static task write_candidates(input int unsigned count);
      for (int n = 0; n < count; n++) begin
        int unsigned id;
        img_entry_t entry;
        img_entry_t unused;
        id = $urandom_range(0, NUM_ALL_ARRAYS - 1);
        img_access(1'b0, id, '0, entry);
        case ($urandom_range(0, 5))
          0, 1: entry = row_candidate(entry, $urandom_range(0, 3), $urandom_range(0, 127));
          2: entry = retire_candidate(entry, $urandom_range(0, 3));
          3: entry = col_candidate(entry, $urandom_range(0, 104));
          4: begin
            entry.spio_retired = 1'b1;
            entry.col.cand = 1'b1;
          end
          default: begin
            entry = row_candidate(entry, $urandom_range(0, 3), $urandom_range(0, 127));
            entry.spare[1].valid = 1'b1;
            entry.spare[1].fused = 1'b1;
            entry.spare[1].cand = 1'b1;
          end
        endcase
        img_access(1'b1, id, entry, unused);
      end

      // Map words in any state of their four flags
      for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
        if ($urandom_range(0, 1) == 0) continue;
        write_entry(IMG_MAP_BASE + p, map_word($urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 1),
                                               $urandom_range(0, 1),
                                               p * WAYS_PER_PAIR + $urandom_range(0, WAYS_PER_PAIR - 1)));
      end
    endtask

    static task program_round_trip();
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_ROW, 10, 0, 5, 1));
      u_efuse.preset(1, make_record(FREC_ROW, 11, 1, 6, 0));
      u_efuse.preset(2, make_record(FREC_COL, 12, 0, 7, 1));
      power_on();
      check_load("preset records");
      write_candidates(14);
      program_and_check("program candidates", 0);
      power_on();
      check_load("reload after programming");
      program_and_check("program again, nothing left", 0);
    endtask

    // A fused row moves to another spare when its spare goes bad: the retire
    // and the new row map are programmed, and after the next power-on exactly
    // one valid entry holds the row
    static task moved_row(input int unsigned old_spare, input int unsigned new_spare);
      img_entry_t entry;
      image_t seen;
      int unsigned hits;
      string what;
      what = $sformatf("row 300 from spare %0d to %0d", old_spare, new_spare);
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_ROW, 21, old_spare, 300, 1));
      power_on();
      check_load(what);
      img_access(1'b0, 21, '0, entry);
      entry.retired[old_spare] = 1'b1;
      entry.spare[old_spare].valid = 1'b0;
      entry.spare[old_spare].cand = 1'b1;
      entry = row_candidate(entry, new_spare, 300);
      write_entry(21, entry);
      program_and_check(what, 0);
      power_on();
      check_load({what, ", reload"});
      read_image(seen);
      hits = 0;
      for (int sp = 0; sp < NUM_SPARE_ROWS; sp++) begin
        if (seen[21].spare[sp].valid && !seen[21].retired[sp] && seen[21].spare[sp].row == 300) hits++;
      end
      if (hits != 1 || !seen[21].spare[new_spare].valid || !seen[21].retired[old_spare]) begin
        fail($sformatf("%s: %0d valid entries for the row after reload", what, hits));
      end
    endtask

    // Spare row 3 of array 40 fails at bit 11 alone in both runs of a screen,
    // so it is retired except in column 11 (row field 0x08B), and spare row 2
    // of array 41 is retired whole. Later column 11 of array 40 is fused and
    // row 77 goes on spare 3, whose map ends the retire at the next power-on.
    static task retire_with_column();
      image_t seen;
      img_entry_t entry;
      int unsigned used_before;
      string what;
      what = "retire with a column";
      u_efuse.erase_all();
      power_on();
      entry = retire_candidate('0, 3);
      entry.spare[3].row = ROW_W'(9'h08B);
      write_entry(40, entry);
      write_entry(41, retire_candidate('0, 2));
      used_before = used;
      program_and_check(what, 0);
      if (u_efuse.peek(FUSE_ADDR_W'(used_before)) != make_record(FREC_RETIRE, 40, 3, 9'h08B, 1))
        fail($sformatf("%s: record %h", what, u_efuse.peek(FUSE_ADDR_W'(used_before))));
      if (u_efuse.peek(FUSE_ADDR_W'(used_before + 1)) != make_record(FREC_RETIRE, 41, 2, 0, 1))
        fail($sformatf("%s: whole retire record %h", what, u_efuse.peek(FUSE_ADDR_W'(used_before + 1))));

      power_on();
      check_load({what, ", reload"});
      read_image(seen);
      if (!seen[40].retired[3] || seen[40].spare[3].valid || seen[40].spare[3].row != 9'h08B ||
          seen[40].spare[3].cand)
        fail($sformatf("%s: entry 40 after the load %h", what, seen[40]));
      if (!seen[41].retired[2] || seen[41].spare[2] != '0)
        fail($sformatf("%s: entry 41 after the load %h", what, seen[41]));

      // Column 11 fused, then row 77 on spare 3 under it
      used_before = used;
      u_efuse.preset(FUSE_ADDR_W'(used_before), make_record(FREC_COL, 40, 0, 11, 1));
      power_on();
      check_load({what, ", column fused"});
      img_access(1'b0, 40, '0, entry);
      entry.retired[3] = 1'b0;
      entry = row_candidate(entry, 3, 77);
      write_entry(40, entry);
      program_and_check({what, ", row on the spare"}, 0);
      power_on();
      check_load({what, ", row map after the retire"});
      read_image(seen);
      if (seen[40].retired[3] || !seen[40].spare[3].valid || seen[40].spare[3].row != 77 ||
          !seen[40].spare[3].fused || !seen[40].col.valid || seen[40].col.idx != 11)
        fail($sformatf("%s: entry 40 with row 77 on spare 3 %h", what, seen[40]));
    endtask

    // Row 7 of array 51 moves from fused spare 1 to spare 2, and spare 0 holds
    // row 3. A reset after the first of the two new records is sealed must
    // leave row 7 on a good spare at the next power-on, never on its main row.
    static task reset_between_records();
      img_entry_t entry;
      image_t seen;
      int unsigned start;
      int unsigned hits;
      string what;
      what = "reset between row map and retire";
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_ROW, 51, 0, 3, 1));
      u_efuse.preset(1, make_record(FREC_ROW, 51, 1, 7, 1));
      power_on();
      check_load(what);
      img_access(1'b0, 51, '0, entry);
      entry = retire_candidate(entry, 1);
      entry.spare[1].valid = 1'b1;
      entry = row_candidate(entry, 2, 7);
      write_entry(51, entry);

      @(negedge clk);
      prog = 1'b1;
      @(negedge clk);
      prog = 1'b0;
      start = cycle;
      while (!u_efuse.peek(2)[31] && cycle - start < PROG_TIMEOUT) @(negedge clk);
      if (!u_efuse.peek(2)[31]) fail($sformatf("%s: first record never sealed", what));
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      if (u_efuse.peek(3) != '0) fail($sformatf("%s: second record started before the reset", what));

      power_on();
      check_load({what, ", reload"});
      read_image(seen);
      hits = 0;
      for (int sp = 0; sp < NUM_SPARE_ROWS; sp++) begin
        if (seen[51].spare[sp].valid && !seen[51].retired[sp] && seen[51].spare[sp].row == 7) hits++;
      end
      if (hits != 1 || seen[51].spare[1].valid) begin
        fail($sformatf("%s: row 7 has %0d valid entries, spare 1 valid %0b", what, hits,
                       seen[51].spare[1].valid));
      end

      // The retire is still owed and the next programming writes it
      write_entry(51, retire_candidate(seen[51], 1));
      program_and_check({what, ", program again"}, 0);
      power_on();
      check_load({what, ", second reload"});
      read_image(seen);
      if (!seen[51].retired[1] || !seen[51].spare[2].valid || seen[51].spare[2].row != 7 ||
          !seen[51].spare[0].valid || seen[51].spare[0].row != 3) begin
        fail($sformatf("%s: image %h after the second reload", what, seen[51]));
      end
    endtask

    // Read-back failures: one retry on the next slot, then the record is skipped
    static task verify_failures();
      img_entry_t entry;
      logic [31:0] record;
      image_t seen;
      int unsigned bit_index;
      u_efuse.erase_all();
      power_on();
      write_entry(9, row_candidate('0, 2, 77));
      write_entry(15, col_candidate('0, 33));
      record = make_record(FREC_ROW, 9, 2, 77, 1);
      bit_index = 0;
      while (!record[bit_index]) bit_index++;
      u_efuse.set_stuck_low_bit(0, FUSE_BIT_W'(bit_index));
      program_and_check("one verify failure", 1);
      if (used != 3 || bad != 1) fail($sformatf("one verify failure: used %0d bad %0d, expected 3 and 1", used, bad));
      if (u_efuse.peek(1) !== record) fail("one verify failure: retry record wrong");
      if (u_efuse.peek(0)[31]) fail("one verify failure: failed record was sealed");
      power_on();
      check_load("reload after one verify failure");

      // Both slots fail for array 20, array 21 follows
      write_entry(20, row_candidate('0, 0, 12));
      write_entry(21, col_candidate('0, 3));
      u_efuse.set_stuck_low_bit(3, 5'd31);
      u_efuse.set_stuck_low_bit(4, 5'd31);
      program_and_check("two verify failures", 2);
      if (used != 6 || bad != 3) fail($sformatf("two verify failures: used %0d bad %0d, expected 6 and 3", used, bad));
      if (u_efuse.peek(5) !== make_record(FREC_COL, 21, 0, 3, 1)) fail("two verify failures: next record wrong");
      img_access(1'b0, 20, '0, entry);
      if (!entry.spare[0].cand || entry.spare[0].fused) fail("two verify failures: skipped record marked fused");
      power_on();
      check_load("reload after two verify failures");
      read_image(seen);
      if (seen[20] != '0) fail("two verify failures: unsealed record applied");
    endtask

    static task fuse_full();
      int unsigned full_before;
      u_efuse.erase_all();
      for (int slot = 0; slot < NUM_FUSE_RECORDS - 2; slot++) begin
        u_efuse.preset(FUSE_ADDR_W'(slot), make_record(FREC_ROW, slot, slot % 4, slot, 1));
      end
      power_on();
      check_load("nearly full");
      write_entry(150, row_candidate('0, 0, 1));
      write_entry(151, row_candidate('0, 0, 2));
      write_entry(152, row_candidate('0, 0, 3));
      full_before = full_pulses;
      run_prog("full");
      if (full_pulses != full_before + 1) fail("full: no full indication");
      if (used != NUM_FUSE_RECORDS) fail($sformatf("full: used %0d", used));
      if (u_efuse.peek(127) !== make_record(FREC_ROW, 151, 0, 2, 1)) fail("full: last slot wrong");
      power_on();
      check_load("reload when full");
    endtask

    // A reset while one record is programmed leaves at most that record
    // unsealed, and the next programming appends after it. With map set the
    // record is an array-map record: spare 1 to array 45 (bank 2, way 13),
    // and spare 3 is to be marked bad after it.
    static task reset_during_programming(input bit map);
      logic [31:0] first_record;
      int unsigned steps;
      int unsigned cases;
      first_record = map ? make_record(FREC_MAP, 45, 1, 0, 1) : make_record(FREC_ROW, 40, 1, 123, 1);
      // data and CRC bits, the data read-back, the seal, the seal read-back,
      // then once more after the read-back while the image is updated
      steps = ones(first_record) - 1 + 3 + 1;
      cases = 0;
      for (int abort = 0; abort < 2; abort++) begin
        for (int step = 0; step <= steps; step++) begin
          int unsigned ops_before;
          int unsigned start;
          image_t seen;
          logic [31:0] partial;
          img_entry_t entry;
          img_map_t word;
          string what;
          what = $sformatf("reset at step %0d, abort %0d%s", step, abort, map ? ", map record" : "");
          u_efuse.erase_all();
          u_efuse.set_abort_on_reset(abort[0]);
          u_efuse.preset(0, make_record(FREC_COL, 2, 0, 9, 1));
          u_efuse.preset(1, make_record(FREC_ROW, 3, 0, 8, 1));
          u_efuse.preset(2, make_record(FREC_ROW, 4, 3, 7, 0));
          power_on();
          if (map) begin
            write_entry(IMG_MAP_BASE + 1, map_word(1, 0, 0, 1, 45));
            write_entry(IMG_MAP_BASE + 3, map_word(0, 1, 0, 1, 0));
          end else begin
            write_entry(40, row_candidate('0, 1, 123));
            write_entry(41, col_candidate('0, 5));
          end
          ops_before = u_efuse.prog_count + u_efuse.read_count;

          @(negedge clk);
          prog = 1'b1;
          @(negedge clk);
          prog = 1'b0;
          start = cycle;
          if (step == 0) begin
            repeat (20) @(negedge clk);
          end else if (step < steps) begin
            while (u_efuse.prog_count + u_efuse.read_count - ops_before < step && cycle - start < 5000) begin
              @(negedge clk);
            end
            @(negedge clk);
            if (!efuse_rsp.busy) fail($sformatf("%s: operation not in flight", what));
          end else begin
            while (u_efuse.prog_count + u_efuse.read_count - ops_before < step - 1 || efuse_rsp.busy) begin
              @(negedge clk);
            end
            @(negedge clk);
          end
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;

          power_on();
          check_load(what);
          partial = u_efuse.peek(3);
          if (partial == '0) begin
            if (used != 3 || bad != 1) fail($sformatf("%s: blank slot 3 but used %0d bad %0d", what, used, bad));
          end else if (partial == first_record) begin
            if (used != 4 || bad != 1) fail($sformatf("%s: sealed slot 3 but used %0d bad %0d", what, used, bad));
          end else begin
            if (partial[31]) fail($sformatf("%s: partial record %h sealed", what, partial));
            if ((partial & ~first_record) != '0) fail($sformatf("%s: slot 3 has foreign bits", what));
            if (used != 4 || bad != 2) fail($sformatf("%s: partial slot 3 but used %0d bad %0d", what, used, bad));
          end

          // Candidates back into the image after the power-on, then program again
          read_image(seen);
          if (map) begin
            word = img_map_t'(seen[IMG_MAP_BASE + 1]);
            if (!word.fused) write_entry(IMG_MAP_BASE + 1, map_word(1, 0, 0, 1, 45));
            write_entry(IMG_MAP_BASE + 3, map_word(0, 1, 0, 1, 0));
          end else begin
            if (!(seen[40].spare[1].valid && seen[40].spare[1].fused)) begin
              write_entry(40, row_candidate(seen[40], 1, 123));
            end
            write_entry(41, col_candidate(seen[41], 5));
          end
          program_and_check({what, ", program again"}, 0);
          power_on();
          check_load({what, ", reload"});
          read_image(seen);
          if (map) begin
            if (seen[IMG_MAP_BASE + 1] !== map_word(1, 0, 1, 0, 45)) fail($sformatf("%s: spare 1 not mapped", what));
            if (seen[IMG_MAP_BASE + 3] !== map_word(0, 1, 1, 0, 0)) fail($sformatf("%s: spare 3 not bad", what));
          end else begin
            entry = seen[40];
            if (!(entry.spare[1].valid && entry.spare[1].row == 123)) fail($sformatf("%s: array 40 not repaired", what));
            entry = seen[41];
            if (!(entry.col.valid && entry.col.idx == 5)) fail($sformatf("%s: array 41 not repaired", what));
          end
          cases++;
        end
      end
      u_efuse.set_abort_on_reset(1'b0);
      $display("reset during programming%s: %0d cases", map ? " of a map record" : "", cases);
    endtask

    // Reset in the middle of a load, a new load in the first cycle after it,
    // and a program command that waits for the load
    static task reset_during_load();
      int unsigned start;
      int unsigned done_before;
      u_efuse.erase_all();
      for (int slot = 0; slot < 40; slot++) u_efuse.preset(FUSE_ADDR_W'(slot), random_good_record());
      u_efuse.preset(40, make_record(FREC_ROW, 50, 0, 1, 0));
      power_on();
      check_load("load before reset");
      @(negedge clk);
      load = 1'b1;
      @(negedge clk);
      load = 1'b0;
      repeat (300) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      if (prog_busy || efuse_req.req) fail("reset during load: outputs active in reset");
      rst_n = 1'b1;
      load = 1'b1;
      start = cycle;
      @(negedge clk);
      load = 1'b0;
      while (!load_done && cycle - start < LOAD_TIMEOUT) @(negedge clk);
      if (!load_done) fail("reset during load: load in the first cycle after reset did not finish");
      if (used != 41 || bad != 1) fail($sformatf("reset during load: used %0d bad %0d, expected 41 and 1", used, bad));

      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      prog = 1'b1;
      @(negedge clk);
      prog = 1'b0;
      done_before = done_pulses;
      if (!prog_busy) fail("program before load: not busy");
      power_on();
      if (done_pulses != done_before || !prog_busy) fail("program before load: finished before the load");
      start = cycle;
      while (!prog_done && cycle - start < PROG_TIMEOUT) @(negedge clk);
      @(negedge clk);
      if (done_pulses != done_before + 1) fail("program before load: no done after the load");
      if (prog_busy) fail("program before load: still busy");
      check_load("program before load");
    endtask

    static function img_entry_t repaired(input img_entry_t entry);
      entry = row_candidate(entry, 1, 33);
      entry = retire_candidate(entry, 2);
      return entry;
    endfunction

    // The repair: read granted, work, then write the new entry (or the entry
    // as read, for a repair that ends by a lock timeout)
    static task soft_repair(input bit change);
      img_entry_t entry;
      onl_img_req = '{valid: 1'b1, write: 1'b0, id: ARRAY_ID_W'(REPAIR_ID), wdata: '0};
      #1;
      while (!onl_img_rsp.gnt) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      onl_img_req = '0;
      while (!onl_img_rsp.rvalid) @(negedge clk);
      entry = img_entry_t'(onl_img_rsp.rdata);
      repeat (REPAIR_WORK) @(negedge clk);
      if (change) entry = repaired(entry);
      onl_img_req = '{valid: 1'b1, write: 1'b1, id: ARRAY_ID_W'(REPAIR_ID), wdata: entry};
      #1;
      while (!onl_img_rsp.gnt) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      onl_img_req = '0;
    endtask

    // Records appended since used_before must be exactly those the model
    // gives for the image programming started from
    static task check_records(input string what, input image_t start, input int unsigned used_before,
                              output image_t expected);
      logic [31:0] records[$];
      int unsigned ids[$];
      int unsigned elems[$];
      model_candidates(start, records, ids, elems);
      for (int n = 0; n < records.size(); n++) begin
        logic [31:0] word;
        word = u_efuse.peek(FUSE_ADDR_W'(used_before + n));
        if (word !== records[n]) fail($sformatf("%s: slot %0d holds %h, expected %h", what, used_before + n, word,
                                                records[n]));
      end
      if (u_efuse.peek(FUSE_ADDR_W'(used_before + records.size())) !== '0) begin
        fail($sformatf("%s: a record beyond the %0d expected", what, records.size()));
      end
      if (used != used_before + records.size()) begin
        fail($sformatf("%s: used %0d, expected %0d", what, used, used_before + records.size()));
      end
      expected = start;
      foreach (ids[n]) expected[ids[n]] = mark_programmed(expected[ids[n]], elems[n]);
      $display("%s: %0d records", what, records.size());
    endtask

    // offset is the command's cycle minus the cycle of the repair's first read
    // request: below 0 programming comes first, 0 is the same cycle
    static task repair_vs_program(input int offset, input bit change);
      image_t prior;
      image_t after_repair;
      image_t expected;
      image_t seen;
      int unsigned used_before;
      int unsigned done_before;
      int unsigned request_cycle;
      bit repair_first;
      string what;
      what = $sformatf("repair against programming, offset %0d%s", offset, change ? "" : ", unchanged");
      u_efuse.erase_all();
      u_efuse.preset(0, make_record(FREC_ROW, REPAIR_ID, 0, 20, 1));
      power_on();
      write_entry(5, row_candidate('0, 0, 11));
      write_entry(90, col_candidate('0, 17));
      write_entry(170, retire_candidate('0, 3));
      read_image(prior);
      after_repair = prior;
      if (change) after_repair[REPAIR_ID] = repaired(prior[REPAIR_ID]);
      used_before = used;
      done_before = done_pulses;

      onl_read_cycle = 0;
      onl_write_cycle = 0;
      prog_cycle = 0;
      first_busy_cycle = 0;
      first_fuse_img_cycle = 0;
      done_cycle = 0;
      idle_cycle = 0;
      watch = 1'b1;
      @(negedge clk);
      request_cycle = cycle + ((offset < 0) ? -offset : 0);
      fork
        begin
          if (offset > 0) repeat (offset) @(negedge clk);
          prog = 1'b1;
          @(negedge clk);
          prog = 1'b0;
        end
        begin
          if (offset < 0) repeat (-offset) @(negedge clk);
          soft_repair(change);
        end
      join
      while (done_pulses == done_before && cycle - request_cycle < PROG_TIMEOUT) @(negedge clk);
      @(negedge clk);
      watch = 1'b0;
      if (done_pulses != done_before + 1) fail($sformatf("%s: %0d done pulses", what, done_pulses - done_before));
      if (prog_busy) fail($sformatf("%s: still busy", what));
      if (first_busy_cycle != prog_cycle + 1) begin
        fail($sformatf("%s: busy from cycle %0d for the command in %0d", what, first_busy_cycle, prog_cycle));
      end

      repair_first = (offset >= 0);
      if (repair_first) begin
        // The read is granted at once and programming waits for the write
        if (onl_read_cycle != request_cycle) begin
          fail($sformatf("%s: read granted in %0d, requested in %0d", what, onl_read_cycle, request_cycle));
        end
        if (first_fuse_img_cycle <= onl_write_cycle) begin
          fail($sformatf("%s: programming read the image in %0d, repair wrote in %0d", what,
                         first_fuse_img_cycle, onl_write_cycle));
        end
        check_records(what, after_repair, used_before, expected);
      end else begin
        // The read waits for the end of programming, and is granted in the
        // first cycle in which programming is no longer busy
        if (onl_read_cycle != idle_cycle || done_cycle > onl_read_cycle) begin
          fail($sformatf("%s: read granted in %0d, programming idle from %0d, done in %0d", what,
                         onl_read_cycle, idle_cycle, done_cycle));
        end
        check_records(what, prior, used_before, expected);
        expected[REPAIR_ID] = change ? repaired(expected[REPAIR_ID]) : expected[REPAIR_ID];
      end
      read_image(seen);
      foreach (seen[id]) begin
        if (seen[id] !== expected[id]) fail($sformatf("%s: image %0d is %h, expected %h", what, id, seen[id],
                                                     expected[id]));
      end
      power_on();
      check_load({what, ", reload"});
    endtask

    // An offline operation ends a repair before its write, and a reset ends
    // both a repair and the command that waits for it
    static task repair_cut_short();
      int unsigned prog_before;
      u_efuse.erase_all();
      power_on();
      write_entry(7, row_candidate('0, 2, 44));

      @(negedge clk);
      onl_img_req = '{valid: 1'b1, write: 1'b0, id: ARRAY_ID_W'(REPAIR_ID), wdata: '0};
      @(negedge clk);
      onl_img_req = '0;
      if (!img_hold) fail("cut short: no hold after the read");
      repeat (5) @(negedge clk);
      func_en = 1'b0;
      @(negedge clk);
      func_en = 1'b1;
      if (img_hold) fail("cut short: hold kept after the offline operation");
      program_and_check("cut short: program after the offline operation", 0);

      write_entry(8, row_candidate('0, 0, 45));
      @(negedge clk);
      onl_img_req = '{valid: 1'b1, write: 1'b0, id: ARRAY_ID_W'(REPAIR_ID), wdata: '0};
      @(negedge clk);
      onl_img_req = '0;
      prog = 1'b1;
      @(negedge clk);
      prog = 1'b0;
      prog_before = u_efuse.prog_count;
      repeat (50) @(negedge clk);
      if (!prog_busy || u_efuse.prog_count != prog_before) fail("cut short: programming did not wait");
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      if (prog_busy || img_hold) fail("cut short: busy or hold after the reset");
      repeat (200) @(negedge clk);
      if (u_efuse.prog_count != prog_before || prog_busy) fail("cut short: programmed after the reset");
      power_on();
      check_load("cut short: reload after the reset");
    endtask

    static task soft_repair_cases();
      repair_vs_program(-3, 1'b1);
      repair_vs_program(-1, 1'b1);
      repair_vs_program(0, 1'b1);
      repair_vs_program(1, 1'b1);
      repair_vs_program(REPAIR_WORK / 2, 1'b1);
      repair_vs_program(0, 1'b0);
      repair_vs_program(-1, 1'b0);
      repair_cut_short();
    endtask

  endclass

  // Online soft repair against fuse programming. The online port plays the
  // repair: one read of the entry, some cycles of work, one write. Requests
  // and pulses are set at the falling edge and everything is watched shortly
  // after it, so a cycle is known by the count at its falling edge.
  always @(negedge clk) begin
    #2;
    if (watch && rst_n) begin
      if (prog) prog_cycle = cycle;
      if (prog_busy && first_busy_cycle == 0) first_busy_cycle = cycle;
      if (fuse_img_rsp.gnt && first_fuse_img_cycle == 0) first_fuse_img_cycle = cycle;
      if (prog_done && done_cycle == 0) done_cycle = cycle;
      if (!prog_busy && first_busy_cycle != 0 && idle_cycle == 0) idle_cycle = cycle;
      if (onl_img_rsp.gnt && !onl_img_req.write) onl_read_cycle = cycle;
      if (onl_img_rsp.gnt && onl_img_req.write) onl_write_cycle = cycle;
      // Nothing of programming while the repair holds the image
      if (fuse_img_rsp.gnt && onl_read_cycle != 0 && onl_write_cycle == 0) begin
        fuse_tests::fail($sformatf("fuse image access in cycle %0d while the repair holds the image", cycle));
      end
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    err_pulses = 0;
    full_pulses = 0;
    done_pulses = 0;
    rst_n = 1'b0;
    load = 1'b0;
    prog = 1'b0;
    img_clear = 1'b0;
    tb_img_req = '0;
    onl_img_req = '0;
    func_en = 1'b1;
    watch = 1'b0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fuse_tests::power_on();
    fuse_tests::check_load("blank eFuse");
    if (case_name == "soft_repair") begin
      fuse_tests::soft_repair_cases();
      case_name = "fuse_soft_repair";
    end else if (case_name == "retire_column") begin
      fuse_tests::retire_with_column();
      case_name = "fuse_retire_column";
    end else begin
      fuse_tests::load_directed_set();
      fuse_tests::load_map_set();
      fuse_tests::program_map_words();
      for (int round = 0; round < RANDOM_SETS; round++) fuse_tests::load_random_set(round);
      fuse_tests::program_round_trip();
      fuse_tests::moved_row(0, 1);
      fuse_tests::moved_row(2, 1);
      fuse_tests::reset_between_records();
      fuse_tests::verify_failures();
      fuse_tests::fuse_full();
      fuse_tests::reset_during_load();
      fuse_tests::reset_during_programming(1'b0);
      fuse_tests::reset_during_programming(1'b1);
      case_name = "tb_cnm_fuse_ctrl";
    end

    if (errors == 0) begin
      $display("PASS %s", case_name);
    end else begin
      $display("FAIL %s: %0d errors", case_name, errors);
    end
    $finish;
  end

endmodule
