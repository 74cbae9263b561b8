// Shared spare arrays in the field build: maps from the power-on and the fuses, routing

class spare_field_tests;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  // Macro operations of chosen arrays, counted from the SRAM models' pins
  static bit counting = 1'b0;
  static int unsigned counted[NUM_ALL_ARRAYS];
  static int unsigned counted_writes[NUM_ALL_ARRAYS];
  static int last_row[NUM_ALL_ARRAYS];

  static task count_start(input int ids[$]);
    foreach (ids[i]) begin
      cnm_fault_pkg::pins_wanted[ids[i]] = 1'b1;
      counted[ids[i]] = 0;
      counted_writes[ids[i]] = 0;
      last_row[ids[i]] = -1;
    end
    @(posedge u_h.clk);
    foreach (ids[i]) void'(cnm_fault_pkg::take_pins(ids[i]));
    counting = 1'b1;
    fork
      begin
        automatic int watched[$] = ids;
        cnm_fault_pkg::pin_sample_t op;
        while (counting) begin
          @(posedge u_h.clk);
          foreach (watched[i]) begin
            op = cnm_fault_pkg::take_pins(watched[i]);
            if (!op.valid && !op.unknown) continue;
            if (op.unknown || op.mixed || op.two_rows)
              fail($sformatf("array %0d: macro pins disagree", watched[i]));
            counted[watched[i]]++;
            if (op.write) counted_writes[watched[i]]++;
            last_row[watched[i]] = int'(op.row);
          end
        end
      end
    join_none
  endtask

  static task count_stop(input int ids[$]);
    repeat (3) @(posedge u_h.clk);
    counting = 1'b0;
    @(posedge u_h.clk);
    foreach (ids[i]) cnm_fault_pkg::pins_wanted[ids[i]] = 1'b0;
  endtask

  // A write and a read of (bank, way, row) reach only the array that serves
  // the way, and a replaced array's macros see nothing
  static task check_routing(input int bank, input int way, input int row, input string label);
    int id;
    int served;
    int ids[$];
    logic [DAT_BITS-1:0] data;
    id = dat_id(bank, way);
    served = serving_id(id);
    ids = '{id};
    if (served != id) ids.push_back(served);
    count_start(ids);
    data = {$urandom, $urandom, $urandom, $urandom};
    u_h.u_cache.data_write(bank, way, row, data);
    u_h.u_cache.data_read(bank, way, row, data);
    u_h.u_cache.wait_idle();
    count_stop(ids);
    if (served != id && counted[id] != 0)
      fail($sformatf("%s: replaced array %0d saw %0d operations", label, id, counted[id]));
    if (counted[served] != 2 || counted_writes[served] != 1)
      fail($sformatf("%s: bank %0d way %0d: %0d operations, %0d writes at array %0d", label, bank,
                     way, counted[served], counted_writes[served], served));
    else note($sformatf("%s: bank %0d way %0d served by array %0d", label, bank, way, served));
  endtask

  static task check_pair_routing(input int id, input string label);
    check_routing(id / NUM_WAYS, id % NUM_WAYS, 123, label);
    check_routing((id / NUM_WAYS) ^ 1, id % NUM_WAYS, 123, label);
  endtask

  // Map words through SEL 180 to 183 over the APB, and SPARE_MAP over both ports
  static task check_maps(input string label);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] data;
    string msg;
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      u_h.apb_write(REG_SEL, 32'(IMG_MAP_BASE + p));
      u_h.apb_read(REG_IMAGE_LO, lo);
      u_h.apb_read(REG_IMAGE_HI, hi);
      msg = check_map_word(p, img_map_t'({hi, lo}));
      if (msg != "") fail($sformatf("%s: %s", label, msg));
    end
    u_h.apb_read(REG_SPARE_MAP, data);
    if (data !== spare_map_register())
      fail($sformatf("%s: SPARE_MAP %08h over the APB, expected %08h", label, data,
                     spare_map_register()));
    u_h.tap_read(REG_SPARE_MAP, data);
    if (data !== spare_map_register())
      fail($sformatf("%s: SPARE_MAP %08h over the TAP, expected %08h", label, data,
                     spare_map_register()));
  endtask

  static function bit any_unrepairable();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) if (kept_unrepairable(id)) return 1;
    return 0;
  endfunction

  // STATUS after a power-on, with TRANSIENT left out where a fault shows in
  // one run only
  static task check_status(input bit bist, input string label);
    logic [31:0] data;
    logic [31:0] want;
    want = 32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE;
    want[ST_UNREPAIRABLE] = bist && any_unrepairable();
    want[ST_IN_USE_UNREP] = bist && in_use_unrepairable();
    u_h.apb_read(REG_STATUS, data);
    data[ST_TRANSIENT] = 1'b0;
    if (data !== want) fail($sformatf("%s: STATUS %08h, expected %08h", label, data, want));
  endtask

  static task check_pass(input int ids[$], input bit bist, input string label);
    int all[$];
    all = ids;
    for (int id = SPARE_ID_BASE; id < NUM_ALL_ARRAYS; id++) all.push_back(id);
    check_status(bist, label);
    u_h.check_arrays(all, label);
    check_maps(label);
  endtask

  // R38 in the field build: id 33 unrepairable in its retest only, id 57
  // with a dead macro. 57 takes spare 177 as a candidate, FUSE_PROG over the
  // APB writes its map record after the arrays' records, and a power-on
  // without BIST finds it and routes bank 3 way 9 to spare 177.
  static task test_r38();
    int ids[$];
    int count;
    logic [31:0] data;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    void'(cnm_fault_pkg::add_stuck_at(33, 5, 3, 1'b1));
    for (int row = 100; row < 106; row++) begin
      void'(cnm_fault_pkg::add_windowed_stuck_at(33, row, 20, 1'b1, 6, 11));
      void'(cnm_fault_pkg::add_windowed_stuck_at(33, row, 90, 1'b0, 6, 11));
    end
    void'(cnm_fault_pkg::add_dead_macro(57, 0));
    ids = '{33, 57};

    u_h.power_on(1'b1, "field R38");
    if (!is_replaced(57) || is_replaced(33) || !img_map[1].cand)
      fail("model: spare 177 does not go to array 57 as a candidate");
    check_pass(ids, 1'b1, "field R38");
    check_pair_routing(57, "field R38");
    u_h.u_cache.random_traffic(seed, 800, 8'b0000_1100, 64);

    for (int id = 0; id < NUM_ALL_ARRAYS; id++) images[id] = img_start[id];
    u_h.read_entries(ids, results, images);
    count = program_records(images, expected);
    program_map_records(img_map, expected, count);
    note($sformatf("expecting %0d fuse records", count));
    u_h.apb_write(REG_STATUS, 32'hFFFF_FFFF);
    u_h.apb_write(REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    for (int n = 0; n < 400; n++) begin
      u_h.apb_read(REG_STATUS, data);
      if (data[ST_FUSE_DONE]) break;
    end
    if (!data[ST_FUSE_DONE]) fail("FUSE_DONE not set");
    if (data[ST_FUSE_ERR] || data[ST_FUSE_FULL] || data[ST_CMD_ERR])
      fail($sformatf("STATUS %08h after FUSE_PROG", data));
    u_h.apb_read(REG_FUSE, data);
    if (int'(data[7:0]) != count) fail($sformatf("FUSE %08h, expected %0d used", data, count));
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf("fuse slot %0d holds %08h, expected %08h", s, u_h.u_efuse.peek(s),
                       expected[s]));
    maps_programmed();
    check_maps("field R38 after programming");

    cnm_fault_pkg::clear_faults(33);
    u_h.power_on(1'b0, "field R38 fuses without BIST");
    if (!is_replaced(57) || !img_map[1].fused) fail("model: the fused map was not loaded");
    check_pass(ids, 1'b0, "field R38 fuses without BIST");
    check_pair_routing(57, "field R38 fuses without BIST");
    u_h.u_cache.random_traffic(seed + 1, 800, 8'b0000_1100, 64);
    if (u_h.read_errors != 0) fail($sformatf("%0d read errors", u_h.read_errors));
  endtask

  // Preset array-map records: a later map wins, a bad mark clears a map and
  // a map after a bad mark maps again. A power-on without BIST loads them,
  // and the fused maps route their ways under traffic.
  static task test_fused(output int ids[$]);
    logic [31:0] data;
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.preset(0, map_record(0, 5));
    u_h.u_efuse.preset(1, map_record(0, 20));
    u_h.u_efuse.preset(2, map_record(1, 40));
    u_h.u_efuse.preset(3, bad_record(1));
    u_h.u_efuse.preset(4, bad_record(2));
    u_h.u_efuse.preset(5, map_record(2, 80));
    u_h.u_efuse.preset(6, map_record(3, 30));
    ids = '{5, 20, 40, 80};

    u_h.power_on(1'b0, "field preset maps");
    if (!is_replaced(20) || is_replaced(5) || !img_map[1].bad || !is_replaced(80) || fuse_bad != 1)
      fail("model: preset records do not give the maps the test is built for");
    check_pass(ids, 1'b0, "field preset maps");
    u_h.apb_read(REG_FUSE, data);
    if (data[7:0] != 8'd7 || data[15:8] != 8'd1) fail($sformatf("FUSE %08h, expected 7 used, 1 bad", data));
    check_pair_routing(20, "field preset maps");
    check_routing(0, 5, 9, "field preset maps");
    check_routing(2, 8, 9, "field preset maps");
    check_pair_routing(80, "field preset maps");
    u_h.u_cache.random_traffic(seed, 800, 8'b0011_0011, 64);
    if (u_h.read_errors != 0) fail($sformatf("%0d read errors", u_h.read_errors));
  endtask

  // The preset maps of test_fused stay through a power-on with BIST that
  // finds a replaced array dead, and array 40, whose spare is bad, stays
  // unrepairable in use.
  static task test_records();
    int ids[$];
    test_fused(ids);

    void'(cnm_fault_pkg::add_dead_macro(20, 1));
    void'(cnm_fault_pkg::add_dead_macro(40, 0));
    u_h.power_on(1'b1, "field preset maps with BIST");
    check_pass(ids, 1'b1, "field preset maps with BIST");
    check_pair_routing(20, "field preset maps with BIST");
    u_h.u_cache.random_traffic(seed + 1, 800, 8'b0000_0011, 64);
    if (u_h.read_errors != 0) fail($sformatf("%0d read errors", u_h.read_errors));
  endtask

endclass
