// Recorder unit test against a cycle model written from the specification
module tb_cnm_recorder
  import cnm_pkg::*;
#(
    parameter int unsigned BANKS = NUM_BANKS,
    parameter int unsigned FIFO_SLOTS = 16,
    parameter int unsigned RAM_RECORDS = 1024
);

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned DELTA_SAT = 4095;
  localparam int unsigned LOSS_SAT = 65535;

  // Register offsets and bits, as the specification lists them
  localparam logic [4:0] R_CTRL = 5'h00;
  localparam logic [4:0] R_STATUS = 5'h01;
  localparam logic [4:0] R_FILTER = 5'h02;
  localparam logic [4:0] R_SET = 5'h03;
  localparam logic [4:0] R_TRIG_VAL = 5'h04;
  localparam logic [4:0] R_TRIG_MSK = 5'h05;
  localparam logic [4:0] R_PRE = 5'h06;
  localparam logic [4:0] R_POST = 5'h07;
  localparam logic [4:0] R_COUNT = 5'h08;
  localparam logic [4:0] R_LOSS = 5'h09;
  localparam logic [4:0] R_SEQ = 5'h0A;
  localparam logic [4:0] R_MISR = 5'h0B;
  localparam logic [4:0] R_RD_INDEX = 5'h0C;
  localparam logic [4:0] R_RD_LO = 5'h0D;
  localparam logic [4:0] R_RD_HI = 5'h0E;

  localparam logic [31:0] C_ENABLE = 32'h01;
  localparam logic [31:0] C_TRIG_EN = 32'h02;
  localparam logic [31:0] C_TRIGGER = 32'h10;
  localparam logic [31:0] C_FREEZE = 32'h20;
  localparam logic [31:0] C_RESTART = 32'h40;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  string test_name;
  string line_name;  // name of the test line, printed in the verdict

  coh_evt_t [BANKS-1:0] evt;
  reg_req_t req;
  reg_rsp_t rsp;
  logic irq_trigger;
  logic irq_frozen;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL %s: watchdog after %0d cycles", line_name, cycle);
      $finish;
    end
  end

  cnm_recorder #(
      .EVT_BANKS (BANKS),
      .FIFO_DEPTH(FIFO_SLOTS),
      .RAM_DEPTH (RAM_RECORDS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_evt        (evt),
      .i_reg_req    (req),
      .o_reg_rsp    (rsp),
      .o_irq_trigger(irq_trigger),
      .o_irq_frozen (irq_frozen)
  );

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------

  typedef struct {
    bit loss;
    int unsigned seq;  // first lost number for a loss record
    int unsigned count;
    int unsigned delta;
    bit [2:0] bank;
    bit [2:0] kind;
    bit [6:0] set;
    bit [3:0] way;
    bit [1:0] own;
  } m_entry_t;

  typedef struct {
    bit [2:0] bank;
    bit [2:0] kind;
    bit [6:0] set;
    bit [3:0] way;
    bit [1:0] own;
    bit match;
  } m_event_t;

  // Configuration
  bit m_enable;
  bit m_trig_en;
  bit [7:0] m_kind_mask;
  bit [7:0] m_bank_mask;
  bit [15:0] m_way_mask;
  bit [6:0] m_set_value;
  bit [6:0] m_set_mask;
  bit [18:0] m_trig_value;
  bit [18:0] m_trig_mask;
  int unsigned m_pre;
  int unsigned m_post;
  int unsigned m_rd_index;

  // Run state
  m_entry_t m_fifo[$];
  m_event_t m_pending[$];
  bit m_run_open;
  int unsigned m_run_first;
  int unsigned m_run_count;
  int unsigned m_next_seq;
  bit [31:0] m_misr;
  int unsigned m_loss;
  bit m_loss_seen;
  bit m_frozen;
  bit m_triggered;
  bit m_wrapped;
  int unsigned m_wr_ptr;
  int unsigned m_pre_kept;
  int unsigned m_post_left;
  int unsigned m_post_written;
  int m_trig_seq;  // -1 until the trigger event is captured
  longint m_last_date;  // -1 before the first entry
  bit [63:0] m_ram[RAM_RECORDS];
  bit m_exp_irq_trigger;
  bit m_exp_irq_frozen;
  bit in_reset;  // a reset edge has been seen, so outputs must be quiet

  // Coverage of what the checks saw
  int unsigned n_writes;
  int unsigned n_loss_records;
  int unsigned n_triggers;
  int unsigned n_freezes;
  int unsigned n_wraps;
  int unsigned n_readouts;
  int unsigned n_r9_cycles;
  int unsigned n_trig_loss;
  bit last_trig_loss;

  function automatic int unsigned m_records();
    return m_wrapped ? RAM_RECORDS : m_wr_ptr;
  endfunction

  function automatic int unsigned m_window();
    int unsigned w;
    if (!m_triggered) return m_records();
    w = m_pre_kept + m_post_written;
    return (w > RAM_RECORDS) ? RAM_RECORDS : w;
  endfunction

  function automatic bit [18:0] m_layout(input bit [2:0] bank, input bit [2:0] kind,
                                         input bit [6:0] set, input bit [3:0] way,
                                         input bit [1:0] own);
    return {bank, kind, set, way, own};
  endfunction

  function automatic bit [63:0] m_record(input m_entry_t e);
    bit [63:0] r;
    r = '0;
    r[15:0] = e.seq[15:0];
    r[27:16] = e.delta[11:0];
    if (e.loss) begin
      r[63]    = 1'b1;
      r[39:32] = e.count[7:0];
    end else begin
      r[62:60] = e.bank;
      r[59:57] = e.kind;
      r[56:50] = e.set;
      r[49:46] = e.way;
      r[45:44] = e.own;
    end
    return r;
  endfunction

  // One MISR step, written out from the stage equations
  function automatic bit [31:0] m_misr_step(input bit [31:0] q, input bit [31:0] y);
    bit [31:0] n;
    bit fb;
    // x^32 + x^22 + x^2 + x + 1: stages q32, q22, q2 and q1
    fb   = q[31] ^ q[21] ^ q[1] ^ q[0];
    n[0] = fb ^ y[0];
    for (int i = 1; i < 32; i++) n[i] = q[i-1] ^ y[i];
    return n;
  endfunction

  function automatic bit [31:0] m_fold_word(input m_event_t e);
    bit [31:0] v;
    int unsigned r;
    v = 32'({1'b1, m_layout(e.bank, e.kind, e.set, e.way, e.own)});
    r = 4 * e.bank;
    if (r == 0) return v;
    return (v << r) | (v >> (32 - r));
  endfunction

  function automatic bit m_contains(input m_entry_t e, input int seq);
    int unsigned first;
    int unsigned offset;
    if (seq < 0) return 1'b0;
    first  = e.seq;
    offset = (int'(seq) - int'(first)) & 16'hFFFF;
    return e.loss ? (offset < e.count) : (offset == 0);
  endfunction

  task automatic m_clear_run();
    m_fifo.delete();
    m_pending.delete();
    m_run_open = 1'b0;
    m_run_count = 0;
    m_next_seq = 0;
    m_misr = '0;
    m_loss = 0;
    m_loss_seen = 1'b0;
    m_frozen = 1'b0;
    m_triggered = 1'b0;
    m_wrapped = 1'b0;
    m_wr_ptr = 0;
    m_pre_kept = 0;
    m_post_left = 0;
    m_post_written = 0;
    m_trig_seq = -1;
    m_last_date = -1;
  endtask

  task automatic m_reset();
    m_clear_run();
    m_enable = 1'b0;
    m_trig_en = 1'b0;
    m_kind_mask = '1;
    m_bank_mask = '1;
    m_way_mask = '1;
    m_set_value = '0;
    m_set_mask = '0;
    m_trig_value = '0;
    m_trig_mask = '0;
    m_pre = 0;
    m_post = 0;
    m_rd_index = 0;
  endtask

  function automatic int unsigned m_delta(input longint date);
    longint d;
    if (m_last_date < 0) d = 0;
    else d = date - m_last_date;
    m_last_date = date;
    return (d > DELTA_SAT) ? DELTA_SAT : int'(d);
  endfunction

  // The model takes each cycle at its closing edge, before any register of
  // the design moves, so every value read here is the one of that cycle.
  always @(posedge clk) begin
    bit cmd_trigger;
    bit cmd_freeze;
    bit cmd_restart;
    bit frozen_at_start;
    int unsigned room;
    bit can_write;
    bit wrote;
    bit freeze_now;
    bit trig_point;
    bit [63:0] written;
    int unsigned written_at;
    bit [31:0] word;
    bit any;
    bit losing;
    longint date;
    m_entry_t e;

    // Interrupts expected from the previous cycle
    if (rst_n) begin
      if (irq_trigger !== m_exp_irq_trigger)
        fail($sformatf("o_irq_trigger %b, expected %b", irq_trigger, m_exp_irq_trigger));
      if (irq_frozen !== m_exp_irq_frozen)
        fail($sformatf("o_irq_frozen %b, expected %b", irq_frozen, m_exp_irq_frozen));
    end

    if (!rst_n) begin
      m_reset();
      m_exp_irq_trigger = 1'b0;
      m_exp_irq_frozen  = 1'b0;
      if (rsp.ack && in_reset) fail("register acknowledge during reset");
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;

      // Register write acknowledged in this cycle
      cmd_trigger = 1'b0;
      cmd_freeze = 1'b0;
      cmd_restart = 1'b0;
      if (rsp.ack && req.valid && req.write) begin
        case (req.addr[4:0])
          R_CTRL: begin
            m_enable    = req.wdata[0];
            m_trig_en   = req.wdata[1];
            cmd_restart = req.wdata[6];
            cmd_trigger = req.wdata[4] && !cmd_restart;
            cmd_freeze  = req.wdata[5] && !cmd_restart;
          end
          R_FILTER: begin
            m_kind_mask = req.wdata[7:0];
            m_bank_mask = req.wdata[15:8];
            m_way_mask  = req.wdata[31:16];
          end
          R_SET: begin
            m_set_value = req.wdata[6:0];
            m_set_mask  = req.wdata[14:8];
          end
          R_TRIG_VAL: m_trig_value = req.wdata[18:0];
          R_TRIG_MSK: m_trig_mask = req.wdata[18:0];
          R_PRE: m_pre = req.wdata[9:0];
          R_POST: m_post = req.wdata[9:0];
          R_RD_INDEX: m_rd_index = req.wdata[9:0];
          default: ;
        endcase
      end

      room = FIFO_SLOTS - m_fifo.size();
      frozen_at_start = m_frozen;

      // Record write
      wrote = 1'b0;
      freeze_now = 1'b0;
      trig_point = 1'b0;
      can_write = (m_fifo.size() != 0) && !m_frozen && !cmd_freeze;
      if (!m_triggered && !m_frozen && (cmd_trigger || (can_write && m_contains(
              m_fifo[0], m_trig_seq
          )))) begin
        m_triggered = 1'b1;
        trig_point = 1'b1;
        m_pre_kept = (m_pre < m_records()) ? m_pre : m_records();
        m_post_left = m_post;
        m_post_written = 0;
        n_triggers++;
        last_trig_loss = can_write && m_fifo[0].loss && m_contains(m_fifo[0], m_trig_seq);
        if (last_trig_loss) n_trig_loss++;
      end
      if (can_write && !(m_triggered && m_post_left == 0)) begin
        e = m_fifo.pop_front();
        written = m_record(e);
        written_at = m_wr_ptr;
        m_ram[m_wr_ptr] = written;
        if (m_wr_ptr == RAM_RECORDS - 1) begin
          m_wrapped = 1'b1;
          n_wraps++;
        end
        m_wr_ptr = (m_wr_ptr + 1) % RAM_RECORDS;
        if (m_triggered) begin
          m_post_left--;
          m_post_written++;
        end
        wrote = 1'b1;
        n_writes++;
        if (e.loss) n_loss_records++;
      end
      if (!m_frozen && (cmd_freeze || (m_triggered && m_post_left == 0))) begin
        freeze_now = 1'b1;
        n_freezes++;
      end

      // The design's RAM write in this cycle
      if (u_dut.u_ram.i_ce && u_dut.u_ram.i_we) begin
        if (!wrote) begin
          fail($sformatf(
               "record %h written at %0d, none expected", u_dut.u_ram.i_wdata, u_dut.u_ram.i_addr));
        end else if (int'(u_dut.u_ram.i_addr) != written_at || u_dut.u_ram.i_wdata !== written) begin
          fail($sformatf(
               "record %h written at %0d, expected %h at %0d",
               u_dut.u_ram.i_wdata,
               u_dut.u_ram.i_addr,
               written,
               written_at
               ));
        end
      end else if (wrote) begin
        fail($sformatf("no record written, expected %h at %0d", written, written_at));
      end

      // Queue the events captured in the previous cycle
      if (!frozen_at_start) begin
        word = '0;
        any  = 1'b0;
        foreach (m_pending[i]) begin
          word ^= m_fold_word(m_pending[i]);
          any = 1'b1;
        end
        if (any) m_misr = m_misr_step(m_misr, word);

        date = longint'(cycle) - 1;
        if (room == 1 && m_pending.size() == BANKS) n_r9_cycles++;
        if (m_run_open && room >= 1) begin
          e = '{
              loss: 1'b1,
              seq: m_run_first,
              count: m_run_count,
              delta: m_delta(date),
              bank: 0,
              kind: 0,
              set: 0,
              way: 0,
              own: 0
          };
          m_fifo.push_back(e);
          room--;
          m_run_open = 1'b0;
        end
        losing = m_run_open;
        foreach (m_pending[i]) begin
          int unsigned seq;
          seq = m_next_seq;
          m_next_seq = (m_next_seq + 1) & 16'hFFFF;
          if (m_trig_seq < 0 && m_pending[i].match) m_trig_seq = int'(seq);
          if (!losing && room > 0) begin
            e = '{
                loss: 1'b0,
                seq: seq,
                count: 1,
                delta: m_delta(date),
                bank: m_pending[i].bank,
                kind: m_pending[i].kind,
                set: m_pending[i].set,
                way: m_pending[i].way,
                own: m_pending[i].own
            };
            m_fifo.push_back(e);
            room--;
          end else begin
            if (!m_run_open) begin
              m_run_open  = 1'b1;
              m_run_first = seq;
              m_run_count = 0;
            end
            losing = 1'b1;
            m_run_count++;
            m_loss_seen = 1'b1;
            if (m_loss < LOSS_SAT) m_loss++;
          end
        end
      end
      m_pending.delete();

      // Select the events of this cycle
      for (int b = 0; b < BANKS; b++) begin
        m_event_t s;
        if (evt[b].valid && m_enable && m_kind_mask[evt[b].kind] && m_bank_mask[b] &&
            m_way_mask[evt[b].way] && (((evt[b].set ^ m_set_value) & m_set_mask) == 0)) begin
          s.bank = 3'(b);
          s.kind = evt[b].kind;
          s.set = evt[b].set;
          s.way = evt[b].way;
          s.own = evt[b].own;
          s.match = m_trig_en &&
              (((m_layout(s.bank, s.kind, s.set, s.way, s.own) ^ m_trig_value) & m_trig_mask) == 0);
          m_pending.push_back(s);
        end
      end

      if (freeze_now) m_frozen = 1'b1;
      m_exp_irq_trigger = trig_point && !cmd_restart;
      m_exp_irq_frozen  = freeze_now && !cmd_restart;
      if (cmd_restart) m_clear_run();
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_FULL,
    MODE_TABLE
  } mode_e;

  mode_e mode;
  int unsigned percent;  // chance of an event per bank in MODE_RANDOM
  int unsigned set_range;  // sets drawn from 0 to set_range - 1
  int unsigned table_pos;
  coh_evt_t [BANKS-1:0] stim_table[$];

  function automatic coh_evt_t random_event(input bit valid);
    coh_evt_t e;
    e.valid = valid;
    e.kind  = 3'($urandom);
    e.set   = 7'($urandom_range(set_range - 1));
    e.way   = 4'($urandom);
    e.own   = 2'($urandom);
    return e;
  endfunction

  // Events change shortly after the edge, away from the test's own steps at
  // the falling edge, so a mode change never races the driver.
  always @(posedge clk) begin
    coh_evt_t [BANKS-1:0] next;
    #2;
    next = '0;
    case (mode)
      MODE_RANDOM: begin
        for (int b = 0; b < BANKS; b++) next[b] = random_event($urandom_range(99) < percent);
      end
      MODE_FULL: begin
        for (int b = 0; b < BANKS; b++) next[b] = random_event(1'b1);
      end
      MODE_TABLE: begin
        if (table_pos < stim_table.size()) next = stim_table[table_pos];
        table_pos++;
      end
      default: ;
    endcase
    evt = next;
  end

  // ---------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------

  task automatic reg_access(input bit write, input logic [4:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int unsigned waited;
    @(negedge clk);
    req.valid = 1'b1;
    req.write = write;
    req.addr = REG_REC_BASE | REG_ADDR_W'(offset);
    req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rsp.ack && waited < 20);
    if (!rsp.ack) fail($sformatf("no acknowledge for offset %h", offset));
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    req.valid = 1'b0;
  endtask

  task automatic reg_write(input logic [4:0] offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, offset, wdata, rdata, err);
    if (err) fail($sformatf("write of offset %h answered err", offset));
  endtask

  task automatic reg_read(input logic [4:0] offset, output logic [31:0] rdata);
    logic err;
    reg_access(1'b0, offset, '0, rdata, err);
    if (err) fail($sformatf("read of offset %h answered err", offset));
  endtask

  task automatic expect_read(input logic [4:0] offset, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    reg_read(offset, rdata);
    if (rdata !== expected) fail($sformatf("%s read %h, expected %h", what, rdata, expected));
  endtask

  task automatic ctrl(input logic [31:0] value);
    reg_write(R_CTRL, value);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_frozen(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!m_frozen && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!m_frozen) fail("the model did not freeze in time");
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Status registers against the model, while nothing moves
  task automatic check_status();
    logic [31:0] expected;
    expected = '0;
    expected[0] = m_frozen;
    expected[1] = m_triggered;
    expected[2] = m_wrapped;
    expected[3] = m_loss_seen;
    expected[25:16] = m_wr_ptr[9:0];
    expect_read(R_STATUS, expected, "REC_STATUS");
    expected = '0;
    expected[10:0] = m_records();
    expected[26:16] = m_window();
    expect_read(R_COUNT, expected, "REC_COUNT");
    expect_read(R_LOSS, m_loss, "REC_LOSS");
    expect_read(R_SEQ, m_next_seq, "REC_SEQ");
    expect_read(R_MISR, m_misr, "REC_MISR");
  endtask

  // Read the whole window through the registers and check it
  task automatic check_readout();
    int unsigned w;
    int unsigned index;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] rdata;
    logic err;
    int unsigned next_seq;
    bit [63:0] expected;
    if (!m_frozen) fail("readout while the model is not frozen");
    check_status();
    w = m_window();
    for (int unsigned i = 0; i < w; i++) begin
      reg_write(R_RD_INDEX, i);
      reg_read(R_RD_LO, lo);
      reg_read(R_RD_HI, hi);
      index = (m_wr_ptr + RAM_RECORDS - w + i) % RAM_RECORDS;
      expected = m_ram[index];
      if ({hi, lo} !== expected) begin
        fail($sformatf("window entry %0d read %h, expected %h", i, {hi, lo}, expected));
      end
      // Contiguous numbers once loss records are expanded
      if (i != 0 && lo[15:0] != next_seq[15:0]) begin
        fail($sformatf("window entry %0d has sequence %0d after %0d", i, lo[15:0], next_seq));
      end
      next_seq = lo[15:0] + (hi[31] ? 32'(hi[7:0]) : 1);
    end
    // One past the window answers err
    if (w < RAM_RECORDS) begin
      reg_write(R_RD_INDEX, w);
      reg_access(1'b0, R_RD_LO, '0, rdata, err);
      if (!err) fail("read past the window answered without err");
    end
    n_readouts++;
  endtask

  // A unit with fewer banks keeps only their bits of the bank mask
  function automatic logic [31:0] filter_readback(input logic [31:0] value);
    logic [31:0] bank_bits;
    bank_bits = 32'((64'd1 << BANKS) - 1) << 8;
    return value & (32'hFFFF_00FF | bank_bits);
  endfunction

  task automatic restart(input logic [31:0] keep);
    ctrl(keep | C_RESTART);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_random();
    for (int round = 0; round < 12; round++) begin
      mode = MODE_IDLE;
      restart(C_ENABLE);
      percent = (round % 4 == 3) ? $urandom_range(100, 20) : $urandom_range(15, 1);
      set_range = 128;
      mode = MODE_RANDOM;
      wait_cycles($urandom_range(1500, 200));
      if (round % 3 == 2) begin
        // Let it drain, then compare the status while running idle
        mode = MODE_IDLE;
        wait_cycles(30);
        check_status();
      end
      ctrl(C_ENABLE | C_FREEZE);
      mode = MODE_IDLE;
      wait_cycles(3);
      check_readout();
    end
  endtask

  task automatic test_overload();
    for (int round = 0; round < 4; round++) begin
      mode = MODE_IDLE;
      restart(C_ENABLE);
      mode = (round % 2 == 0) ? MODE_FULL : MODE_RANDOM;
      percent = 90;
      set_range = 128;
      wait_cycles(600 + 300 * round);
      ctrl(C_ENABLE | C_FREEZE);
      mode = MODE_IDLE;
      wait_cycles(3);
      check_readout();
    end
    if (n_loss_records < 1000) fail($sformatf("only %0d loss records", n_loss_records));
  endtask

  // All eight banks send every cycle into a FIFO with one free slot
  task automatic test_r9();
    coh_evt_t [BANKS-1:0] row;
    mode = MODE_IDLE;
    restart(C_ENABLE);
    stim_table.delete();
    // Fifteen events in one cycle fill the FIFO to 15 after two cycles
    row = '0;
    for (int b = 0; b < BANKS; b++) row[b] = random_event(1'b1);
    stim_table.push_back(row);
    for (int b = 0; b < 7; b++) row[b] = random_event(1'b1);
    row[7].valid = 1'b0;
    stim_table.push_back(row);
    repeat (400) begin
      for (int b = 0; b < BANKS; b++) row[b] = random_event(1'b1);
      stim_table.push_back(row);
    end
    set_range = 128;
    table_pos = 0;
    mode = MODE_TABLE;
    wait_cycles(420);
    mode = MODE_IDLE;
    wait_cycles(30);
    check_status();
    ctrl(C_ENABLE | C_FREEZE);
    wait_cycles(3);
    check_readout();
    if (n_loss_records < 390)
      fail($sformatf("only %0d loss records in the R9 run", n_loss_records));
    if (n_r9_cycles < 390)
      fail($sformatf("only %0d cycles of eight events into one free slot", n_r9_cycles));
  endtask

  task automatic test_filters();
    logic [31:0] filter;
    logic [31:0] set_match;
    for (int round = 0; round < 10; round++) begin
      mode = MODE_IDLE;
      filter = $urandom;
      set_match = {17'd0, 7'($urandom), 1'b0, 7'($urandom)};
      if (round == 0) set_match = '0;
      reg_write(R_FILTER, filter);
      reg_write(R_SET, set_match);
      expect_read(R_FILTER, filter_readback(filter), "REC_FILTER");
      expect_read(R_SET, set_match & 32'h7F7F, "REC_SET");
      restart(C_ENABLE);
      percent = 60;
      set_range = (round % 2) ? 8 : 128;
      mode = MODE_RANDOM;
      // Change the filters in mid traffic as well
      wait_cycles(300);
      reg_write(R_FILTER, $urandom);
      wait_cycles(300);
      ctrl(C_ENABLE | C_FREEZE);
      mode = MODE_IDLE;
      wait_cycles(3);
      check_readout();
    end
    reg_write(R_FILTER, '1);
    reg_write(R_SET, '0);
  endtask

  // Event trigger on a set value, with a range of pre and post counts
  task automatic test_trigger();
    int unsigned pre_values [6] = '{0, 5, 40, 1000, 700, 1023};
    int unsigned post_values[6] = '{0, 1, 20, 100, 600, 3};
    for (int round = 0; round < 6; round++) begin
      mode = MODE_IDLE;
      reg_write(R_PRE, pre_values[round]);
      reg_write(R_POST, post_values[round]);
      reg_write(R_TRIG_VAL, 32'(7'd77) << 6);
      reg_write(R_TRIG_MSK, 32'h7F << 6);
      restart(C_ENABLE);
      percent = 20;
      set_range = 128;
      mode = MODE_RANDOM;
      // Arm the trigger once the RAM has wrapped
      wait_cycles(round == 0 ? 5 : 800);
      ctrl(C_ENABLE | C_TRIG_EN);
      wait_frozen(20000);
      mode = MODE_IDLE;
      wait_cycles(3);
      check_readout();
    end
    // Software trigger, with events still running
    reg_write(R_PRE, 50);
    reg_write(R_POST, 30);
    restart(C_ENABLE);
    mode = MODE_RANDOM;
    percent = 30;
    wait_cycles(400);
    ctrl(C_ENABLE | C_TRIGGER);
    wait_frozen(2000);
    mode = MODE_IDLE;
    wait_cycles(3);
    check_readout();
    if (n_triggers < 7) fail($sformatf("only %0d trigger points", n_triggers));
  endtask

  task automatic test_sw_freeze();
    logic [31:0] rdata;
    logic err;
    // Readout refused while running
    restart(C_ENABLE);
    mode = MODE_RANDOM;
    percent = 40;
    set_range = 128;
    wait_cycles(200);
    reg_write(R_RD_INDEX, 0);
    reg_access(1'b0, R_RD_HI, '0, rdata, err);
    if (!err || rdata != 0) fail("readout while running did not answer err with 0");
    reg_access(1'b0, 5'h1F, '0, rdata, err);
    if (!err) fail("unknown offset answered without err");
    reg_access(1'b1, 5'h0F, 32'h1, rdata, err);
    if (!err) fail("write to an unknown offset answered without err");
    ctrl(C_ENABLE | C_FREEZE);
    wait_cycles(20);
    // Commands while frozen change nothing
    ctrl(C_ENABLE | C_FREEZE | C_TRIGGER);
    wait_cycles(5);
    check_readout();

    // Trigger and freeze in one write
    reg_write(R_PRE, 25);
    reg_write(R_POST, 100);
    restart(C_ENABLE);
    wait_cycles(300);
    ctrl(C_ENABLE | C_TRIGGER | C_FREEZE);
    wait_cycles(3);
    check_readout();

    // Freeze with the FIFO full and a loss run open
    restart(C_ENABLE);
    mode = MODE_FULL;
    wait_cycles(100);
    ctrl(C_ENABLE | C_FREEZE);
    mode = MODE_IDLE;
    wait_cycles(3);
    check_readout();

    // Disable: the FIFO still drains, and the count goes on
    restart(C_ENABLE);
    mode = MODE_FULL;
    wait_cycles(50);
    ctrl(0);
    wait_cycles(40);
    check_status();
    ctrl(C_FREEZE);
    mode = MODE_IDLE;
    wait_cycles(3);
    check_readout();
  endtask

  // The last post-trigger record lands at the top index of the RAM
  task automatic test_wrap_freeze();
    coh_evt_t [BANKS-1:0] row;
    int unsigned post;
    post = (RAM_RECORDS > 48) ? 24 : 4;
    reg_write(R_PRE, 100);
    reg_write(R_POST, post);
    reg_write(R_TRIG_VAL, 32'(7'd100) << 6);
    reg_write(R_TRIG_MSK, 32'h7F << 6);
    // One event per cycle on set 5, and the trigger on set 100 at index
    // RAM_RECORDS - POST
    stim_table.delete();
    set_range = 128;
    for (int i = 0; i < RAM_RECORDS + 100; i++) begin
      row = '0;
      row[i%BANKS] = random_event(1'b1);
      row[i%BANKS].set = (i == RAM_RECORDS - post) ? 7'd100 : 7'd5;
      stim_table.push_back(row);
    end
    mode = MODE_IDLE;
    restart(C_ENABLE | C_TRIG_EN);
    table_pos = 0;
    mode = MODE_TABLE;
    wait_frozen(RAM_RECORDS + 200);
    mode = MODE_IDLE;
    wait_cycles(3);
    if (!m_wrapped || m_wr_ptr != 0) fail("the freeze did not meet the wrap");
    check_readout();
  endtask

  // Saturating traffic where the trigger event is lost
  task automatic test_loss_trigger();
    for (int round = 0; round < 4; round++) begin
      reg_write(R_PRE, 10 + round);
      reg_write(R_POST, 5 * round);
      reg_write(R_TRIG_VAL, 32'(7'd3) << 6);
      reg_write(R_TRIG_MSK, 32'h7F << 6);
      mode = MODE_IDLE;
      restart(C_ENABLE);
      set_range = 128;
      mode = MODE_FULL;
      wait_cycles(200);
      // Arm the trigger in saturation, where nearly every event is lost
      set_range = 4;
      ctrl(C_ENABLE | C_TRIG_EN);
      wait_frozen(2000);
      mode = MODE_IDLE;
      wait_cycles(3);
      check_readout();
    end
    if (n_trig_loss == 0) fail("no trigger event was lost");
  endtask

  // Two equal runs give equal signatures, one changed event a different one
  task automatic test_misr();
    logic [31:0] signature[3];
    coh_evt_t [BANKS-1:0] row;
    stim_table.delete();
    set_range = 128;
    for (int i = 0; i < 1500; i++) begin
      for (int b = 0; b < BANKS; b++) row[b] = random_event($urandom_range(99) < 45);
      stim_table.push_back(row);
    end
    for (int run = 0; run < 3; run++) begin
      mode = MODE_IDLE;
      restart(C_ENABLE);
      if (run == 2) begin
        stim_table[700][3%BANKS].valid = 1'b1;
        stim_table[700][3%BANKS].way   = ~stim_table[700][3%BANKS].way;
      end
      table_pos = 0;
      mode = MODE_TABLE;
      wait_cycles(1600 + run * 37);
      mode = MODE_IDLE;
      wait_cycles(30);
      reg_read(R_MISR, signature[run]);
      if (signature[run] !== m_misr)
        fail($sformatf("run %0d MISR %h, expected %h", run, signature[run], m_misr));
    end
    if (signature[0] !== signature[1]) fail("two equal runs gave different signatures");
    if (signature[0] === signature[2]) fail("a changed event left the signature unchanged");
    ctrl(C_ENABLE | C_FREEZE);
    wait_cycles(3);
    check_readout();
  endtask

  // Reset in mid traffic, and an access in the first cycle after it
  task automatic test_reset();
    logic [31:0] rdata;
    for (int round = 0; round < 5; round++) begin
      reg_write(R_PRE, 20);
      reg_write(R_POST, 40);
      reg_write(R_FILTER, 32'hFFFF_FF0F);
      restart(C_ENABLE | C_TRIG_EN);
      mode = (round % 2) ? MODE_FULL : MODE_RANDOM;
      percent = 70;
      set_range = 128;
      wait_cycles($urandom_range(500, 20));
      @(negedge clk);
      rst_n = 1'b0;
      req   = '0;
      repeat (2 + round) @(negedge clk);
      rst_n = 1'b1;
      // The first cycle after reset
      req.valid = 1'b1;
      req.write = 1'b0;
      req.addr = REG_REC_BASE | REG_ADDR_W'(R_FILTER);
      req.wdata = '0;
      do @(posedge clk); while (!rsp.ack);
      rdata = rsp.rdata;
      @(negedge clk);
      req.valid = 1'b0;
      if (rdata !== filter_readback('1)) fail($sformatf("REC_FILTER after reset %h", rdata));
      check_status();
      // Events are ignored until enabled again
      wait_cycles(20);
      check_status();
      ctrl(C_ENABLE);
      wait_cycles(300);
      ctrl(C_ENABLE | C_FREEZE);
      mode = MODE_IDLE;
      wait_cycles(3);
      check_readout();
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    in_reset = 1'b0;
    m_exp_irq_trigger = 1'b0;
    m_exp_irq_frozen = 1'b0;
    n_writes = 0;
    n_loss_records = 0;
    n_triggers = 0;
    n_freezes = 0;
    n_wraps = 0;
    n_readouts = 0;
    n_r9_cycles = 0;
    n_trig_loss = 0;
    mode = MODE_IDLE;
    percent = 50;
    set_range = 128;
    table_pos = 0;
    req = '0;
    rst_n = 1'b0;
    evt = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rec_random";
    if (!$value$plusargs("NAME=%s", line_name)) line_name = test_name;
    do_reset();
    wait_cycles(2);
    case (test_name)
      "rec_random": test_random();
      "rec_overload": test_overload();
      "rec_r9": test_r9();
      "rec_filters": test_filters();
      "rec_trigger": test_trigger();
      "rec_sw_freeze": test_sw_freeze();
      "rec_wrap_freeze": test_wrap_freeze();
      "rec_loss_trigger": test_loss_trigger();
      "rec_misr": test_misr();
      "rec_reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (n_writes < ((RAM_RECORDS < 400) ? RAM_RECORDS : 400))
      fail($sformatf("only %0d record writes checked", n_writes));
    if (n_readouts == 0) fail("no readout checked");
    $display(
        "%s: %0d records, %0d loss records, %0d triggers, %0d freezes, %0d wraps, %0d readouts",
        test_name, n_writes, n_loss_records, n_triggers, n_freezes, n_wraps, n_readouts);
    if (errors == 0) $display("PASS %s", line_name);
    else $display("FAIL %s: %0d errors", line_name, errors);
    $finish;
  end

endmodule
