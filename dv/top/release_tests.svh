// Factory-build tests of the release rules, run by +TEST=<name>
class release_tests;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned READY_LIMIT = 600_000;
  localparam int unsigned FUSE_LIMIT = 400_000;

  // Variants of a fused spare row that fails under the power-on March.
  // Each takes its own array, so one power-on runs them all.
  typedef enum int {
    SPARE_TWO_BITS,  // bit 40 in the first run, bit 90 in the kept run
    SPARE_SAME_CELL,  // bit 40 in both runs
    SPARE_KEPT_ONLY,  // bit 90 in the kept run only
    SPARE_FIRST_ONLY  // bit 40 in the first run only
  } spare_case_e;

  typedef struct {
    spare_case_e kind;
    string label;
    int id;
    int row;
  } spare_trial_t;

  static spare_trial_t trials[$];

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  // The TAP model raises TRST at time 0, so it is pulled low after that
  static task begin_test();
    @(negedge u_h.clk);
    u_h.u_tap.trst_assert();
    repeat (5) @(negedge u_h.tck);
    u_h.u_tap.trst_release();
    u_h.tap_idle(1);
    repeat (4) @(negedge u_h.clk);
    if (cnm_fault_pkg::arrays_registered() != NUM_ALL_ARRAYS) begin
      fail($sformatf("only %0d of %0d arrays have fault-injecting macro models",
                     cnm_fault_pkg::arrays_registered(), NUM_ALL_ARRAYS));
      u_h.finish_test();
    end
  endtask

  // Register access through the TAP
  static task reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    u_h.tap_read(addr, data);
    if ($isunknown(data)) fail($sformatf("register 0x%03h read %08h", addr, data));
  endtask

  static task reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    u_h.tap_write(addr, data);
  endtask

  static task read_entry(input int id, output result_t result, output img_entry_t image);
    logic [31:0] res;
    logic [31:0] lo;
    logic [31:0] hi;
    reg_write(REG_SEL, 32'(id));
    reg_read(REG_RESULT, res);
    reg_read(REG_IMAGE_LO, lo);
    reg_read(REG_IMAGE_HI, hi);
    result = result_t'(res);
    image = img_entry_t'({hi, lo});
  endtask

  // Model of a power-on without BIST from the present fuses
  static function void model_power_on();
    logic [31:0] slots[NUM_FUSE_RECORDS];
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = u_h.u_efuse.peek(7'(s));
    fuse_load(slots);
    clear_results();
    func_power_on();
  endfunction

  // Model of a March C- run of arrays first to last from their present cells
  static function void model_run(input int first, input int last);
    march_elem_t none[MAX_ELEMS];
    cnm_fault_pkg::word_t mem[];
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    cnm_fault_pkg::commit();
    for (int id = first; id <= last; id++) begin
      tested[id] = 1;
      mem = cnm_fault_pkg::cells[id];
      if (mem.size() != 0) predict_array(id, mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
      func_forget(id, id);
    end
  endfunction

  static task power_on(input string label);
    longint unsigned start;
    @(negedge u_h.clk);
    u_h.rst_n = 1'b0;
    u_h.bist_on_reset = 1'b0;
    repeat (RESET_CYCLES) @(negedge u_h.clk);
    model_power_on();
    u_h.rst_n = 1'b1;
    start = u_h.cycle;
    while (u_h.func_ready !== 1'b1 && u_h.cycle - start < READY_LIMIT) @(posedge u_h.clk);
    if (u_h.func_ready !== 1'b1) begin
      fail($sformatf("%s: func_ready not raised within %0d cycles", label, READY_LIMIT));
      u_h.finish_test();
    end
    note($sformatf("%s: func_ready after %0d cycles", label, u_h.cycle - start));
    @(negedge u_h.clk);
  endtask

  // A March C- run with the analysis, solid background, budget 16
  static task run(input int first, input int last, output logic [31:0] status);
    longint unsigned start;
    reg_write(REG_ALGO, 32'(ALG_MARCH_CM));
    reg_write(REG_BGSEL, 32'h1);
    reg_write(REG_BUDGET, 32'd16);
    reg_write(REG_RANGE, 32'(last << 8 | first));
    model_run(first, last);
    reg_write(REG_CTRL, 32'(1) << CTRL_RUN);
    start = u_h.cycle;
    do begin
      repeat (256) @(posedge u_h.clk);
      reg_read(REG_STATUS, status);
    end while (!status[ST_RUN_DONE] && u_h.cycle - start < READY_LIMIT);
    if (!status[ST_RUN_DONE] || status[ST_BUSY])
      fail($sformatf("RUN of arrays %0d to %0d: STATUS %08h", first, last, status));
  endtask

  static task wait_fuse_done(input string label, output logic [31:0] status);
    longint unsigned start;
    start = u_h.cycle;
    do begin
      repeat (256) @(posedge u_h.clk);
      reg_read(REG_STATUS, status);
    end while (!status[ST_FUSE_DONE] && u_h.cycle - start < FUSE_LIMIT);
    if (!status[ST_FUSE_DONE]) fail($sformatf("%s: no FUSE_DONE, STATUS %08h", label, status));
  endtask

  // The row read back through the cache model after a write of a pattern
  // that the row's failing main cell cannot hold
  static task row_round_trip(input int id, input int row, input string label);
    logic [DAT_BITS-1:0] data;
    logic [DAT_BITS-1:0] got;
    for (int k = 0; k < 2; k++) begin
      data = {4{32'h5A5A_0F0F ^ 32'(row * 977 + k)}};
      data[7] = k[0];
      u_h.u_bfm.data_write(id / NUM_WAYS, id % NUM_WAYS, row, data);
      u_h.u_bfm.data_read(id / NUM_WAYS, id % NUM_WAYS, row, got);
      if (got !== data)
        fail($sformatf("%s: row %0d of array %0d read %h after a write of %h", label, row, id, got,
                       data));
    end
  endtask

  // Faults of one variant. Main row `row` is fused onto spare 0 and has a
  // cell stuck at 1, so the row must never go back to it. A read sees the
  // count of writes of its row before it. The power-on sweep writes each row
  // once and March C- five times per run, so the first run reads at counts 2
  // to 6 and its retest at 7 to 11. A window of 0 to 5 acts in the first run
  // only, one of 7 to 11 in the retest only.
  static function void plant(input spare_trial_t t);
    int spare_row;
    spare_row = DAT_ROWS;
    void'(cnm_fault_pkg::add_stuck_at(t.id, t.row, 7, 1));
    case (t.kind)
      SPARE_TWO_BITS: begin
        void'(cnm_fault_pkg::add_windowed_stuck_at(t.id, spare_row, 40, 1, 0, 6));
        void'(cnm_fault_pkg::add_windowed_stuck_at(t.id, spare_row, 90, 1, 7, 12));
      end
      SPARE_SAME_CELL: void'(cnm_fault_pkg::add_stuck_at(t.id, spare_row, 40, 1));
      SPARE_FIRST_ONLY: void'(cnm_fault_pkg::add_windowed_stuck_at(t.id, spare_row, 40, 1, 0, 6));
      default: begin
        void'(cnm_fault_pkg::add_windowed_stuck_at(t.id, spare_row, 90, 1, 7, 12));
        // a one-off fail elsewhere makes the first run ask for a retest
        void'(cnm_fault_pkg::add_windowed_stuck_at(t.id, 200, 3, 1, 0, 6));
      end
    endcase
  endfunction

  static function void add_trial(input spare_case_e kind, input string label, input int id,
                                 input int row);
    spare_trial_t t;
    t.kind = kind;
    t.label = label;
    t.id = id;
    t.row = row;
    trials.push_back(t);
  endfunction

  // A fused spare row fails under a March C- run: at one bit in the
  // first run and another in the kept run, at the same cell in both, in the
  // kept run only or in the first run only. The result, the candidates, the
  // records that FUSE_PROG appends and a power-on without BIST from them are
  // checked against the model, and the row is read back through the cache
  // model. Only a spare row failing in both runs gives records, a row map
  // for its row's new spare and its own retire.
  static task release_fused_spare_retire();
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    img_entry_t entries[NUM_ALL_ARRAYS];
    logic [31:0] recs[NUM_FUSE_RECORDS];
    logic [31:0] status;
    logic [31:0] data;
    string msg;
    int count;
    int first_slot;

    // ways 0 to 3 of bank 0 make one session and one retest
    add_trial(SPARE_TWO_BITS, "two bits", dat_id(0, 0), 100);
    add_trial(SPARE_SAME_CELL, "same cell", dat_id(0, 1), 77);
    add_trial(SPARE_KEPT_ONLY, "kept run only", dat_id(0, 2), 300);
    add_trial(SPARE_FIRST_ONLY, "first run only", dat_id(0, 3), 411);

    begin_test();
    u_h.u_efuse.erase_all();
    cnm_fault_pkg::clear_all_faults();
    foreach (trials[i]) begin
      u_h.u_efuse.preset(7'(i), fuse_record(FREC_ROW, trials[i].id, 0, trials[i].row));
      plant(trials[i]);
    end
    first_slot = trials.size();
    @(negedge u_h.clk);
    @(negedge u_h.clk);

    power_on("power-on");
    run(trials[0].id, trials[$].id, status);
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) entries[id] = img_start[id];
    foreach (trials[i]) begin
      int id;
      id = trials[i].id;
      if (!retested[id]) fail($sformatf("%s: model: array %0d is not retested", trials[i].label, id));
      if ((first_map[id][DAT_ROWS] != '0) != (trials[i].kind != SPARE_KEPT_ONLY) ||
          (fail_map[id][DAT_ROWS] != '0) != (trials[i].kind != SPARE_FIRST_ONLY))
        fail($sformatf("%s: model: spare row 0 fails %h in the first run and %h in the kept run",
                       trials[i].label, first_map[id][DAT_ROWS], fail_map[id][DAT_ROWS]));
      read_entry(id, results[id], images[id]);
      msg = check_array(id, results[id], images[id]);
      if (msg != "") begin
        fail($sformatf("%s: array %0d: %s (result %08h image %016h fused %016h)", trials[i].label, id,
                       msg, results[id], images[id], img_start[id]));
        cnm_fault_pkg::print_faults(id);
      end
      // a spare row that the kept run finds good stays in use
      if (trials[i].kind == SPARE_FIRST_ONLY) begin
        if (phys_row_of(images[id], trials[i].row) != DAT_ROWS)
          fail($sformatf("%s: row %0d of array %0d left fused spare 0", trials[i].label,
                         trials[i].row, id));
      end else begin
        if (!images[id].retired[0])
          fail($sformatf("%s: spare 0 of array %0d is not retired", trials[i].label, id));
        if (phys_row_of(images[id], trials[i].row) < DAT_ROWS + 1)
          fail($sformatf("%s: row %0d of array %0d is not on a new spare", trials[i].label,
                         trials[i].row, id));
      end
      note($sformatf("%s: array %0d result %08h image %016h", trials[i].label, id, results[id],
                     images[id]));
      entries[id] = images[id];
    end
    if (!status[ST_TRANSIENT] || status[ST_UNREPAIRABLE] || status[ST_CHAIN_ERR])
      fail($sformatf("STATUS %08h after the run", status));
    foreach (trials[i]) row_round_trip(trials[i].id, trials[i].row, trials[i].label);

    // fuse programming appends the candidates in array order
    count = program_records(entries, recs);
    if (count != 4) fail($sformatf("%0d fuse candidates, expected 4", count));
    reg_write(REG_STATUS, status);
    reg_write(REG_CTRL, 32'(1) << CTRL_FUSE_PROG);
    wait_fuse_done("programming", status);
    if (status[ST_FUSE_ERR] || status[ST_FUSE_FULL] || status[ST_CMD_ERR])
      fail($sformatf("programming: STATUS %08h", status));
    for (int s = 0; s < count; s++)
      if (!record_matches(u_h.u_efuse.peek(7'(first_slot + s)), recs[s]))
        fail($sformatf("fuse slot %0d holds %08h, expected %08h", first_slot + s,
                       u_h.u_efuse.peek(7'(first_slot + s)), recs[s]));
    if (u_h.u_efuse.peek(7'(first_slot + count)) != '0)
      fail($sformatf("fuse slot %0d written beyond the candidates", first_slot + count));
    reg_read(REG_FUSE, data);
    if (int'(data[7:0]) != first_slot + count || data[15:8] != 0)
      fail($sformatf("FUSE %08h, expected %0d slots used and none bad", data, first_slot + count));

    // The fuses alone must keep each row off its failing main row
    power_on("power-on from the new records");
    foreach (trials[i]) begin
      int id;
      id = trials[i].id;
      read_entry(id, results[id], images[id]);
      if (images[id] !== img[id])
        fail($sformatf("%s: image of array %0d is %016h after the fuse load, expected %016h",
                       trials[i].label, id, images[id], img[id]));
      if (phys_row_of(img[id], trials[i].row) == trials[i].row)
        fail($sformatf("%s: the fuses put row %0d of array %0d back on its main row",
                       trials[i].label, trials[i].row, id));
      row_round_trip(id, trials[i].row, trials[i].label);
    end
  endtask

  // Physical row that a logical row of a data array reads under an image entry
  static function int phys_row_of(input img_entry_t entry, input int row);
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (entry.spare[s].valid && !entry.retired[s] && int'(entry.spare[s].row) == row)
        return DAT_ROWS + s;
    return row;
  endfunction

endclass
