// Reference model of the field build's registers, interrupt and recorder
package cnm_ref_field_pkg;
  import cnm_pkg::*;

  // Register map
  // Write mask, reset value and the block a word address falls in
  typedef enum int {
    BLK_NONE,
    BLK_CORE,
    BLK_IRQ,
    BLK_ONL,
    BLK_REC
  } reg_block_e;

  function automatic reg_block_e block_of(input logic [REG_ADDR_W-1:0] addr);
    if (addr <= REG_SPARE_MAP) return BLK_CORE;
    if (addr >= REG_ELEM0 && addr < REG_ELEM0 + MAX_ELEMS) return BLK_CORE;
    if (addr == REG_IRQ_STATUS || addr == REG_IRQ_ENABLE) return BLK_IRQ;
    if (addr >= REG_ONL_BASE && addr < REG_ONL_BASE + 32) return BLK_ONL;
    if (addr >= REG_REC_BASE && addr < REG_REC_BASE + 32) return BLK_REC;
    return BLK_NONE;
  endfunction

  // Plain read-write configuration registers of the core: what a write of
  // `data` reads back as
  function automatic bit core_rw(input logic [REG_ADDR_W-1:0] addr);
    return addr inside {REG_BUDGET, REG_ALGO, REG_BGSEL, REG_RANGE, REG_SEL} ||
        (addr >= REG_ELEM0 && addr < REG_ELEM0 + MAX_ELEMS) || addr == REG_IRQ_ENABLE;
  endfunction

  function automatic logic [31:0] core_readback(input logic [REG_ADDR_W-1:0] addr,
                                                input logic [31:0] data);
    logic [5:0] budget;
    case (addr)
      REG_BUDGET: begin
        budget = data[5:0];
        if (budget == 0) return 32'd1;
        if (budget > 32) return 32'd32;
        return 32'(budget);
      end
      REG_ALGO: return data & 32'h0000_01FF;
      REG_BGSEL: return data & 32'h0000_1FFF;
      REG_RANGE: return data & 32'h0000_FFFF;
      REG_SEL: return data & 32'h0000_00FF;
      REG_IRQ_ENABLE: return data & 32'((1 << NUM_IRQ) - 1);
      default: return data;  // ELEM registers keep every bit
    endcase
  endfunction

  function automatic logic [31:0] core_reset_value(input logic [REG_ADDR_W-1:0] addr);
    case (addr)
      REG_BUDGET: return 32'd16;
      REG_ALGO: return 32'd2;
      REG_BGSEL: return 32'd1;
      REG_RANGE: return 32'h0000_B300;
      default: return 32'h0;
    endcase
  endfunction

  // Interrupt
  // STATUS bit that raises each source, -1 for sources outside STATUS
  function automatic int status_bit_of(input int source);
    case (source)
      IRQ_POWERON_DONE: return ST_POWERON_DONE;
      IRQ_RUN_DONE: return ST_RUN_DONE;
      IRQ_UNREPAIRABLE: return ST_UNREPAIRABLE;
      IRQ_CHAIN_ERR: return ST_CHAIN_ERR;
      IRQ_FUSE_DONE: return ST_FUSE_DONE;
      IRQ_FUSE_ERR: return ST_FUSE_ERR;
      IRQ_PORT_ERR: return ST_PORT_ERR;
      IRQ_CMD_ERR: return ST_CMD_ERR;
      default: return -1;
    endcase
  endfunction

  class irq_model;
    logic [NUM_IRQ-1:0] status = '0;
    logic [NUM_IRQ-1:0] enable = '0;

    function void reset();
      status = '0;
      enable = '0;
    endfunction

    function void raise(input int source);
      status[source] = 1'b1;
    endfunction

    // A write of 1 clears, unless the source fires in the same cycle
    function void write_status(input logic [31:0] data, input logic [NUM_IRQ-1:0] firing = '0);
      status = (status & ~data[NUM_IRQ-1:0]) | firing;
    endfunction

    function void write_enable(input logic [31:0] data);
      enable = data[NUM_IRQ-1:0];
    endfunction

    function logic line();
      return |(status & enable);
    endfunction
  endclass

  // Coherence-event recorder
  localparam int unsigned REC_FIFO_DEPTH = 16;
  localparam int unsigned REC_RAM_DEPTH = 1024;
  localparam int unsigned REC_DELTA_MAX = 4095;
  localparam logic [31:0] REC_MISR_TAPS = 32'h8020_0003;

  localparam logic [REG_ADDR_W-1:0] REG_REC_CTRL = REG_REC_BASE + 12'h0;
  localparam logic [REG_ADDR_W-1:0] REG_REC_STATUS = REG_REC_BASE + 12'h1;
  localparam logic [REG_ADDR_W-1:0] REG_REC_FILTER = REG_REC_BASE + 12'h2;
  localparam logic [REG_ADDR_W-1:0] REG_REC_SET = REG_REC_BASE + 12'h3;
  localparam logic [REG_ADDR_W-1:0] REG_REC_TRIG_VAL = REG_REC_BASE + 12'h4;
  localparam logic [REG_ADDR_W-1:0] REG_REC_TRIG_MSK = REG_REC_BASE + 12'h5;
  localparam logic [REG_ADDR_W-1:0] REG_REC_PRE = REG_REC_BASE + 12'h6;
  localparam logic [REG_ADDR_W-1:0] REG_REC_POST = REG_REC_BASE + 12'h7;
  localparam logic [REG_ADDR_W-1:0] REG_REC_COUNT = REG_REC_BASE + 12'h8;
  localparam logic [REG_ADDR_W-1:0] REG_REC_LOSS = REG_REC_BASE + 12'h9;
  localparam logic [REG_ADDR_W-1:0] REG_REC_SEQ = REG_REC_BASE + 12'hA;
  localparam logic [REG_ADDR_W-1:0] REG_REC_MISR = REG_REC_BASE + 12'hB;
  localparam logic [REG_ADDR_W-1:0] REG_REC_RD_INDEX = REG_REC_BASE + 12'hC;
  localparam logic [REG_ADDR_W-1:0] REG_REC_RD_LO = REG_REC_BASE + 12'hD;
  localparam logic [REG_ADDR_W-1:0] REG_REC_RD_HI = REG_REC_BASE + 12'hE;
  localparam int unsigned REC_NUM_REGS = 15;

  // REC_CTRL bits
  localparam int unsigned REC_ENABLE = 0;
  localparam int unsigned REC_TRIG_EN = 1;
  localparam int unsigned REC_TRIGGER = 4;
  localparam int unsigned REC_FREEZE = 5;
  localparam int unsigned REC_RESTART = 6;

  // REC_STATUS bits
  localparam int unsigned REC_ST_FROZEN = 0;
  localparam int unsigned REC_ST_TRIGGERED = 1;
  localparam int unsigned REC_ST_WRAPPED = 2;
  localparam int unsigned REC_ST_LOSS = 3;

  // Event in the TRIG_VALUE layout: bank, kind, set, way, own
  function automatic logic [18:0] event_bits(input int unsigned bank, input coh_evt_t evt);
    return {3'(bank), evt.kind, evt.set, evt.way, evt.own};
  endfunction

  function automatic logic [63:0] normal_record(input int unsigned bank, input coh_evt_t evt,
                                                input logic [15:0] seq, input int unsigned delta);
    logic [63:0] rec;
    rec = '0;
    rec[15:0] = seq;
    rec[27:16] = 12'(delta);
    rec[62:44] = event_bits(bank, evt);
    return rec;
  endfunction

  function automatic logic [63:0] loss_record(input logic [15:0] first, input int unsigned count,
                                              input int unsigned delta);
    logic [63:0] rec;
    rec = '0;
    rec[15:0] = first;
    rec[27:16] = 12'(delta);
    rec[39:32] = 8'(count);
    rec[63] = 1'b1;
    return rec;
  endfunction

  typedef struct {
    logic [63:0] rec;
    longint date;
    bit trigger;
  } rec_entry_t;

  typedef struct {
    longint cycle;
    int unsigned bank;
    coh_evt_t evt;
    logic [15:0] seq;
    bit trigger;
  } rec_capture_t;

  // Cycle model of the recorder. Register writes are applied with write()
  // before step() of the cycle in which they take effect, and step() runs
  // the write, queue and capture stages of one cycle.
  class rec_model;
    // registers
    bit enable;
    bit trig_en;
    logic [31:0] filter;
    logic [6:0] set_value;
    logic [6:0] set_mask;
    logic [18:0] trig_value;
    logic [18:0] trig_mask;
    int unsigned pre;
    int unsigned post;
    int unsigned rd_index;

    // commands of the current cycle
    bit cmd_trigger;
    bit cmd_freeze;
    bit cmd_restart;

    // state
    logic [15:0] seq;
    logic [31:0] misr;
    rec_entry_t fifo[$];
    rec_capture_t captured[$];
    bit loss_open;
    logic [15:0] loss_first;
    int unsigned loss_count;
    longint loss_date;
    bit loss_trigger;
    bit have_date;
    longint last_date;
    int unsigned wr_ptr;
    int unsigned records;
    bit wrapped;
    bit loss_flag;
    int unsigned lost;
    bit frozen;
    longint freeze_cycle;
    bit triggered;
    longint trigger_cycle;
    bit trigger_found;
    int unsigned pre_kept;
    int unsigned post_left;
    int unsigned after_trigger;
    logic [63:0] ram[REC_RAM_DEPTH];

    // every captured event, lost ones included, for the contiguity check
    rec_capture_t history[$];
    int unsigned max_loss_count;

    function new();
      for (int i = 0; i < REC_RAM_DEPTH; i++) ram[i] = 'x;
      reset();
    endfunction

    function void reset();
      enable = 1'b0;
      trig_en = 1'b0;
      filter = '1;
      set_value = '0;
      set_mask = '0;
      trig_value = '0;
      trig_mask = '0;
      pre = 0;
      post = 0;
      rd_index = 0;
      restart();
    endfunction

    function void restart();
      cmd_trigger = 1'b0;
      cmd_freeze = 1'b0;
      cmd_restart = 1'b0;
      seq = '0;
      misr = '0;
      fifo.delete();
      captured.delete();
      loss_open = 1'b0;
      loss_count = 0;
      have_date = 1'b0;
      wr_ptr = 0;
      records = 0;
      wrapped = 1'b0;
      loss_flag = 1'b0;
      lost = 0;
      frozen = 1'b0;
      triggered = 1'b0;
      trigger_found = 1'b0;
      pre_kept = 0;
      post_left = 0;
      after_trigger = 0;
      history.delete();
      max_loss_count = 0;
    endfunction

    function void write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
      case (addr)
        REG_REC_CTRL: begin
          enable  = data[REC_ENABLE];
          trig_en = data[REC_TRIG_EN];
          if (data[REC_RESTART]) begin
            cmd_restart = 1'b1;
          end else begin
            cmd_trigger = data[REC_TRIGGER];
            cmd_freeze  = data[REC_FREEZE];
          end
        end
        REG_REC_FILTER: filter = data;
        REG_REC_SET: begin
          set_value = data[6:0];
          set_mask  = data[14:8];
        end
        REG_REC_TRIG_VAL: trig_value = data[18:0];
        REG_REC_TRIG_MSK: trig_mask = data[18:0];
        REG_REC_PRE: pre = data[9:0];
        REG_REC_POST: post = data[9:0];
        REG_REC_RD_INDEX: rd_index = data[9:0];
        default: ;
      endcase
    endfunction

    function bit selected(input int unsigned bank, input coh_evt_t evt);
      return evt.valid && enable && filter[evt.kind] && filter[8+bank] && filter[16+evt.way] &&
          ((evt.set ^ set_value) & set_mask) == '0;
    endfunction

    function int unsigned window();
      int unsigned w;
      w = triggered ? pre_kept + after_trigger : records;
      return (w > REC_RAM_DEPTH) ? REC_RAM_DEPTH : w;
    endfunction

    function logic [63:0] window_entry(input int unsigned i);
      return ram[(wr_ptr+REC_RAM_DEPTH-window()+i)%REC_RAM_DEPTH];
    endfunction

    function void freeze(input longint t);
      frozen = 1'b1;
      freeze_cycle = t;
    endfunction

    function void push(input logic [63:0] rec, input longint date, input bit trigger,
                       inout bit first_in_cycle);
      rec_entry_t  entry;
      int unsigned delta;
      if (!have_date || !first_in_cycle) delta = 0;
      else delta = (date - last_date > REC_DELTA_MAX) ? REC_DELTA_MAX : int'(date - last_date);
      rec[27:16] = 12'(delta);
      entry.rec = rec;
      entry.date = date;
      entry.trigger = trigger;
      fifo.push_back(entry);
      have_date = 1'b1;
      last_date = date;
      first_in_cycle = 1'b0;
    endfunction

    function void lose(input rec_capture_t c);
      if (!loss_open) begin
        loss_open = 1'b1;
        loss_first = c.seq;
        loss_count = 0;
        loss_trigger = 1'b0;
      end
      loss_count++;
      if (loss_count > max_loss_count) max_loss_count = loss_count;
      loss_date = c.cycle + 1;
      loss_trigger |= c.trigger;
      loss_flag = 1'b1;
      if (lost < 65535) lost++;
    endfunction

    function void step(input longint t, input coh_evt_t evts[NUM_BANKS]);
      int unsigned size_start;
      int unsigned room;
      bit trigger_point;
      bit first_in_cycle;
      logic [31:0] fold;
      logic [31:0] word;
      bit any;
      rec_entry_t entry;
      rec_capture_t c;

      if (cmd_restart || frozen) begin
        cmd_trigger = 1'b0;
        cmd_freeze  = 1'b0;
      end

      // write stage
      size_start = fifo.size();
      if (!frozen) begin
        trigger_point = 1'b0;
        if (!triggered) begin
          if (cmd_trigger) trigger_point = 1'b1;
          else if (size_start != 0 && fifo[0].trigger && !cmd_freeze) trigger_point = 1'b1;
        end
        if (trigger_point) begin
          triggered = 1'b1;
          trigger_cycle = t;
          pre_kept = (pre < records) ? pre : records;
          post_left = post;
          after_trigger = 0;
          if (post == 0) freeze(t);
        end
        if (!frozen && cmd_freeze) freeze(t);
        if (!frozen && size_start != 0) begin
          entry = fifo.pop_front();
          ram[wr_ptr] = entry.rec;
          if (wr_ptr == REC_RAM_DEPTH - 1) wrapped = 1'b1;
          wr_ptr = (wr_ptr + 1) % REC_RAM_DEPTH;
          if (records < REC_RAM_DEPTH) records++;
          if (triggered) begin
            after_trigger++;
            post_left--;
            if (post_left == 0) freeze(t);
          end
        end
      end

      // queue stage, the events captured in the previous cycle
      if (!frozen || freeze_cycle == t) begin
        room = REC_FIFO_DEPTH - size_start;
        first_in_cycle = 1'b1;
        if (loss_open && room >= 1) begin
          push(loss_record(loss_first, loss_count, 0), loss_date, loss_trigger, first_in_cycle);
          loss_open = 1'b0;
          room--;
        end
        foreach (captured[i]) begin
          if (loss_open) begin
            lose(captured[i]);
          end else if (room >= 1) begin
            push(normal_record(captured[i].bank, captured[i].evt, captured[i].seq, 0),
                 captured[i].cycle, captured[i].trigger, first_in_cycle);
            room--;
          end else begin
            lose(captured[i]);
          end
        end
      end
      captured.delete();

      // capture stage, the events presented in this cycle
      if (!frozen) begin
        fold = '0;
        any  = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!selected(b, evts[b])) continue;
          c.cycle = t;
          c.bank = b;
          c.evt = evts[b];
          c.seq = seq;
          c.trigger = 1'b0;
          if (trig_en && !trigger_found && ((event_bits(
                  b, evts[b]
              ) ^ trig_value) & trig_mask) == '0) begin
            c.trigger = 1'b1;
            trigger_found = 1'b1;
          end
          seq++;
          captured.push_back(c);
          history.push_back(c);
          word = 32'({1'b1, event_bits(b, evts[b])});
          if (b != 0) word = (word << (4 * b)) | (word >> (32 - 4 * b));
          fold ^= word;
          any = 1'b1;
        end
        if (any) misr = cnm_ref_pkg::misr_step(32, REC_MISR_TAPS, misr, fold);
      end

      cmd_trigger = 1'b0;
      cmd_freeze  = 1'b0;
      if (cmd_restart) restart();
    endfunction

    function logic [31:0] read(input logic [REG_ADDR_W-1:0] addr);
      case (addr)
        REG_REC_CTRL: return {30'b0, trig_en, enable};
        REG_REC_STATUS: return {6'b0, 10'(wr_ptr), 12'b0, loss_flag, wrapped, triggered, frozen};
        REG_REC_FILTER: return filter;
        REG_REC_SET: return {17'b0, set_mask, 1'b0, set_value};
        REG_REC_TRIG_VAL: return {13'b0, trig_value};
        REG_REC_TRIG_MSK: return {13'b0, trig_mask};
        REG_REC_PRE: return 32'(pre);
        REG_REC_POST: return 32'(post);
        REG_REC_COUNT: return {5'b0, 11'(window()), 5'b0, 11'(records)};
        REG_REC_LOSS: return 32'(lost);
        REG_REC_SEQ: return 32'(seq);
        REG_REC_MISR: return misr;
        REG_REC_RD_INDEX: return 32'(rd_index);
        default: return 'x;
      endcase
    endfunction
  endclass

  // Sequence numbers of a window, loss records expanded: returns an error
  // text, or "" when they run on without a gap
  function automatic string check_contiguous(input logic [63:0] recs[$]);
    logic [15:0] next;
    foreach (recs[i]) begin
      if (i != 0 && recs[i][15:0] != next)
        return $sformatf("entry %0d holds sequence %0d, expected %0d", i, recs[i][15:0], next);
      if (recs[i][63] && (recs[i][39:32] == 0))
        return $sformatf("entry %0d is a loss record with count 0", i);
      next = recs[i][15:0] + (recs[i][63] ? 16'(recs[i][39:32]) : 16'd1);
    end
    return "";
  endfunction

endpackage
