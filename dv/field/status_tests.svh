// STATUS read back to back over the end of RUN, RELOAD and FUSE_PROG

class status_field_tests;

  // The clear value also writes POWERON_DONE, which is not sticky and ignores it
  localparam logic [31:0] CLEAR_VALUE = 32'h0000_7F7C;
  localparam logic [31:0] STICKY_BITS = 32'h0000_7F78;
  localparam int TAG_ARRAY = 133;
  localparam int DIRECT_WAITS = 3;
  localparam int READ_LIMIT = 20_000;

  // The power-on flow, read like a command that i_rst_n starts
  localparam int POWER_ON = -1;

  typedef enum int {
    SOURCE_APB,
    SOURCE_TAP,
    SOURCE_RESET
  } source_e;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  // Every transfer of these tests goes through here, so that the APB model's
  // task is built once
  static task transfer(input bit write, input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                       output cnm_apb_bfm_pkg::apb_txn_t txn);
    u_h.u_apb.transfer(write, {addr, 2'b00}, data, 4'hF, 3'b001, txn);
  endtask

  static function string command_name(input int command);
    case (command)
      CTRL_RUN: return "RUN";
      CTRL_RELOAD: return "RELOAD";
      CTRL_FUSE_PROG: return "FUSE_PROG";
      default: return "power-on";
    endcase
  endfunction

  // STATUS at rest, before the command and after it
  static task check_rest(input logic [31:0] want, input string label);
    cnm_apb_bfm_pkg::apb_txn_t txn;
    transfer(1'b0, REG_STATUS, '0, txn);
    if (txn.err !== 1'b0 || txn.rdata !== want)
      fail($sformatf("%s: STATUS %08h (pslverr %b), expected %08h", label, txn.rdata, txn.err,
                     want));
  endtask

  static task check_irq_status(input logic [31:0] want, input string label);
    cnm_apb_bfm_pkg::apb_txn_t txn;
    transfer(1'b0, REG_IRQ_STATUS, '0, txn);
    if (txn.err !== 1'b0 || txn.rdata !== want)
      fail($sformatf("%s: IRQ_STATUS %08h, expected %08h", label, txn.rdata, want));
  endtask

  // Reads STATUS back to back from `offset` cycles after the reference
  // cycle until the command reads no longer in progress. Each read after
  // the command was taken must show it in progress or ended, and the done
  // bit never falls. With the APB as the source the command is taken when
  // its write completes (the reference). With the TAP the reference is the
  // start of the scan, and with a power-on the first cycle with i_rst_n
  // high. There the command counts as taken from the first read that shows
  // it.
  static task read_through(input int command, input source_e source, input int offset,
                           input longint unsigned reference, input string label);
    cnm_apb_bfm_pkg::apb_txn_t txn;
    int busy_bit;
    int done_bit;
    int other_bit;
    int reads;
    bit taken;
    bit was_done;
    bit in_progress;
    bit ended;
    longint unsigned last_end;

    busy_bit = (command == CTRL_FUSE_PROG) ? ST_FUSE_BUSY : ST_BUSY;
    done_bit = (command == CTRL_FUSE_PROG) ? ST_FUSE_DONE :
        (command == POWER_ON) ? ST_POWERON_DONE : ST_RUN_DONE;
    other_bit = (command == CTRL_FUSE_PROG) ? ST_BUSY : ST_FUSE_BUSY;
    taken = (source == SOURCE_APB);
    was_done = 1'b0;
    reads = 0;
    last_end = 0;

    repeat (offset) @(posedge u_h.clk);
    forever begin
      transfer(1'b0, REG_STATUS, '0, txn);
      reads++;
      if (txn.err !== 1'b0 || $isunknown(txn.rdata)) begin
        fail($sformatf("%s: read %0d of STATUS returned %h, pslverr %b", label, reads, txn.rdata,
                       txn.err));
        return;
      end

      // back to back, and exactly the direct register's wait states with the TAP idle
      if (source != SOURCE_TAP) begin
        if (reads == 1 && txn.start_cycle != reference + 1 + offset)
          fail($sformatf("%s: testbench: first read set up at write + %0d", label,
                         txn.start_cycle - reference - 1));
        if (txn.waits != DIRECT_WAITS)
          fail($sformatf("%s: read %0d of STATUS took %0d wait states", label, reads, txn.waits));
      end
      if (reads > 1 && txn.start_cycle != last_end + 1)
        fail($sformatf("%s: testbench: read %0d not back to back", label, reads));
      last_end = txn.end_cycle;

      in_progress = txn.rdata[busy_bit];
      ended = txn.rdata[done_bit];
      if (in_progress || ended) taken = 1'b1;
      if (taken && !in_progress && !ended)
        fail($sformatf(
             "%s: read %0d (setup at reference + %0d) returned %08h, the command neither in progress nor ended",
             label, reads, txn.start_cycle - 1 - reference, txn.rdata));
      if (was_done && !ended)
        fail($sformatf("%s: read %0d returned %08h after the done bit had read 1", label, reads,
                       txn.rdata));
      if (txn.rdata[other_bit] || txn.rdata[ST_CMD_ERR] ||
          (command == POWER_ON && (txn.rdata & STICKY_BITS) != '0))
        fail($sformatf("%s: read %0d returned %08h", label, reads, txn.rdata));
      was_done = ended;

      if (taken && !in_progress) break;
      if (reads == READ_LIMIT) begin
        fail($sformatf("%s: still %s after %0d reads, STATUS %08h", label,
                       taken ? "in progress" : "not taken", reads, txn.rdata));
        return;
      end
    end
    note($sformatf("%s: %0d reads, in progress to reference + %0d", label, reads,
                   txn.start_cycle - 1 - reference));

    // the done bit stays set
    transfer(1'b0, REG_STATUS, '0, txn);
    if (!txn.rdata[done_bit])
      fail($sformatf("%s: the read after the last one returned %08h", label, txn.rdata));
  endtask

  // One command from one source, with the reads starting `offset` cycles
  // after the reference. The array is the RANGE of a RUN.
  static task trial(input int command, input int id, input source_e source, input int offset);
    cnm_apb_bfm_pkg::apb_txn_t txn;
    logic [31:0] want;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    logic [TAP_STATUS_W-1:0] tap_status;
    logic [31:0] tap_data;
    longint unsigned reference;
    int ids[$];
    int count;
    string label;

    label = $sformatf("%s by %s", command_name(command), (source == SOURCE_APB) ? "APB" : "TAP");
    if (command == CTRL_RUN) label = $sformatf("%s of array %0d", label, id);
    label = $sformatf("%s, offset %0d", label, offset);
    ids = '{id};

    // settings and the model
    if (command == CTRL_RUN) begin
      u_h.apb_write(REG_RANGE, 32'(id << RANGE_LAST_LSB | id << RANGE_FIRST_LSB));
      u_h.apb_write(REG_ALGO, 32'(ALG_INIT));
      u_h.predict_run(ids, ALG_INIT);
      if (any_fail(id) || kept_unrepairable(id))
        fail($sformatf("%s: model: array %0d fails", label, id));
    end
    if (command == CTRL_FUSE_PROG) begin
      count = program_records(img, expected);
      program_map_records(img_map, expected, count);
      if (count != 0) fail($sformatf("%s: model: %0d fuse candidates", label, count));
    end
    u_h.apb_write(REG_STATUS, CLEAR_VALUE);
    u_h.apb_write(REG_IRQ_STATUS, '1);
    check_rest(32'(1) << ST_FUNC_READY | 32'(1) << ST_POWERON_DONE, {label, ", before"});

    // command and reads
    if (source == SOURCE_APB) begin
      transfer(1'b1, REG_CTRL, 32'(1) << command, txn);
      if (txn.err !== 1'b0) fail($sformatf("%s: CTRL write pslverr %b", label, txn.err));
      reference = txn.end_cycle;
      read_through(command, source, offset, reference, label);
    end else begin
      reference = u_h.u_apb.cycle;
      fork
        u_h.tap_scan(1'b1, REG_CTRL, 32'(1) << command, tap_status, tap_data);
        read_through(command, source, offset, reference, label);
      join
      u_h.tap_scan(1'b0, REG_ID, '0, tap_status, tap_data);
      if (tap_status[TAP_ST_DONE] !== 1'b1 || tap_status[TAP_ST_BUSY] !== 1'b0 ||
          tap_status[TAP_ST_ERR] !== 1'b0)
        fail($sformatf("%s: TAP status %03b after the CTRL write", label, tap_status));
    end

    // the end as the model has it
    want = 32'(1) << ST_FUNC_READY | 32'(1) << ST_POWERON_DONE;
    if (command == CTRL_FUSE_PROG) begin
      want[ST_FUSE_DONE] = 1'b1;
      check_rest(want, {label, ", after"});
      check_irq_status(32'(1) << IRQ_FUSE_DONE, label);
      transfer(1'b0, REG_FUSE, '0, txn);
      if (txn.rdata !== {16'h0, 8'(fuse_bad), 8'(fuse_used)})
        fail($sformatf("%s: FUSE %08h, the model has %0d used and %0d bad", label, txn.rdata,
                       fuse_used, fuse_bad));
      if (u_h.u_efuse.peek(fuse_used) !== '0)
        fail($sformatf("%s: fuse slot %0d written", label, fuse_used));
    end else begin
      want[ST_RUN_DONE] = 1'b1;
      if (command == CTRL_RUN) want[ST_IN_USE_UNREP] = in_use_unrepairable();
      supply_tests::wait_func_ready(label);
      check_rest(want, {label, ", after"});
      check_irq_status(32'(1) << IRQ_RUN_DONE, label);
      u_h.check_arrays(ids, label);
    end
  endtask

  // A power-on without BIST with the reads starting `offset` cycles after
  // the first cycle with i_rst_n high
  static task power_on_trial(input int offset);
    string label;
    label = $sformatf("power-on, offset %0d", offset);
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    fork
      u_h.power_on(1'b0, label);
      begin
        longint unsigned reference;
        wait (u_h.rst_n === 1'b0);
        wait (u_h.rst_n === 1'b1);
        @(posedge u_h.clk);
        reference = u_h.u_apb.cycle;
        read_through(POWER_ON, SOURCE_RESET, offset, reference, label);
      end
    join
    check_rest(32'(1) << ST_FUNC_READY | 32'(1) << ST_POWERON_DONE, {label, ", after"});
    check_irq_status(32'(1) << IRQ_POWERON_DONE, label);
  endtask

  static task start(input string label);
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    u_h.power_on(1'b0, label);
  endtask

  // One tag array, ALGO 5, the APB as the source and the five phases of the
  // reads
  static task test_done();
    start("power-on without BIST");
    for (int offset = 0; offset < 5; offset++) trial(CTRL_RUN, TAG_ARRAY, SOURCE_APB, offset);
    for (int offset = 0; offset < 5; offset++) trial(CTRL_RELOAD, TAG_ARRAY, SOURCE_APB, offset);
    for (int offset = 0; offset < 5; offset++) trial(CTRL_FUSE_PROG, TAG_ARRAY, SOURCE_APB, offset);
  endtask

  // Offsets 0 to 9: power-on flows, then a tag, a data and a snoop-filter
  // array (the last two drawn from the seed), with the CTRL write by the
  // APB and by the TAP
  static task test_sweep();
    int ids[3];
    int unsigned draw;
    draw = seed * 32'h9E37_79B9;
    ids = '{TAG_ARRAY, int'(draw % NUM_DAT_ARRAYS),
            sf_id(int'((draw >> 8) % NUM_BANKS), int'((draw >> 16) % SFS_PER_BANK))};
    note($sformatf("arrays %0d, %0d and %0d", ids[0], ids[1], ids[2]));
    for (int offset = 0; offset < 10; offset++) power_on_trial(offset);
    for (int source = SOURCE_APB; source <= SOURCE_TAP; source++) begin
      foreach (ids[i])
        for (int offset = 0; offset < 10; offset++)
          trial(CTRL_RUN, ids[i], source_e'(source), offset);
      for (int offset = 0; offset < 10; offset++)
        trial(CTRL_RELOAD, ids[0], source_e'(source), offset);
      for (int offset = 0; offset < 10; offset++)
        trial(CTRL_FUSE_PROG, ids[0], source_e'(source), offset);
    end
  endtask

endclass
