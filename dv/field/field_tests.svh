// Register, interrupt, offline, reset and recorder tests of the field build

class field_tests;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  static function void note(input string msg);
    u_h.note(msg);
  endfunction

  static task cycles(input int unsigned count);
    repeat (count) @(posedge u_h.clk);
  endtask

  // Register access through either port
  static task reg_write(input bit tap, input logic [REG_ADDR_W-1:0] addr,
                           input logic [31:0] data, input bit expect_err = 1'b0);
    if (tap) u_h.tap_write(addr, data, expect_err);
    else u_h.apb_write(addr, data, expect_err);
  endtask

  static task reg_read(input bit tap, input logic [REG_ADDR_W-1:0] addr,
                          output logic [31:0] data, input bit expect_err = 1'b0);
    if (tap) u_h.tap_read(addr, data, expect_err);
    else u_h.apb_read(addr, data, expect_err);
  endtask

  static function string port_name(input bit tap);
    return tap ? "TAP" : "APB";
  endfunction

  // Registers written through one port and read through the other
  static task test_regs();
    logic [REG_ADDR_W-1:0] addrs[$];
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] want;

    u_h.power_on(1'b0, "power-on");
    addrs = '{REG_BUDGET, REG_ALGO, REG_BGSEL, REG_RANGE, REG_SEL, REG_IRQ_ENABLE};
    for (int e = 0; e < MAX_ELEMS; e++) addrs.push_back(REG_ELEM0 + REG_ADDR_W'(e));

    // reset values through both ports
    reg_read(1'b0, REG_ID, data);
    if (data !== REG_ID_VALUE) fail($sformatf("APB read of ID %08h", data));
    reg_read(1'b1, REG_ID, data);
    if (data !== REG_ID_VALUE) fail($sformatf("TAP read of ID %08h", data));
    foreach (addrs[i]) begin
      reg_read(addrs[i] % 2 == 0, addrs[i], data);
      if (data !== core_reset_value(addrs[i]))
        fail($sformatf(
             "0x%03h reads %08h after reset, expected %08h",
             addrs[i],
             data,
             core_reset_value(
                 addrs[i]
             )
             ));
    end

    // one port writes, the other reads
    for (int round = 0; round < 2; round++) begin
      foreach (addrs[i]) begin
        value = $urandom;
        if (addrs[i] == REG_RANGE) value = 32'h0000_B300;
        // the element count is given for 1 to 16 only
        if (addrs[i] == REG_ALGO) value[8:4] = 5'($urandom_range(1, 16));
        reg_write(round == 0, addrs[i], value);
        reg_read(round != 0, addrs[i], data);
        want = core_readback(addrs[i], value);
        if (data !== want)
          fail($sformatf(
               "0x%03h written %08h by %s reads %08h by %s, expected %08h",
               addrs[i],
               value,
               port_name(
                   round == 0
               ),
               data,
               port_name(
                   round != 0
               ),
               want
               ));
      end
    end
    u_h.apb_write(REG_IRQ_ENABLE, 32'h0);

    // a direct register answers after exactly three wait states with the TAP idle
    for (int n = 0; n < 4; n++) begin
      apb_txn_t txn;
      u_h.u_apb.transfer(n % 2, {REG_SEL, 2'b00}, 32'(n), 4'hF, 3'b001, txn);
      if (txn.err !== 1'b0 || txn.waits != 3)
        fail($sformatf(
             "%s of SEL: %0d wait states, pslverr %b", n % 2 ? "write" : "read", txn.waits, txn.err
             ));
    end

    // both ports at once, on their own registers and on a shared one
    test_concurrent();
  endtask

  // The APB streams over ELEM0 to ELEM7 and the TAP over ELEM8 to ELEM15
  // while both write BUDGET. Each access is atomic, so every read shows a
  // value that one of the two wrote.
  static task test_concurrent();
    logic [31:0] shadow[MAX_ELEMS];
    logic [31:0] budget_values[$];
    logic [31:0] data;
    int unsigned apb_done;
    for (int e = 0; e < MAX_ELEMS; e++) begin
      shadow[e] = $urandom;
      reg_write(e >= 8, REG_ELEM0 + REG_ADDR_W'(e), shadow[e]);
    end
    budget_values = '{32'd16};
    apb_done = 0;
    fork
      begin
        for (int n = 0; n < 300; n++) begin
          int e;
          e = n % 8;
          if (n % 3 == 0) begin
            shadow[e] = $urandom;
            u_h.apb_write(REG_ELEM0 + REG_ADDR_W'(e), shadow[e]);
          end else if (n % 7 == 0) begin
            budget_values.push_back(32'(1 + n % 32));
            u_h.apb_write(REG_BUDGET, 32'(1 + n % 32));
          end else begin
            u_h.apb_read(REG_ELEM0 + REG_ADDR_W'(e), data);
            if (data !== shadow[e])
              fail($sformatf("APB read ELEM%0d %08h, expected %08h", e, data, shadow[e]));
          end
          apb_done++;
        end
      end
      begin
        for (int n = 0; n < 24; n++) begin
          int e;
          e = 8 + n % 8;
          if (n % 2 == 0) begin
            shadow[e] = $urandom;
            u_h.tap_write(REG_ELEM0 + REG_ADDR_W'(e), shadow[e]);
          end else if (n % 5 == 0) begin
            u_h.tap_read(REG_BUDGET, data);
            if (!(data inside {budget_values}))
              fail($sformatf("TAP read BUDGET %0d, never written", data));
          end else begin
            u_h.tap_read(REG_ELEM0 + REG_ADDR_W'(e), data);
            if (data !== shadow[e])
              fail($sformatf("TAP read ELEM%0d %08h, expected %08h", e, data, shadow[e]));
          end
        end
      end
    join
    for (int e = 0; e < MAX_ELEMS; e++) begin
      reg_read(e < 8, REG_ELEM0 + REG_ADDR_W'(e), data);
      if (data !== shadow[e])
        fail($sformatf("ELEM%0d %08h after both streams, expected %08h", e, data, shadow[e]));
    end
    note($sformatf("%0d APB accesses ran beside 24 TAP accesses", apb_done));
  endtask

  // A transfer that the slave must refuse: PSLVERR, PRDATA 0 and, for those
  // checked in the setup phase, no wait state
  static task refused(input bit write, input logic [APB_ADDR_W-1:0] paddr,
                         input logic [3:0] strb, input logic [2:0] prot, input bit at_setup,
                         input string label);
    apb_txn_t txn;
    u_h.u_apb.transfer(write, paddr, $urandom, strb, prot, txn);
    if (txn.err !== 1'b1) fail($sformatf("%s: pslverr %b", label, txn.err));
    if (txn.rdata !== 32'h0) fail($sformatf("%s: prdata %08h", label, txn.rdata));
    if (at_setup && txn.waits != 0) fail($sformatf("%s: %0d wait states", label, txn.waits));
  endtask

  static task expect_value(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] want,
                              input string label);
    logic [31:0] data;
    u_h.apb_read(addr, data);
    if (data !== want)
      fail($sformatf("%s: 0x%03h reads %08h, expected %08h", label, addr, data, want));
  endtask

  // Every APB error of the specification
  static task test_apb_errors();
    logic [REG_ADDR_W-1:0] unknown[$];
    logic [31:0] data;
    apb_txn_t txn;

    u_h.power_on(1'b0, "power-on");
    u_h.apb_write(REG_SEL, 32'd33);
    u_h.apb_write(REG_ELEM0 + 3, 32'h1234_5678);

    // misaligned addresses, reads and writes
    for (int low = 1; low < 4; low++) begin
      refused(1'b0, {REG_ID, 2'(low)}, 4'h0, 3'b001, 1'b1, $sformatf("read at ID + %0d", low));
      refused(1'b1, {REG_SEL, 2'(low)}, 4'hF, 3'b001, 1'b1, $sformatf("write at SEL + %0d", low));
    end
    expect_value(REG_SEL, 32'd33, "after misaligned writes");

    // every partial strobe, and unprivileged writes
    for (int strb = 0; strb < 15; strb++)
      refused(1'b1, {REG_SEL, 2'b00}, 4'(strb), 3'b001, 1'b1, $sformatf(
              "write with PSTRB %04b", strb));
    for (int prot = 0; prot < 8; prot += 2)
      refused(1'b1, {REG_SEL, 2'b00}, 4'hF, 3'(prot), 1'b1, $sformatf("write with PPROT %03b", prot
              ));
    expect_value(REG_SEL, 32'd33, "after refused writes");

    // reads at every PPROT and any PSTRB, writes at every privileged PPROT
    for (int prot = 0; prot < 8; prot++) begin
      u_h.u_apb.transfer(1'b0, {REG_ID, 2'b00}, '0, 4'($urandom), 3'(prot), txn);
      if (txn.err !== 1'b0 || txn.rdata !== REG_ID_VALUE)
        fail($sformatf("read with PPROT %03b: pslverr %b data %08h", prot, txn.err, txn.rdata));
      if (prot % 2 == 1) begin
        u_h.u_apb.transfer(1'b1, {REG_SEL, 2'b00}, 32'(prot), 4'hF, 3'(prot), txn);
        if (txn.err !== 1'b0 || txn.rdata !== 32'h0)
          fail($sformatf("write with PPROT %03b: pslverr %b prdata %08h", prot, txn.err, txn.rdata
               ));
        expect_value(REG_SEL, 32'(prot), $sformatf("write with PPROT %03b", prot));
      end
    end

    // unknown registers, over the APB and the TAP
    unknown = '{12'h00E, 12'h00F, 12'h022, 12'h03F, 12'h0A4, 12'h0BF, 12'h100, 12'h7FF, 12'hFFF};
    for (int a = REG_REC_BASE + REC_NUM_REGS; a < REG_REC_BASE + 32; a++)
      unknown.push_back(REG_ADDR_W'(a));
    for (int a = REG_LBIST_BASE + LBIST_STATUS + 1; a < REG_LBIST_BASE + 32; a++)
      unknown.push_back(REG_ADDR_W'(a));
    foreach (unknown[i]) begin
      refused(1'b0, {unknown[i], 2'b00}, 4'h0, 3'b001, 1'b0, $sformatf("read of 0x%03h", unknown[i]
              ));
      refused(1'b1, {unknown[i], 2'b00}, 4'hF, 3'b001, 1'b0, $sformatf("write of 0x%03h", unknown[i]
              ));
    end
    u_h.tap_read(12'h022, data, 1'b1);
    u_h.tap_write(12'h0FF, 32'h1, 1'b1);

    // a unit refuses the window while the recorder records
    refused(1'b0, {REG_REC_RD_LO, 2'b00}, 4'h0, 3'b001, 1'b0, "RD_LO while recording");
    refused(1'b0, {REG_REC_RD_HI, 2'b00}, 4'h0, 3'b001, 1'b0, "RD_HI while recording");

    // ELEM writes while BUSY, from the write of RUN on, through both ports
    u_h.apb_write(REG_RANGE, 32'h0000_1F00);
    u_h.apb_write(REG_ALGO, 32'(ALG_MARCH_CM));
    u_h.apb_write(REG_CTRL, 32'h1 << CTRL_RUN);
    refused(1'b1, {REG_ELEM0 + REG_ADDR_W'(3), 2'b00}, 4'hF, 3'b001, 1'b0,
            "ELEM3 write right after RUN");
    u_h.apb_read(REG_STATUS, data);
    if (!data[ST_BUSY]) fail($sformatf("STATUS %08h right after RUN", data));
    u_h.tap_write(REG_ELEM0 + 3, 32'hDEAD_BEEF, 1'b1);
    refused(1'b1, {REG_ELEM0 + REG_ADDR_W'(9), 2'b00}, 4'hF, 3'b001, 1'b0,
            "ELEM9 write while BUSY");
    u_h.apb_write(REG_ALGO, 32'(ALG_MARCH_X));
    expect_value(REG_ALGO, 32'(ALG_MARCH_X), "ALGO written while BUSY");
    expect_value(REG_ELEM0 + 3, 32'h1234_5678, "ELEM3 after refused writes");
    expect_value(REG_ELEM0 + 9, 32'h0, "ELEM9 after a refused write");
    wait_status(ST_RUN_DONE, "RUN for the BUSY checks");
    u_h.apb_write(REG_ELEM0 + 9, 32'h0000_00C1);
    expect_value(REG_ELEM0 + 9, 32'h0000_00C1, "ELEM9 written after the run");
  endtask

  // Interrupt of each source that the pins can raise
  static task expect_irq_status(input logic [NUM_IRQ-1:0] want, input logic [NUM_IRQ-1:0] care,
                                   input string label);
    logic [31:0] data;
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (((data[NUM_IRQ-1:0] ^ want) & care) != '0 || data[31:NUM_IRQ] != '0)
      fail($sformatf("%s: IRQ_STATUS %03h, expected %03h under %03h", label, data, want, care));
  endtask

  // Called right after the APB write that changed the model: the line
  // follows in the next cycle
  static task expect_line(input irq_model model, input string label);
    @(posedge u_h.clk);
    @(negedge u_h.clk);
    if (u_h.irq !== model.line())
      fail($sformatf(
           "%s: o_irq %b, expected %b (status %03h enable %03h)",
           label,
           u_h.irq,
           model.line(),
           model.status,
           model.enable
           ));
  endtask

  // Sets a source's enable alone, sees the line rise, masks it, clears it
  static task irq_cycle(input irq_model model, input int source, input string label);
    logic [31:0] data;
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (!data[source]) fail($sformatf("%s: IRQ_STATUS %03h without bit %0d", label, data, source));
    model.status = data[NUM_IRQ-1:0];
    model.raise(source);
    expect_line(model, {label, ", masked"});
    model.write_enable(32'(1) << source);
    u_h.apb_write(REG_IRQ_ENABLE, 32'(1) << source);
    expect_line(model, {label, ", enabled"});
    model.write_status(32'(1) << source);
    u_h.apb_write(REG_IRQ_STATUS, 32'(1) << source);
    expect_line(model, {label, ", cleared"});
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (data[source]) fail($sformatf("%s: bit %0d not cleared by writing 1", label, source));
    model.write_enable(0);
    u_h.apb_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  static task run_command(input bit tap, input int first, input int last, input int alg,
                             input string label);
    logic [31:0] data;
    longint unsigned start;
    reg_write(tap, REG_ALGO, 32'(alg));
    reg_write(tap, REG_BGSEL, 32'h1);
    reg_write(tap, REG_RANGE, 32'((last << 8) | first));
    reg_write(tap, REG_STATUS, 32'h1 << ST_RUN_DONE);
    reg_write(tap, REG_CTRL, 32'h1 << CTRL_RUN);
    start = u_h.cycle;
    do begin
      cycles(200);
      reg_read(1'b0, REG_STATUS, data);
    end while (!data[ST_RUN_DONE] && u_h.cycle - start < 4_000_000);
    if (!data[ST_RUN_DONE] || data[ST_CMD_ERR])
      fail($sformatf("%s: run did not end, STATUS %08h", label, data));
    note($sformatf(
         "%s: run of arrays %0d to %0d took about %0d cycles",
         label,
         first,
         last,
         u_h.cycle - start
         ));
  endtask

  static task test_irq();
    irq_model model;
    logic [31:0] data;
    int ids[$];
    model = new();
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();

    u_h.power_on(1'b1, "power-on");
    expect_irq_status(NUM_IRQ'(1) << IRQ_POWERON_DONE, '1, "after power-on");
    reg_read(1'b0, REG_IRQ_ENABLE, data);
    if (data !== 32'h0) fail($sformatf("IRQ_ENABLE %08h after reset", data));
    expect_line(model, "after power-on");
    irq_cycle(model, IRQ_POWERON_DONE, "power-on done");

    // a refused RUN
    reg_write(1'b1, REG_RANGE, 32'h0000_0005);
    reg_write(1'b1, REG_CTRL, 32'h1 << CTRL_RUN);
    irq_cycle(model, IRQ_CMD_ERR, "refused RUN");
    reg_write(1'b0, REG_STATUS, 32'h1 << ST_CMD_ERR);

    // two strobes on a tag port
    u_h.u_cache.raw_strobe_write(PORT_TAG, 3, 4'b0011, 17, '1);
    irq_cycle(model, IRQ_PORT_ERR, "tag strobe error");
    reg_write(1'b0, REG_STATUS, 32'h1 << ST_PORT_ERR);

    // a RELOAD ends with RUN_DONE too
    reg_write(1'b0, REG_CTRL, 32'h1 << CTRL_RELOAD);
    func_forget(0, NUM_ALL_ARRAYS - 1);
    reg_read(1'b0, REG_STATUS, data);
    note($sformatf(
         "STATUS %08h right after RELOAD, bank 0 data ready %b", data, u_h.dat_ready[0]));
    wait_status(ST_RUN_DONE, "reload");
    irq_cycle(model, IRQ_RUN_DONE, "reload done");
    reg_write(1'b0, REG_STATUS, 32'h1 << ST_RUN_DONE);

    // fuse programming with nothing to program
    reg_write(1'b0, REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, "empty programming");
    irq_cycle(model, IRQ_FUSE_DONE, "fuse programming done");
    reg_write(1'b0, REG_STATUS, 32'h1 << ST_FUSE_DONE);

    // an on-demand run over an array that cannot be repaired: six rows with two bad bits each
    for (int r = 0; r < 6; r++) begin
      void'(cnm_fault_pkg::add_stuck_at(40, 10 + 50 * r, 3 + 7 * r, 1));
      void'(cnm_fault_pkg::add_stuck_at(40, 10 + 50 * r, 90 + 5 * r, 0));
    end
    ids = '{40};
    u_h.predict_run(ids, ALG_MARCH_CM);
    run_command(1'b0, 40, 40, ALG_MARCH_CM, "unrepairable run");
    u_h.check_arrays(ids, "unrepairable run");
    expect_irq_status(NUM_IRQ'(1) << IRQ_RUN_DONE | NUM_IRQ'(1) << IRQ_UNREPAIRABLE,
                      NUM_IRQ'(1) << IRQ_RUN_DONE | NUM_IRQ'(1) << IRQ_UNREPAIRABLE, "after run");
    irq_cycle(model, IRQ_RUN_DONE, "run done");
    irq_cycle(model, IRQ_UNREPAIRABLE, "unrepairable");

    // a fuse bit that never blows: the read-back differs
    cnm_fault_pkg::clear_all_faults();
    void'(cnm_fault_pkg::add_stuck_at(52, 77, 12, 1));
    ids = '{52};
    u_h.predict_run(ids, ALG_MARCH_CM);
    run_command(1'b0, 52, 52, ALG_MARCH_CM, "one bad cell");
    u_h.check_arrays(ids, "one bad cell");
    for (int s = 0; s < 4; s++) u_h.u_efuse.set_stuck_low_bit(FUSE_ADDR_W'(s), 5'd31);
    reg_write(1'b0, REG_STATUS, 32'hFFFF_FFFF);
    reg_write(1'b0, REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, "programming into bad slots");
    reg_read(1'b0, REG_STATUS, data);
    if (!data[ST_FUSE_ERR]) fail($sformatf("STATUS %08h after programming into bad slots", data));
    irq_cycle(model, IRQ_FUSE_ERR, "fuse read-back error");

    // every source enabled, then everything cleared at once
    model.write_enable('1);
    u_h.apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    u_h.apb_read(REG_IRQ_STATUS, data);
    model.status = data[NUM_IRQ-1:0];
    expect_line(model, "all enabled");
    model.write_status('1);
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_line(model, "all cleared");
    expect_irq_status('0, '1, "all cleared");
  endtask

  // Power-on with faults, traffic on every port, an on-demand run and fuse
  // programming, as on the factory build
  static task test_offline();
    int ids[$];
    int run_ids[$];
    int checked[$];
    int count;
    logic [31:0] data;
    logic [31:0] want;
    logic [31:0] expected[NUM_FUSE_RECORDS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];

    void'(cnm_fault_pkg::populate(seed, 4));
    u_h.faulty_ids(ids);
    note($sformatf("%0d faulty arrays", ids.size()));
    u_h.u_efuse.erase_all();
    u_h.power_on(1'b1, "power-on with faults");
    reg_read(1'b0, REG_STATUS, data);
    want = 32'h1 << ST_FUNC_READY | 32'h1 << ST_POWERON_DONE;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (ra_min_cost(id, img_start[id]) < 0) want[ST_UNREPAIRABLE] = 1'b1;
    data[ST_TRANSIENT] = 1'b0;
    if (data !== want) fail($sformatf("STATUS %08h after power-on, expected %08h", data, want));
    checked = ids;
    checked.push_back(0);
    checked.push_back(NUM_ALL_ARRAYS - 1);
    u_h.check_arrays(checked, "power-on with faults");

    u_h.u_cache.random_traffic(seed, 3000, '1, 64);
    note($sformatf("traffic: %0d reads checked", u_h.reads_checked));

    // March C- on demand over the first 32 data arrays
    run_ids.delete();
    for (int id = 0; id < 32; id++) run_ids.push_back(id);
    u_h.predict_run(run_ids, ALG_MARCH_CM);
    run_command(1'b0, 0, 31, ALG_MARCH_CM, "on-demand March C-");
    u_h.check_arrays(run_ids, "on-demand March C-");
    u_h.u_cache.random_traffic(seed + 1, 1000, '1, 64);

    // programming: records from the image entries the model accepted
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) images[id] = img_start[id];
    u_h.read_entries(ids, results, images);
    count = program_records(images, expected);
    note($sformatf("expecting %0d fuse records", count));
    reg_write(1'b0, REG_STATUS, 32'hFFFF_FFFF);
    reg_write(1'b0, REG_CTRL, 32'h1 << CTRL_FUSE_PROG);
    wait_status(ST_FUSE_DONE, "programming");
    reg_read(1'b0, REG_STATUS, data);
    if (data[ST_FUSE_BUSY] || data[ST_FUSE_ERR] || data[ST_FUSE_FULL] || data[ST_CMD_ERR])
      fail($sformatf("STATUS %08h after programming", data));
    reg_read(1'b1, REG_FUSE, data);
    if (int'(data[7:0]) != count || data[15:8] != 0)
      fail($sformatf("FUSE %08h, expected %0d used", data, count));
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) begin
      if (s < count && !record_matches(u_h.u_efuse.peek(s), expected[s]))
        fail($sformatf(
             "fuse slot %0d holds %08h, expected %08h", s, u_h.u_efuse.peek(s), expected[s]));
      if (s >= count && u_h.u_efuse.peek(s) != '0)
        fail($sformatf("fuse slot %0d written", s));
    end

    u_h.power_on(1'b0, "power-on from the programmed fuses");
    u_h.check_arrays(checked, "power-on from the programmed fuses");
    u_h.u_cache.random_traffic(seed + 2, 2000, '1, 64);
  endtask

  // Each reset alone in mid-traffic, and an access in the first cycle after it
  static task test_resets();
    logic [31:0] data;
    logic [31:0] sel;
    logic [63:0] scan;
    logic err;
    bit stop;
    bit ready_dropped;
    int unsigned apb_count;
    int unsigned apb_in_reset;
    longint unsigned delay[NUM_PORTS];
    apb_txn_t txn;

    u_h.power_on(1'b0, "power-on");

    // clk reset under APB, TAP and bank traffic. PREADY stays low for the
    // whole reset, which lasts as long as a TAP access.
    u_h.u_apb.max_wait = 100_000;
    stop = 0;
    apb_count = 0;
    apb_in_reset = 0;
    fork
      u_h.u_cache.random_traffic(seed, 2000, '1, 64);
      begin
        while (!stop) begin
          u_h.u_apb.transfer(apb_count % 3 == 0, {REG_SEL, 2'b00}, 32'(apb_count % 176), 4'hF,
                                   3'b001, txn);
          if (txn.reset_seen) begin
            apb_in_reset++;
            if (txn.err !== 1'b1)
              fail($sformatf("APB transfer across the reset ended with pslverr %b", txn.err));
          end else if (txn.err !== 1'b0) begin
            fail($sformatf("APB transfer outside the reset ended with pslverr %b", txn.err));
          end
          apb_count++;
        end
      end
      begin
        cycles(300 + $urandom_range(0, 200));
        @(negedge u_h.clk);
        u_h.rst_n = 1'b0;
        u_h.bist_on_reset = 1'b0;
        // a TAP access while the clk side is in reset is refused
        u_h.tap_read(REG_ID, data, 1'b1);
        u_h.srv_bist = 1'b0;
        u_h.serve(u_h.SRV_PREDICT);
        stop = 1;
        @(negedge u_h.clk);
        u_h.rst_n = 1'b1;
        u_h.release_cycle = u_h.cycle;
      end
    join_any
    wait (stop);
    // the TAP access right after the reset is carried out
    u_h.tap_read(REG_ID, data);
    if (data !== REG_ID_VALUE) fail($sformatf("first TAP read after clk reset %08h", data));
    u_h.wait_ready("clk reset under traffic");
    wait fork;
    note($sformatf("%0d APB transfers, %0d of them met the reset", apb_count, apb_in_reset));
    if (apb_in_reset == 0) fail("no APB transfer met the reset");
    u_h.u_apb.max_wait = 256;

    // a reset starting in each cycle of one APB read, from its setup phase to
    // the cycle after its answer: a transfer that meets the reset ends with
    // PSLVERR after it, any other is carried out
    for (int start = 1; start <= 6; start++) begin
      fork
        u_h.u_apb.transfer(1'b0, {REG_ID, 2'b00}, '0, 4'h0, 3'b001, txn);
        begin
          repeat (start) @(negedge u_h.clk);
          u_h.rst_n = 1'b0;
          repeat (4) @(negedge u_h.clk);
          u_h.rst_n = 1'b1;
        end
      join
      if (txn.reset_seen && (txn.err !== 1'b1 || txn.rdata !== 32'h0))
        fail($sformatf(
             "APB read with the reset from its cycle %0d: pslverr %b data %08h",
             start,
             txn.err,
             txn.rdata
             ));
      if (!txn.reset_seen && (txn.err !== 1'b0 || txn.rdata !== REG_ID_VALUE))
        fail($sformatf(
             "APB read answered before the reset of its cycle %0d: pslverr %b data %08h",
             start,
             txn.err,
             txn.rdata
             ));
      cycles(8);
    end

    // APB access whose setup phase is the first cycle out of reset
    @(negedge u_h.clk);
    u_h.rst_n = 1'b0;
    cycles(u_h.RESET_CYCLES);
    u_h.srv_bist = 1'b0;
    u_h.serve(u_h.SRV_PREDICT);
    @(negedge u_h.clk);
    fork
      u_h.u_apb.transfer(1'b0, {REG_ID, 2'b00}, '0, 4'h0, 3'b000, txn);
      begin
        @(negedge u_h.clk);
        u_h.rst_n = 1'b1;
        u_h.release_cycle = u_h.cycle;
      end
    join
    if (txn.err !== 1'b0 || txn.rdata !== REG_ID_VALUE || txn.reset_seen)
      fail($sformatf(
           "APB read of ID in the first cycle after reset: err %b data %08h", txn.err, txn.rdata));
    // and a bank request waiting for the first ready cycle
    fork
      u_h.u_cache.reset_probe(2, delay);
      begin
        @(negedge u_h.clk);
        u_h.rst_n = 1'b0;
        cycles(u_h.RESET_CYCLES);
        u_h.srv_bist = 1'b0;
        u_h.serve(u_h.SRV_PREDICT);
        @(negedge u_h.clk);
        u_h.rst_n = 1'b1;
        u_h.release_cycle = u_h.cycle;
        u_h.wait_ready("bank probe");
      end
    join
    for (int p = 0; p < NUM_PORTS; p++)
      if (delay[p] != u_h.poweron_cycles)
        fail($sformatf(
             "port %0d took its first request %0d cycles after reset, func_ready after %0d",
             p,
             delay[p],
             u_h.poweron_cycles
             ));

    // TAP reset alone in mid-access, with TCK stopped, under APB and bank traffic
    u_h.tap_write(REG_SEL, 32'd5);
    stop = 0;
    ready_dropped = 0;
    apb_count = 0;
    fork
      u_h.u_cache.random_traffic(seed + 1, 1500, '1, 64);
      begin
        while (!stop) begin
          u_h.u_apb.read_check(REG_ID, data);
          if (data !== REG_ID_VALUE) fail($sformatf("APB read of ID %08h during TAP reset", data));
          apb_count++;
        end
      end
      begin
        u_h.tap_write_cut(REG_SEL, 32'd77, $urandom_range(10, 160));
        u_h.u_tap.tck_stop();
        u_h.u_tap.trst_assert();
        for (int n = 0; n < 100; n++) begin
          @(posedge u_h.clk);
          if (u_h.func_ready !== 1'b1) ready_dropped = 1;
        end
        u_h.u_tap.trst_release();
        u_h.u_tap.tck_start();
        stop = 1;
      end
    join
    if (ready_dropped) fail("func_ready dropped during the TAP reset");
    if (apb_count == 0) fail("no APB access completed during the TAP reset");
    // Test-Logic-Reset holds IDCODE, so a DR scan straight away returns it
    u_h.tap_idle(1);
    u_h.tap_dr(32, '0, scan);
    if (scan[31:0] !== TAP_IDCODE) fail($sformatf("IDCODE after TAP reset %08h", scan[31:0]));
    u_h.tap_read(REG_SEL, sel);
    if (sel != 32'd5 && sel != 32'd77) fail($sformatf("SEL %0d after the cut write", sel));
    u_h.apb_read(REG_SEL, data);
    if (data !== sel) fail($sformatf("SEL %0d over the APB, %0d over the TAP", data, sel));
  endtask

    // Recorder
  static task rec_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    apb_txn_t txn;
    rec_action_t action;
    u_h.u_apb.transfer(1'b1, {addr, 2'b00}, data, 4'hF, 3'b001, txn);
    if (txn.err !== 1'b0) fail($sformatf("recorder write 0x%03h: pslverr %b", addr, txn.err));
    action.first = txn.start_cycle;
    action.last  = txn.end_cycle;
    action.addr  = addr;
    action.data  = data;
    rec_log(action);
  endtask

  // A reset of the clk domain without BIST, from which the model starts
  static task rec_power_on();
    u_h.power_on(1'b0, "power-on");
    rec_origin = u_h.release_cycle;
    rec_clear();
    for (int b = 0; b < NUM_BANKS; b++) idle_events[b] = '0;
  endtask

  // Runs the model from the reset to cycle `last`. Action `moved` (-1 for
  // none) takes effect at cycle `moved_at` instead of the end of its span.
  static function rec_model simulate(input longint last, input int moved = -1,
                                        input longint moved_at = 0, input int moved2 = -1,
                                        input longint moved2_at = 0);
    rec_model model;
    coh_evt_t events[longint][NUM_BANKS];
    longint at[$];
    cnm_event_bfm_pkg::evt_log_t entry;
    model = new();
    foreach (u_h.u_evt.log[i]) begin
      entry = u_h.u_evt.log[i];
      if (entry.in_reset || entry.cycle < rec_origin) continue;
      if (!events.exists(entry.cycle)) events[entry.cycle] = idle_events;
      events[entry.cycle][entry.bank] = entry.evt;
    end
    foreach (rec_actions[i]) begin
      at.push_back((i == moved) ? moved_at : (i == moved2) ? moved2_at : rec_actions[i].last);
    end
    for (longint t = rec_origin; t <= last; t++) begin
      foreach (rec_actions[i])
      if (at[i] == t) model.write(rec_actions[i].addr, rec_actions[i].data);
      if (events.exists(t)) model.step(t, events[t]);
      else model.step(t, idle_events);
    end
    return model;
  endfunction

  // Registers and the whole readout window, read while frozen
  static task rec_read(output rec_readout_t out);
    logic [31:0] lo;
    logic [31:0] hi;
    int unsigned w;
    for (int r = 0; r < REC_NUM_REGS; r++) begin
      if (REG_REC_BASE + r inside {REG_REC_RD_LO, REG_REC_RD_HI}) begin
        out.regs[r] = '0;
        continue;
      end
      u_h.apb_read(REG_REC_BASE + REG_ADDR_W'(r), out.regs[r]);
    end
    out.window.delete();
    w = out.regs[REG_REC_COUNT-REG_REC_BASE][26:16];
    if (!out.regs[REG_REC_STATUS-REG_REC_BASE][REC_ST_FROZEN]) return;
    for (int i = 0; i < w; i++) begin
      u_h.apb_write(REG_REC_RD_INDEX, 32'(i));
      u_h.apb_read(REG_REC_RD_LO, lo);
      u_h.apb_read(REG_REC_RD_HI, hi);
      out.window.push_back({hi, lo});
    end
  endtask

  // Differences between a readout and the model, "" when none
  static function string rec_compare(input rec_readout_t got, input rec_model model,
                                        input bit with_window);
    string text;
    logic [31:0] want;
    text = "";
    for (int r = 0; r < REC_NUM_REGS; r++) begin
      logic [REG_ADDR_W-1:0] addr;
      addr = REG_REC_BASE + REG_ADDR_W'(r);
      if (addr inside {REG_REC_CTRL, REG_REC_RD_INDEX, REG_REC_RD_LO, REG_REC_RD_HI}) continue;
      want = model.read(addr);
      if (got.regs[r] !== want)
        text = {text, $sformatf(" 0x%03h=%08h (model %08h)", addr, got.regs[r], want)};
    end
    if (!with_window) return text;
    if (got.window.size() != model.window())
      return {
        text, $sformatf(" window %0d entries (model %0d)", got.window.size(), model.window())
      };
    foreach (got.window[i]) begin
      if (got.window[i] !== model.window_entry(i)) begin
        text = {
          text, $sformatf(" entry %0d %016h (model %016h)", i, got.window[i], model.window_entry(i))
        };
        break;
      end
    end
    return text;
  endfunction

  // Checks a frozen readout against the model, which is run with the
  // actions listed in `search` moved over every cycle of their span. More
  // than one placement may fit, since idle cycles change nothing.
  static task rec_check(input string label, input int search[$] = '{});
    rec_readout_t got;
    rec_model model;
    string diff;
    string first_diff;
    string gap;
    longint last;
    int fits;
    rec_read(got);
    last = u_h.cycle;
    fits = 0;
    if (search.size() == 0) begin
      model = simulate(last);
      first_diff = rec_compare(got, model, 1'b1);
      fits = (first_diff == "");
    end else begin
      int a0;
      int a1;
      a0 = search[0];
      a1 = (search.size() > 1) ? search[1] : -1;
      first_diff = "";
      for (longint c0 = rec_actions[a0].first; c0 <= rec_actions[a0].last; c0++) begin
        for (
            longint c1 = (a1 < 0) ? 0 : rec_actions[a1].first;
            c1 <= ((a1 < 0) ? 0 : rec_actions[a1].last);
            c1++
        ) begin
          model = simulate(last, a0, c0, a1, c1);
          diff  = rec_compare(got, model, 1'b1);
          if (diff == "") fits++;
          else if (first_diff == "") first_diff = diff;
        end
      end
    end
    if (fits == 0) fail($sformatf("%s: readout differs from the model:%s", label, first_diff));
    gap = check_contiguous(got.window);
    if (gap != "") fail($sformatf("%s: %s", label, gap));
    foreach (got.window[i]) begin
      if (got.window[i][63] && (got.window[i][39:32] < 1 || got.window[i][39:32] > NUM_BANKS))
        fail($sformatf(
             "%s: loss record %016h counts %0d", label, got.window[i], got.window[i][39:32]));
    end
    note($sformatf(
         "%s: %0d records in the window, %0d loss records, SEQ %0d, LOSS %0d, MISR %08h",
         label,
         got.window.size(),
         loss_records(
             got.window
         ),
         got.regs[REG_REC_SEQ-REG_REC_BASE],
         got.regs[REG_REC_LOSS-REG_REC_BASE],
         got.regs[REG_REC_MISR-REG_REC_BASE]
         ));
  endtask

  static function int loss_records(input logic [63:0] recs[$]);
    int count;
    count = 0;
    foreach (recs[i]) count += recs[i][63];
    return count;
  endfunction

  static task quiet(input int unsigned count = 40);
    u_h.u_evt.wait_idle();
    cycles(count);
  endtask

  // The model against the worked examples of the recorder's description
  static task rec_model_selftest();
    rec_model model;
    coh_evt_t evts[NUM_BANKS];
    logic [63:0] recs[$];
    model = new();
    model.write(REG_REC_CTRL, 32'h1);
    // eight banks every cycle: the first loss record counts the seven banks after bank 0
    for (int t = 0; t < 40; t++) begin
      for (int b = 0; b < NUM_BANKS; b++) evts[b] = '{1'b1, 3'(b), 7'(t), 4'(b), 2'(t)};
      model.step(t, evts);
    end
    for (int b = 0; b < NUM_BANKS; b++) evts[b] = '0;
    for (int t = 40; t < 80; t++) model.step(t, evts);
    model.write(REG_REC_CTRL, 32'h1 << REC_FREEZE);
    model.step(80, evts);
    recs.delete();
    for (int i = 0; i < model.window(); i++) recs.push_back(model.window_entry(i));
    if (check_contiguous(recs) != "") fail({"model: ", check_contiguous(recs)});
    if (model.max_loss_count != NUM_BANKS)
      fail($sformatf("model: longest loss run %0d", model.max_loss_count));
    // sequence 16 takes the last free slot, then runs of 7 and 8
    if (recs[16][63] || recs[16][15:0] != 16 || !recs[17][63] || recs[17][15:0] != 17 ||
        recs[17][39:32] != 7 || recs[18][15:0] != 24 || recs[18][39:32] != 8)
      fail($sformatf("model: records 16 to 18 are %016h %016h %016h", recs[16], recs[17], recs[18]
           ));

    // PRE = 4, POST = 3, trigger record at index 10: window of 7, indices 6 to 12
    model = new();
    model.write(REG_REC_PRE, 4);
    model.write(REG_REC_POST, 3);
    model.write(REG_REC_TRIG_VAL, 32'h7_0000);
    model.write(REG_REC_TRIG_MSK, 32'h7_0000);
    model.write(REG_REC_CTRL, 32'h3);
    for (int t = 0; t < 100; t++) begin
      for (int b = 0; b < NUM_BANKS; b++) evts[b] = '0;
      if (t % 4 == 0) evts[(t/4==10)?7 : 1] = '{1'b1, 3'd2, 7'(t), 4'd3, 2'd1};
      model.step(t, evts);
    end
    if (!model.frozen || model.window() != 7 || model.window_entry(
            4
        ) [15:0] != 10 || model.window_entry(
            0
        ) [15:0] != 6 || model.window_entry(
            6
        ) [15:0] != 12)
      fail($sformatf(
           "model: PRE 4 POST 3 example gives window %0d, entries %0d..%0d",
           model.window(),
           model.window_entry(
               0
           ) [15:0],
           model.window_entry(
               6
           ) [15:0]
           ));
  endtask

  // Filters, loss under load, freeze, readout and restart
  static task test_rec_basic();
    rec_model model;
    rec_readout_t got;
    logic [31:0] data;
    logic [31:0] first_misr;
    string diff;

    rec_model_selftest();
    rec_power_on();

    // reset values, and the window refused while recording
    model = new();
    for (int r = 0; r < REC_NUM_REGS; r++) begin
      logic [REG_ADDR_W-1:0] addr;
      addr = REG_REC_BASE + REG_ADDR_W'(r);
      if (addr inside {REG_REC_RD_LO, REG_REC_RD_HI}) continue;
      u_h.apb_read(addr, data);
      if (data !== model.read(addr))
        fail($sformatf("0x%03h reads %08h after reset, expected %08h", addr, data, model.read(addr)
             ));
    end
    u_h.apb_read(REG_REC_RD_LO, data, 1'b1);
    if (data !== 32'h0) fail($sformatf("refused RD_LO returned %08h", data));
    u_h.apb_read(REG_REC_RD_HI, data, 1'b1);
    for (int a = REG_REC_BASE + REC_NUM_REGS; a < REG_REC_BASE + 32; a++) begin
      u_h.apb_read(REG_ADDR_W'(a), data, 1'b1);
      u_h.apb_write(REG_ADDR_W'(a), 32'hFFFF_FFFF, 1'b1);
    end

    // filtered traffic below the drain rate, then unfiltered traffic above it
    rec_write(REG_REC_FILTER, 32'h7FFF_BFF7);
    rec_write(REG_REC_SET, 32'h0000_0115);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    u_h.u_evt.burst(400, '1, 12);
    quiet();
    rec_write(REG_REC_FILTER, 32'hFFFF_FFFF);
    rec_write(REG_REC_SET, 32'h0);
    u_h.u_evt.burst(300, '1, 25);
    quiet();
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_FREEZE);
    cycles(4);
    rec_check("filtered and loaded traffic");

    // a second FREEZE and a TRIGGER while frozen change nothing
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    rec_write(REG_REC_CTRL, 32'h1 << REC_FREEZE | 32'h1 << REC_TRIGGER);
    cycles(4);
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (data[IRQ_REC_TRIGGER] || data[IRQ_REC_FROZEN])
      fail($sformatf("IRQ_STATUS %03h after commands while frozen", data));
    rec_check("commands while frozen");

    // RESTART clears the run, then the same events with other gaps give the same MISR
    rec_write(REG_REC_CTRL, 32'h1 << REC_RESTART);
    rec_read(got);
    diff = rec_compare(got, simulate(u_h.cycle), 1'b0);
    if (diff != "") fail({"after RESTART:", diff});
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    u_h.u_evt.seed(seed + 7);
    u_h.u_evt.burst(200, '1, 30);
    quiet();
    u_h.apb_read(REG_REC_MISR, first_misr);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_RESTART);
    u_h.u_evt.seed(seed + 7);
    for (int n = 0; n < 200; n++) begin
      u_h.u_evt.post_burst(1, '1, 30);
      u_h.u_evt.align();
      if (n % 3 == 0) for (int b = 0; b < NUM_BANKS; b++) u_h.u_evt.post_gap(b, n % 5);
    end
    quiet();
    u_h.apb_read(REG_REC_MISR, data);
    if (data !== first_misr)
      fail($sformatf(
           "MISR %08h after the same events with other gaps, first run %08h", data, first_misr));
    rec_write(REG_REC_CTRL, 32'h1 << REC_FREEZE);
    cycles(4);
    rec_check("same events with other gaps");
  endtask

  // Saturating eight-bank bursts: contiguous sequence numbers once loss
  // records are expanded, then a wrap of the record RAM
  static task test_rec_saturate();
    logic [31:0] data;
    rec_model_selftest();
    rec_power_on();
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    u_h.u_evt.burst(300, '1, 100);
    quiet();
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_FREEZE);
    cycles(4);
    rec_check("saturating burst");

    rec_write(REG_REC_CTRL, 32'h1 << REC_RESTART);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    for (int n = 0; n < 6; n++) begin
      u_h.u_evt.burst(150 + 37 * n, '1, 100);
      u_h.u_evt.burst(60, 8'hA5, 20);
      u_h.u_evt.burst(40, '1, 60);
    end
    quiet();
    u_h.apb_read(REG_REC_STATUS, data);
    if (!data[REC_ST_WRAPPED])
      fail($sformatf("REC_STATUS %08h without WRAPPED after the bursts", data));
    rec_write(REG_REC_CTRL, 32'h1 << REC_FREEZE);
    cycles(4);
    rec_check("bursts past a wrap");
  endtask

  // Trigger with pre- and post-trigger counts, and the two interrupts
  static task test_rec_trigger();
    coh_evt_t mark;
    logic [31:0] data;
    irq_model irq;
    irq = new();
    rec_model_selftest();
    rec_power_on();
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // the worked example: ten records, the trigger record, then two more
    mark = u_h.u_evt.make(7, 127, 15, 3);
    rec_write(REG_REC_PRE, 4);
    rec_write(REG_REC_POST, 3);
    rec_write(REG_REC_TRIG_VAL, 32'(event_bits(5, mark)));
    rec_write(REG_REC_TRIG_MSK, 32'h7_FFFF);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_TRIG_EN);
    for (int n = 0; n < 20; n++) begin
      u_h.u_evt.align();
      if (n == 10) u_h.u_evt.post(5, mark);
      else u_h.u_evt.post(n % NUM_BANKS, u_h.u_evt.make(n % 7, n, n % 16, n % 4));
      u_h.u_evt.align();
      for (int b = 0; b < NUM_BANKS; b++) u_h.u_evt.post_gap(b, 3);
    end
    quiet();
    u_h.apb_read(REG_REC_STATUS, data);
    if (!data[REC_ST_FROZEN] || !data[REC_ST_TRIGGERED])
      fail($sformatf("REC_STATUS %08h after the trigger example", data));
    u_h.apb_read(REG_REC_COUNT, data);
    if (data[26:16] != 7) fail($sformatf("trigger example: window %0d, expected 7", data[26:16]));
    rec_check("PRE 4 POST 3 example");
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_REC_TRIGGER] || !data[IRQ_REC_FROZEN])
      fail($sformatf("IRQ_STATUS %03h after the trigger example", data));
    irq.status = data[NUM_IRQ-1:0];
    irq.write_enable(32'h1 << IRQ_REC_FROZEN);
    u_h.apb_write(REG_IRQ_ENABLE, 32'h1 << IRQ_REC_FROZEN);
    expect_line(irq, "recorder frozen enabled");
    irq.write_status(32'h1 << IRQ_REC_FROZEN);
    u_h.apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_REC_FROZEN);
    expect_line(irq, "recorder frozen cleared");
    irq.write_enable(32'h1 << IRQ_REC_TRIGGER);
    u_h.apb_write(REG_IRQ_ENABLE, 32'h1 << IRQ_REC_TRIGGER);
    expect_line(irq, "recorder trigger enabled");
    irq.write_status(32'h1 << IRQ_REC_TRIGGER);
    u_h.apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_REC_TRIGGER);
    expect_line(irq, "recorder trigger cleared");
    u_h.apb_write(REG_IRQ_ENABLE, 32'h0);

    // a trigger on bank 2, kind 5 under random load, with losses around it
    rec_write(REG_REC_CTRL, 32'h1 << REC_RESTART);
    rec_write(REG_REC_PRE, 100);
    rec_write(REG_REC_POST, 200);
    rec_write(REG_REC_TRIG_VAL, 32'h2_A000);
    rec_write(REG_REC_TRIG_MSK, 32'h7_E000);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_TRIG_EN);
    u_h.u_evt.burst(300, '1, 10);
    u_h.u_evt.burst(200, '1, 40);
    u_h.u_evt.burst(300, '1, 10);
    quiet();
    rec_check("trigger under load");

    // a trigger event lost in a saturating burst: its loss record is the trigger record
    rec_write(REG_REC_CTRL, 32'h1 << REC_RESTART);
    rec_write(REG_REC_PRE, 20);
    rec_write(REG_REC_POST, 12);
    rec_write(REG_REC_TRIG_VAL, 32'(event_bits(7, mark)));
    rec_write(REG_REC_TRIG_MSK, 32'h7_FFFF);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_TRIG_EN);
    u_h.u_evt.post_burst(40, '1, 100);
    u_h.u_evt.post(7, mark);
    for (int b = 0; b < NUM_BANKS - 1; b++) u_h.u_evt.post(b, u_h.u_evt.random_event());
    u_h.u_evt.post_burst(40, '1, 100);
    quiet();
    rec_check("trigger event lost");

    // the last post-trigger record lands at index 1,023: WRAPPED and FROZEN together
    rec_write(REG_REC_CTRL, 32'h1 << REC_RESTART);
    rec_write(REG_REC_PRE, 0);
    rec_write(REG_REC_POST, 5);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_TRIG_EN);
    for (int n = 0; n < 1030; n++) begin
      u_h.u_evt.align();
      if (n == 1019) u_h.u_evt.post(7, mark);
      else u_h.u_evt.post(n % 7, u_h.u_evt.make(n % 7, n % 128, n % 16, n % 4));
      u_h.u_evt.align();
      for (int b = 0; b < NUM_BANKS; b++) u_h.u_evt.post_gap(b, 1);
    end
    quiet();
    u_h.apb_read(REG_REC_STATUS, data);
    if (data[REC_ST_FROZEN] !== 1'b1 || data[REC_ST_WRAPPED] !== 1'b1 || data[25:16] !== 10'd0)
      fail($sformatf("REC_STATUS %08h after the wrap on the freeze cycle", data));
    rec_check("wrap on the freeze cycle");

    // a TRIGGER command with POST = 0 freezes at once
    rec_write(REG_REC_CTRL, 32'h1 << REC_RESTART);
    rec_write(REG_REC_PRE, 30);
    rec_write(REG_REC_POST, 0);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    u_h.u_evt.burst(200, '1, 10);
    quiet();
    u_h.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_TRIGGER);
    cycles(4);
    rec_check("TRIGGER command with POST 0");
    u_h.apb_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_REC_TRIGGER] || !data[IRQ_REC_FROZEN])
      fail($sformatf("IRQ_STATUS %03h after a TRIGGER command with POST 0", data));
  endtask

  // FREEZE and RESTART given while eight banks keep sending
  static task test_rec_freeze();
    int moved[$];
    rec_model_selftest();
    rec_power_on();
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE);
    u_h.u_evt.post_burst(2000, '1, 70);
    cycles(300);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_RESTART);
    moved.push_back(rec_actions.size() - 1);
    cycles(500);
    rec_write(REG_REC_CTRL, 32'h1 << REC_ENABLE | 32'h1 << REC_FREEZE);
    moved.push_back(rec_actions.size() - 1);
    u_h.u_evt.wait_idle();
    rec_check("RESTART and FREEZE under traffic", moved);
  endtask

  static task wait_status(input int bit_index, input string label);
    logic [31:0] data;
    for (int n = 0; n < 2000; n++) begin
      reg_read(1'b0, REG_STATUS, data);
      if (data[bit_index]) return;
      cycles(100);
    end
    fail($sformatf("%s: STATUS bit %0d not set, STATUS %08h", label, bit_index, data));
  endtask

endclass
