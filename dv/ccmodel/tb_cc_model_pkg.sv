// Scan bookkeeping, comparisons and statistics of the cache controller model testbench
package tb_cc_model_pkg;
  import cnm_pkg::*;
  import cnm_ref_cc_pkg::*;

  localparam int unsigned LOAD_PULSES = 38;
  localparam int unsigned PATH_BITS = 64;
  localparam int unsigned REPORT_LIMIT = 25;
  localparam int unsigned TAG_POOL = 12;
  localparam int unsigned HOT_SETS = 24;

  typedef logic [PATH_BITS-1:0] path_bits_t[NUM_SCAN_PATHS];

  class cc_checker;
    cc_model_ref ref_model;
    cc_model_ref golden;
    cc_model_ref stim;

    int unsigned errors;
    int unsigned mismatches;
    int unsigned flops_checked;
    int unsigned outputs_checked;
    int unsigned signatures_checked;
    int unsigned fault_visible;
    bit with_fault;
    bit state_known;
    int unsigned mismatch_count[string];

    // Exchange in progress
    path_bits_t load;
    path_bits_t seen;
    path_bits_t driven;

    // Tag memory of the bank
    tag_rdata_t tag_mem[TAG_ROWS];
    bit [CC_TAG_W-1:0] tag_pool[TAG_POOL];

    // Functional statistics
    int unsigned stat_hits;
    int unsigned stat_misses;
    int unsigned stat_multi;
    int unsigned stat_dropped;
    int unsigned stat_write_hits;
    int unsigned stat_pop_push;
    int unsigned stat_resets;
    int unsigned stat_snapshots;
    bit [CC_WAYS-1:0] victims_seen;
    bit [3:0] own_seen;

    function new();
      ref_model = new();
      golden = new();
      stim = new();
      with_fault = 1'b0;
      state_known = 1'b0;
    endfunction

    // Mismatches are listed up to a limit and the run goes on, so that the
    // summary by field is complete
    function void fail(string what);
      errors++;
      if (errors <= REPORT_LIMIT) $display("ERROR: %s", what);
    endfunction

    // Scan exchange. Pulses past a path's length see the bits driven earlier
    // in the same exchange, which checks the length.
    function void start_exchange(path_bits_t bits);
      load = bits;
    endfunction

    function logic [NUM_SCAN_PATHS-1:0] pulse(int unsigned number,
                                              logic [NUM_SCAN_PATHS-1:0] scan_out);
      logic [NUM_SCAN_PATHS-1:0] scan_in;
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        int unsigned length;
        length = path_len(c);
        if (number < length) begin
          seen[c][length-1-number] = scan_out[c];
        end else if (scan_out[c] !== driven[c][number-length]) begin
          fail($sformatf("path %0d: scan out %b at pulse %0d, expected %b driven %0d pulses before",
                         c, scan_out[c], number, driven[c][number-length], length));
        end
        scan_in[c] = (LOAD_PULSES - 1 - number < length) ? load[c][LOAD_PULSES-1-number]
                                                          : 1'($urandom);
        driven[c][number] = scan_in[c];
      end
      return scan_in;
    endfunction

    // Unloaded flops against the reference's present state, then the
    // loaded state into both models
    function void finish_exchange(string where);
      compare_state(where);
      apply_state(ref_model, load);
      apply_state(golden, load);
      state_known = 1'b1;
    endfunction

    function void compare_state(string where);
      if (!state_known) return;
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        if (c == CC_XCAP_PATH && !ref_model.xcap_known) continue;
        if (c == CC_XRD_PATH && !ref_model.xrd_known) continue;
        for (int unsigned k = 0; k < path_len(c); k++) begin
          bit expected;
          int unsigned r;
          cc_field_e field;
          int unsigned elem;
          int unsigned bit_index;
          r = path_start(c) + k;
          expected = ref_model.get_flop(c, k);
          flops_checked++;
          if (seen[c][k] !== expected) begin
            locate(r, field, elem, bit_index);
            mismatches++;
            mismatch_count[FIELD_NAME[field]]++;
            fail($sformatf("%s: %s (path %0d flop %0d) is %b, expected %b", where, flop_name(r), c,
                           k, seen[c][k], expected));
          end
        end
      end
    endfunction

    function path_bits_t state_bits(cc_model_ref model);
      path_bits_t bits;
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        bits[c] = '0;
        for (int unsigned k = 0; k < path_len(c); k++) bits[c][k] = model.get_flop(c, k);
      end
      return bits;
    endfunction

    // Shift edges may write the unscanned register file, so it is forgotten
    function void apply_state(cc_model_ref model, path_bits_t bits);
      for (int unsigned c = 0; c < NUM_SCAN_PATHS; c++) begin
        for (int unsigned k = 0; k < path_len(c); k++) model.set_flop(c, k, bits[c][k]);
      end
      model.forget_xrf();
    endfunction

    // Random state that reaches the interesting compares: some ways hold the
    // lookup tag or miss it in one group, the control points are sparse and
    // the queue count stays near its limits
    function path_bits_t random_state();
      bit [CC_TAG_W-1:0] tag;
      for (int unsigned r = 0; r < CC_FLOPS; r++) stim.set_r(r, 1'($urandom));
      tag = stim.lk.tag;
      stim.lk.valid = ($urandom_range(0, 3) != 0);
      for (int unsigned w = 0; w < CC_WAYS; w++) begin
        case ($urandom_range(0, 3))
          0: stim.byp[w] = tag;
          1: begin
            int unsigned group;
            int unsigned flipped;
            group = $urandom_range(0, CC_GROUPS - 1);
            flipped = GROUP_LSB[group] + $urandom_range(0, GROUP_W[group] - 1);
            stim.byp[w] = tag;
            stim.byp[w][flipped] = !tag[flipped];
          end
          default: ;
        endcase
        for (int g = 1; g < CC_GROUPS; g++) stim.cp[w][g] = ($urandom_range(0, 2) == 0);
      end
      if ($urandom_range(0, 1) != 0) stim.count = CC_COUNT_W'($urandom_range(3, 5));
      return state_bits(stim);
    endfunction

    // Both models take the same edge
    function void step(cc_inputs_t in);
      ref_model.step(in);
      golden.step(in);
    endfunction

    function void capture(bit tp_en);
      ref_model.capture(tp_en);
      golden.capture(tp_en);
    endfunction

    function void set_fault(string net, int unsigned index, bit value);
      with_fault = 1'b1;
      ref_model.set_fault(net, index, value);
    endfunction

    // The forced net made a difference that the compares could see
    function void note_fault_effect();
      if (!with_fault) return;
      if (state_bits(ref_model) != state_bits(golden)) fault_visible++;
    endfunction

    // Tag memory, filled from a small pool so that sets hold repeated tags
    function void fill_tag_memory();
      foreach (tag_pool[i]) tag_pool[i] = CC_TAG_W'($urandom);
      for (int unsigned set = 0; set < TAG_ROWS; set++) begin
        for (int unsigned w = 0; w < CC_WAYS; w++) begin
          tag_mem[set][w/TAGS_PER_BANK][CC_TAG_W*(w%TAGS_PER_BANK)+:CC_TAG_W] =
              tag_pool[$urandom_range(0, TAG_POOL - 1)];
        end
      end
    endfunction

    function bit [SET_W-1:0] host_set();
      return ($urandom_range(0, 3) != 0) ? SET_W'($urandom_range(0, HOT_SETS - 1))
                                          : SET_W'($urandom);
    endfunction

    function bit [CC_TAG_W-1:0] host_tag(bit [SET_W-1:0] set);
      int unsigned w;
      case ($urandom_range(0, 9))
        0, 1: return CC_TAG_W'($urandom);
        2: return tag_pool[$urandom_range(0, TAG_POOL - 1)];
        default: begin
          w = $urandom_range(0, CC_WAYS - 1);
          return tag_mem[set][w/TAGS_PER_BANK][CC_TAG_W*(w%TAGS_PER_BANK)+:CC_TAG_W];
        end
      endcase
    endfunction

    function void compare_outputs(int unsigned cycle, logic done, logic hit,
                                  logic [WAY_W-1:0] way, tag_req_t tag_req, dat_req_t dat_req);
      cc_outputs_t expected;
      expected = ref_model.outputs();
      outputs_checked++;
      if (done !== expected.host_done || hit !== expected.host_hit ||
          way !== expected.host_way) begin
        fail($sformatf("cycle %0d: host result done %b hit %b way %0d, expected %b %b %0d", cycle,
                       done, hit, way, expected.host_done, expected.host_hit, expected.host_way));
      end
      if (tag_req !== expected.tag_req) begin
        fail($sformatf("cycle %0d: tag request valid %b set %h wstrb %b, expected %b %h %b", cycle,
                       tag_req.valid, tag_req.set, tag_req.wstrb, expected.tag_req.valid,
                       expected.tag_req.set, expected.tag_req.wstrb));
      end
      if (dat_req !== expected.dat_req) begin
        fail({$sformatf("cycle %0d: data request valid %b write %b way %0d addr %h wdata %h,",
                        cycle, dat_req.valid, dat_req.write, dat_req.way, dat_req.addr,
                        dat_req.wdata),
              $sformatf(" expected %b %b %0d %h %h", expected.dat_req.valid,
                        expected.dat_req.write, expected.dat_req.way, expected.dat_req.addr,
                        expected.dat_req.wdata)});
      end
    endfunction

    function void note_stats(cc_inputs_t in);
      cc_nets_t n;
      n = ref_model.evaluate(in);
      if (in.rst) return;
      if (ref_model.lk.valid) begin
        if (n.hit) stat_hits++;
        else stat_misses++;
        if (n.multi) stat_multi++;
        if (n.hit && ref_model.lk.write) stat_write_hits++;
        victims_seen[n.victim] = 1'b1;
      end
      if (ref_model.hreq.valid && n.full) stat_dropped++;
      if (n.push && n.pop) stat_pop_push++;
      foreach (ref_model.own[w]) own_seen[ref_model.own[w]] = 1'b1;
    endfunction

    function void check_functional_coverage();
      if (stat_hits < 200 || stat_misses < 200 || stat_multi < 20 || stat_dropped < 20 ||
          stat_write_hits < 20 || stat_pop_push < 20 || stat_resets == 0 || victims_seen != '1 ||
          own_seen != '1 || stat_snapshots < 10) begin
        fail({$sformatf("traffic too thin: %0d hits, %0d misses, %0d multi, %0d dropped,",
                        stat_hits, stat_misses, stat_multi, stat_dropped),
              $sformatf(" %0d write hits, %0d push with pop, %0d resets, victims %h,",
                        stat_write_hits, stat_pop_push, stat_resets, victims_seen),
              $sformatf(" states %b, %0d snapshots", own_seen, stat_snapshots)});
      end
    endfunction

    function void report(string test_name);
      foreach (mismatch_count[field]) begin
        $display("%s: %0d flops differ", field, mismatch_count[field]);
      end
      if (stat_hits + stat_misses != 0) begin
        $display("traffic: %0d hits, %0d misses, %0d multi, %0d dropped, %0d write hits,",
                 stat_hits, stat_misses, stat_multi, stat_dropped, stat_write_hits,
                 " %0d resets", stat_resets);
      end
      if (with_fault) $display("forced net visible in %0d trials", fault_visible);
      if (errors == 0 && flops_checked + signatures_checked > 0) begin
        $display("PASS %s (%0d flops, %0d output sets and %0d signatures checked)", test_name,
                 flops_checked, outputs_checked, signatures_checked);
      end else begin
        $display("FAIL %s: %0d errors, %0d of %0d flops differ", test_name, errors, mismatches,
                 flops_checked);
      end
    endfunction
  endclass

endpackage
