// Unit test of the APB4 slave, the register bus arbiter and the field registers
module tb_regs_apb;
  timeunit 1ns;
  timeprecision 1ps;

  import cnm_pkg::*;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_ACCESSES = 1500;
  localparam int unsigned COLLISIONS = 200;
  localparam int unsigned RESET_SWEEPS = 40;
  localparam int unsigned DIRECT_WAITS = 3;
  localparam int unsigned UNIT_WORDS = 32;
  localparam int unsigned UNIT_ERR_FROM = 24;
  localparam int unsigned TRANSFER_LIMIT = 64;

  // Bits of src_event that drive the field units' interrupt events
  localparam int unsigned EVT_ONL_REPAIR = 16;
  localparam int unsigned EVT_ONL_ERROR = 17;
  localparam int unsigned EVT_REC_TRIGGER = 18;
  localparam int unsigned EVT_REC_FROZEN = 19;
  localparam int unsigned EVT_LBIST_DONE = 20;
  localparam logic [31:0] UNIT_EVENTS = 32'h001F_0000;
  localparam logic [31:0] IRQ_ALL = (32'd1 << NUM_IRQ) - 1;

  localparam logic [31:0] STICKY_BITS = 32'h0000_7F78;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  apb_req_t apb_req = '0;
  apb_rsp_t apb_rsp;
  reg_req_t tap_req = '0;
  reg_rsp_t tap_rsp;
  reg_req_t bus_req;
  reg_rsp_t bus_rsp;

  logic [5:0] budget;
  march_elem_t [MAX_ELEMS-1:0] elems;
  logic [4:0] num_elems;
  logic cmd_run;
  logic cmd_reload;
  logic cmd_fuse_prog;
  logic cmd_lbist;

  logic src_busy = 1'b0;
  logic src_fuse_busy = 1'b0;
  logic src_poweron_done = 1'b0;
  logic [31:0] src_event = '0;

  res_rd_t res_rd;
  logic [RESULT_W-1:0] res_rdata;
  logic res_rvalid = 1'b0;
  img_req_t img_req;
  img_rsp_t img_rsp;

  reg_req_t lbist_req;
  reg_rsp_t lbist_rsp;
  reg_req_t onl_req;
  reg_rsp_t onl_rsp;
  reg_req_t rec_req;
  reg_rsp_t rec_rsp;
  logic irq;

  ret_pause_t ret_pause;
  logic [RET_LEVEL_W-1:0] ret_level;
  logic [RET_TIMEOUT_W-1:0] ret_timeout;
  ret_cause_e src_ret_cause = RET_CAUSE_NONE;
  logic [ARRAY_ID_W-1:0] src_ret_id = '0;
  logic [3:0] src_ret_live = '0;
  reg_req_t fac_req = '0;
  reg_rsp_t fac_rsp;
  ret_pause_t fac_ret_pause;

  int errors = 0;
  string first_error = "";

  // Interrupt line in the last cycle of the latest APB transfer
  logic irq_at_ready;

  always #(CLK_PERIOD / 2) clk = ~clk;

  tb_regs_dut u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_req          (apb_req),
    .apb_rsp          (apb_rsp),
    .tap_req          (tap_req),
    .tap_rsp          (tap_rsp),
    .bus_req          (bus_req),
    .bus_rsp          (bus_rsp),
    .budget           (budget),
    .elems            (elems),
    .num_elems        (num_elems),
    .cmd_run          (cmd_run),
    .cmd_reload       (cmd_reload),
    .cmd_fuse_prog    (cmd_fuse_prog),
    .cmd_lbist        (cmd_lbist),
    .src_busy         (src_busy),
    .src_fuse_busy    (src_fuse_busy),
    .src_poweron_done (src_poweron_done),
    .src_event        (src_event),
    .res_rd           (res_rd),
    .res_rdata        (res_rdata),
    .res_rvalid       (res_rvalid),
    .img_req          (img_req),
    .img_rsp          (img_rsp),
    .lbist_req        (lbist_req),
    .lbist_rsp        (lbist_rsp),
    .onl_req          (onl_req),
    .onl_rsp          (onl_rsp),
    .rec_req          (rec_req),
    .rec_rsp          (rec_rsp),
    .irq              (irq),
    .ret_pause        (ret_pause),
    .ret_level        (ret_level),
    .ret_timeout      (ret_timeout),
    .src_ret_cause    (src_ret_cause),
    .src_ret_id       (src_ret_id),
    .src_ret_live     (src_ret_live),
    .fac_req          (fac_req),
    .fac_rsp          (fac_rsp),
    .fac_ret_pause    (fac_ret_pause)
  );

  function automatic void check(input bit ok, input string msg);
    if (!ok) begin
      errors++;
      if (first_error == "") first_error = msg;
      $display("[%0t] ERROR: %s", $realtime, msg);
    end
  endfunction

  // Watchdog
  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL regs_apb: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      $error("watchdog expired");
      $finish;
    end
  end

  // Register bus monitor: accesses taken by the register file
  int unsigned bus_takes = 0;
  logic bus_idle_q = 1'b1;
  always @(posedge clk) begin
    if (rst_n && bus_req.valid && bus_idle_q) bus_takes++;
    bus_idle_q <= !rst_n || !bus_req.valid || bus_rsp.ack;
  end

  // The same for the factory register file's bus
  logic fac_idle_q = 1'b1;
  always @(posedge clk) begin
    fac_idle_q <= !rst_n || !fac_req.valid || fac_rsp.ack;
  end

  // Result file and repair image stand-ins with random latency
  function automatic logic [31:0] result_of(input logic [ARRAY_ID_W-1:0] id);
    return {id ^ 8'h5A, 8'hC3, ~id, id};
  endfunction

  function automatic logic [IMG_W-1:0] image_of(input logic [ARRAY_ID_W-1:0] id);
    return {~id, 8'h96, id, 8'h3C, id ^ 8'hA5, 8'h0F, ~id ^ 8'h11, id};
  endfunction

  // SPARE_MAP from the four map words: byte p holds way, bank, valid, cand
  // and bad of word 180 + p, in that order from bit 0
  function automatic logic [31:0] spare_map_of();
    logic [31:0] value;
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      logic [IMG_W-1:0] word;
      word = image_of(ARRAY_ID_W'(IMG_MAP_BASE + p));
      value[8*p+:8] = {word[8], word[7], word[5], word[4], word[3:0]};
    end
    return value;
  endfunction

  int unsigned res_wait = 0;
  always @(posedge clk) begin
    res_rvalid <= 1'b0;
    if (!rst_n || !res_rd.valid || res_rvalid) begin
      res_wait <= $urandom_range(3, 0);
    end else if (res_wait == 0) begin
      res_rvalid <= 1'b1;
      res_rdata  <= result_of(res_rd.id);
    end else begin
      res_wait <= res_wait - 1;
    end
  end

  logic img_gnt = 1'b0;
  logic [IMG_RD_LATENCY-1:0] img_pipe = '0;
  logic [IMG_W-1:0] img_data_q[IMG_RD_LATENCY];
  int unsigned img_wait = 0;

  always @(posedge clk) begin
    img_gnt  <= 1'b0;
    img_pipe <= {img_pipe[IMG_RD_LATENCY-2:0], img_gnt};
    img_data_q[0] <= image_of(img_req.id);
    for (int i = 1; i < IMG_RD_LATENCY; i++) img_data_q[i] <= img_data_q[i-1];
    if (!rst_n || !img_req.valid || img_gnt) begin
      img_wait <= $urandom_range(3, 0);
    end else if (img_wait == 0) begin
      img_gnt <= 1'b1;
    end else begin
      img_wait <= img_wait - 1;
    end
  end

  // Ids of the granted image reads
  logic [ARRAY_ID_W-1:0] img_ids[$];
  always @(posedge clk) begin
    if (rst_n && img_gnt && img_req.valid) img_ids.push_back(img_req.id);
  end

  // Ids of the result reads answered
  logic [ARRAY_ID_W-1:0] res_ids[$];
  always @(posedge clk) begin
    if (rst_n && res_rvalid) res_ids.push_back(res_rd.id);
  end

  assign img_rsp.gnt    = img_gnt;
  assign img_rsp.rvalid = img_pipe[IMG_RD_LATENCY-1];
  assign img_rsp.rdata  = img_data_q[IMG_RD_LATENCY-1];

  // Unit register blocks: 32 words each, offsets from 24 up answer err
  logic [31:0] onl_mem[UNIT_WORDS];
  logic [31:0] rec_mem[UNIT_WORDS];
  logic [31:0] lbist_mem[UNIT_WORDS];
  int unsigned onl_wait = 0;
  int unsigned rec_wait = 0;
  int unsigned lbist_wait = 0;
  int unsigned unit_bad_addr = 0;

  initial begin
    foreach (onl_mem[i]) onl_mem[i] = 32'h0A00_0000 | i;
    foreach (rec_mem[i]) rec_mem[i] = 32'h0B00_0000 | i;
    foreach (lbist_mem[i]) lbist_mem[i] = 32'h0C00_0000 | i;
  end

  always @(posedge clk) begin
    lbist_rsp <= '0;
    if (!rst_n || !lbist_req.valid || lbist_rsp.ack) begin
      lbist_wait <= $urandom_range(4, 0);
    end else if (lbist_wait == 0) begin
      if (lbist_req.addr >= REG_ADDR_W'(UNIT_WORDS)) unit_bad_addr++;
      lbist_rsp.ack <= 1'b1;
      lbist_rsp.err <= lbist_req.addr >= REG_ADDR_W'(UNIT_ERR_FROM);
      lbist_rsp.rdata <= lbist_mem[lbist_req.addr[UNIT_REG_W-1:0]];
      if (lbist_req.write && lbist_req.addr < REG_ADDR_W'(UNIT_ERR_FROM)) begin
        lbist_mem[lbist_req.addr[UNIT_REG_W-1:0]] <= lbist_req.wdata;
      end
    end else begin
      lbist_wait <= lbist_wait - 1;
    end
  end

  // Command pulses
  int unsigned run_pulses = 0;
  int unsigned reload_pulses = 0;
  int unsigned fuse_prog_pulses = 0;
  int unsigned lbist_pulses = 0;
  always @(posedge clk) begin
    if (rst_n && cmd_run) run_pulses++;
    if (rst_n && cmd_reload) reload_pulses++;
    if (rst_n && cmd_fuse_prog) fuse_prog_pulses++;
    if (rst_n && cmd_lbist) lbist_pulses++;
  end

  always @(posedge clk) begin
    onl_rsp <= '0;
    if (!rst_n || !onl_req.valid || onl_rsp.ack) begin
      onl_wait <= $urandom_range(4, 0);
    end else if (onl_wait == 0) begin
      if (onl_req.addr >= REG_ADDR_W'(UNIT_WORDS)) unit_bad_addr++;
      onl_rsp.ack <= 1'b1;
      onl_rsp.err <= onl_req.addr >= REG_ADDR_W'(UNIT_ERR_FROM);
      onl_rsp.rdata <= onl_mem[onl_req.addr[UNIT_REG_W-1:0]];
      if (onl_req.write && onl_req.addr < REG_ADDR_W'(UNIT_ERR_FROM)) begin
        onl_mem[onl_req.addr[UNIT_REG_W-1:0]] <= onl_req.wdata;
      end
    end else begin
      onl_wait <= onl_wait - 1;
    end
  end

  always @(posedge clk) begin
    rec_rsp <= '0;
    if (!rst_n || !rec_req.valid || rec_rsp.ack) begin
      rec_wait <= $urandom_range(4, 0);
    end else if (rec_wait == 0) begin
      if (rec_req.addr >= REG_ADDR_W'(UNIT_WORDS)) unit_bad_addr++;
      rec_rsp.ack <= 1'b1;
      rec_rsp.err <= rec_req.addr >= REG_ADDR_W'(UNIT_ERR_FROM);
      rec_rsp.rdata <= rec_mem[rec_req.addr[UNIT_REG_W-1:0]];
      if (rec_req.write && rec_req.addr < REG_ADDR_W'(UNIT_ERR_FROM)) begin
        rec_mem[rec_req.addr[UNIT_REG_W-1:0]] <= rec_req.wdata;
      end
    end else begin
      rec_wait <= rec_wait - 1;
    end
  end

  // Register map model of the field build
  logic [5:0] m_budget;
  logic [2:0] m_alg;
  logic m_row_fast;
  logic [4:0] m_num_elems;
  logic [4:0] m_run_elems;
  logic [12:0] m_bgsel;
  logic [7:0] m_first;
  logic [7:0] m_last;
  logic [7:0] m_sel;
  logic [31:0] m_elem[MAX_ELEMS];
  logic [31:0] m_sticky;
  logic [NUM_IRQ-1:0] m_irq_status;
  logic [NUM_IRQ-1:0] m_irq_enable;
  logic [31:0] m_onl[UNIT_WORDS];
  logic [31:0] m_rec[UNIT_WORDS];
  logic [31:0] m_lbist[UNIT_WORDS];
  logic [25:0] m_ret_pause;
  logic [1:0] m_ret_level;
  logic [23:0] m_ret_timeout;
  logic [2:0] m_ret_cause;
  logic [7:0] m_ret_id;

  function automatic void model_reset();
    m_budget     = 6'd16;
    m_alg        = 3'd2;
    m_row_fast   = 1'b0;
    m_num_elems  = 5'd0;
    m_run_elems  = 5'd0;
    m_bgsel      = 13'd1;
    m_first      = 8'd0;
    m_last       = 8'd179;
    m_sel        = 8'd0;
    foreach (m_elem[i]) m_elem[i] = '0;
    m_sticky     = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_ret_pause  = 26'd400;
    m_ret_level  = 2'd0;
    m_ret_timeout = 24'h01_0000;
    m_ret_cause  = 3'd0;
    m_ret_id     = 8'hFF;
  endfunction

  // A supply handshake error leaves its cause and id in RET_STATUS
  always @(posedge clk) begin
    if (rst_n && src_event[ST_RET_ERR]) begin
      m_ret_cause <= src_ret_cause;
      m_ret_id    <= src_ret_id;
    end
  end

  function automatic bit model_known(input logic [REG_ADDR_W-1:0] addr);
    return (addr <= 12'h00D) || (addr >= 12'h010 && addr <= 12'h021) ||
           (addr >= 12'h040 && addr <= 12'h0A3);
  endfunction

  function automatic bit unit_err(input logic [REG_ADDR_W-1:0] addr);
    return (addr >= 12'h040 && addr <= 12'h09F) && (addr[4:0] >= UNIT_ERR_FROM);
  endfunction

  // Outcome of one access as the specification gives it: err, and the
  // model updated for an accepted write
  function automatic bit model_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                                      input logic [31:0] data, output logic [31:0] rdata);
    logic [IMG_W-1:0] image;
    image = image_of(m_sel);
    rdata = '0;
    if (!model_known(addr) || unit_err(addr)) return 1'b1;
    if (write && addr >= 12'h010 && addr <= 12'h01F && src_busy) return 1'b1;
    if (write) begin
      case (addr)
        12'h002: m_sticky = m_sticky & ~data;
        12'h003: m_budget = (data[5:0] == 0) ? 6'd1 : (data[5:0] > 32) ? 6'd32 : data[5:0];
        12'h004: begin
          m_alg       = data[2:0];
          m_row_fast  = data[3];
          m_num_elems = (data[8:4] > 16) ? 5'd16 : data[8:4];
        end
        12'h005: m_bgsel = data[12:0];
        12'h006: begin
          m_first = data[7:0];
          m_last  = data[15:8];
        end
        12'h009: m_sel = data[7:0];
        12'h020: m_irq_status = m_irq_status & ~data[NUM_IRQ-1:0];
        12'h021: m_irq_enable = data[NUM_IRQ-1:0];
        12'h0A0: m_ret_pause = data[25:0];
        12'h0A1: m_ret_level = data[1:0];
        12'h0A2: m_ret_timeout = (data[23:0] < 24'd64) ? 24'd64 : data[23:0];
        default: begin
          if (addr >= 12'h010 && addr <= 12'h01F) m_elem[addr-12'h010] = data;
          if (addr >= 12'h040 && addr <= 12'h05F) m_onl[addr[4:0]] = data;
          if (addr >= 12'h060 && addr <= 12'h07F) m_rec[addr[4:0]] = data;
          if (addr >= 12'h080 && addr <= 12'h09F) m_lbist[addr[4:0]] = data;
        end
      endcase
    end else begin
      case (addr)
        12'h000: rdata = 32'hC0A7_0100;
        12'h002: rdata = m_sticky | {24'd0, src_fuse_busy, 4'd0, src_poweron_done, 1'b1, src_busy};
        12'h003: rdata = {26'd0, m_budget};
        12'h004: rdata = {23'd0, m_num_elems, m_row_fast, m_alg};
        12'h005: rdata = {19'd0, m_bgsel};
        12'h006: rdata = {16'd0, m_last, m_first};
        12'h009: rdata = {24'd0, m_sel};
        12'h00A: rdata = (m_sel < NUM_ALL_ARRAYS) ? result_of(m_sel) : '0;
        12'h00B: rdata = (m_sel < NUM_IMG_WORDS) ? image[31:0] : '0;
        12'h00C: rdata = (m_sel < NUM_IMG_WORDS) ? image[63:32] : '0;
        12'h00D: rdata = spare_map_of();
        12'h020: rdata = 32'(m_irq_status);
        12'h021: rdata = 32'(m_irq_enable);
        12'h0A0: rdata = 32'(m_ret_pause);
        12'h0A1: rdata = 32'(m_ret_level);
        12'h0A2: rdata = 32'(m_ret_timeout);
        12'h0A3: rdata = {12'd0, src_ret_live, 5'd0, m_ret_cause, m_ret_id};
        default: begin
          if (addr >= 12'h010 && addr <= 12'h01F) rdata = m_elem[addr-12'h010];
          if (addr >= 12'h040 && addr <= 12'h05F) rdata = m_onl[addr[4:0]];
          if (addr >= 12'h060 && addr <= 12'h07F) rdata = m_rec[addr[4:0]];
          if (addr >= 12'h080 && addr <= 12'h09F) rdata = m_lbist[addr[4:0]];
        end
      endcase
    end
    return 1'b0;
  endfunction

  // APB master. Signals change on the falling edge and PREADY is looked at
  // mid-cycle, so the transfer ends on the rising edge after PREADY is seen.
  task automatic apb_xfer(input bit write, input logic [APB_ADDR_W-1:0] paddr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          input logic [2:0] prot, output logic [31:0] rdata,
                          output bit slverr, output int unsigned waits);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = paddr;
    apb_req.pwdata  = write ? wdata : 32'($urandom);
    apb_req.pstrb   = write ? strb : 4'd0;
    apb_req.pprot   = prot;
    check(!apb_rsp.pready, "PREADY high in a setup phase");
    @(negedge clk);
    apb_req.penable = 1'b1;
    waits = 0;
    while (!apb_rsp.pready) begin
      waits++;
      @(negedge clk);
      if (waits > TRANSFER_LIMIT) begin
        check(1'b0, $sformatf("APB transfer at 0x%04h not ready after %0d cycles", paddr, waits));
        break;
      end
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    irq_at_ready = irq;
    @(negedge clk);
    apb_req = '0;
  endtask

  // A privileged data access with full strobes
  task automatic apb_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           output bit slverr);
    logic [31:0] unused_rdata;
    int unsigned waits;
    apb_xfer(1'b1, {addr, 2'b00}, data, 4'hF, 3'b001, unused_rdata, slverr, waits);
  endtask

  task automatic apb_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          output bit slverr);
    int unsigned waits;
    apb_xfer(1'b0, {addr, 2'b00}, '0, 4'h0, 3'b001, data, slverr, waits);
  endtask

  // Checked accesses against the model
  task automatic write_check(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                             input string where);
    bit slverr;
    bit want_err;
    logic [31:0] unused_rdata;
    apb_write(addr, data, slverr);
    want_err = model_access(1'b1, addr, data, unused_rdata);
    check(slverr == want_err, $sformatf("%s: write 0x%03h PSLVERR %0d, expected %0d", where, addr,
                                        slverr, want_err));
  endtask

  task automatic read_check(input logic [REG_ADDR_W-1:0] addr, input string where);
    logic [31:0] data;
    logic [31:0] want;
    bit slverr;
    bit want_err;
    apb_read(addr, data, slverr);
    want_err = model_access(1'b0, addr, '0, want);
    check(slverr == want_err, $sformatf("%s: read 0x%03h PSLVERR %0d, expected %0d", where, addr,
                                        slverr, want_err));
    if (!want_err) begin
      check(data == want, $sformatf("%s: read 0x%03h = %h, model %h", where, addr, data, want));
    end else begin
      check(data == '0, $sformatf("%s: refused read 0x%03h returned %h", where, addr, data));
    end
  endtask

  task automatic read_all(input string where);
    for (int a = 0; a < 12'h0A4; a++) begin
      if (model_known(12'(a)) && !unit_err(12'(a))) read_check(12'(a), where);
    end
    check(budget == m_budget, $sformatf("%s: o_budget %0d, model %0d", where, budget, m_budget));
    for (int i = 0; i < MAX_ELEMS; i++) begin
      check(elems[i] == m_elem[i], $sformatf("%s: o_elems[%0d] %h, model %h", where, i, elems[i],
                                             m_elem[i]));
    end
    check(ret_pause == m_ret_pause && ret_level == m_ret_level && ret_timeout == m_ret_timeout,
          $sformatf("%s: screening outputs %h %h %h, model %h %h %h", where, ret_pause, ret_level,
                    ret_timeout, m_ret_pause, m_ret_level, m_ret_timeout));
  endtask

  // Resets seen on a clock edge, so that a requester notices even a reset
  // of a single cycle
  int unsigned reset_count = 0;
  always @(posedge clk) begin
    if (!rst_n) reset_count++;
  end

  // Requester in the place of the TCK crossing: valid held until ack and
  // dropped in the cycle after it. A reset drops it too.
  task automatic tap_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit err, output bit aborted);
    int unsigned waited = 0;
    int unsigned resets;
    @(negedge clk);
    resets = reset_count;
    tap_req.valid = 1'b1;
    tap_req.write = write;
    tap_req.addr  = addr;
    tap_req.wdata = wdata;
    aborted = 1'b0;
    do begin
      @(negedge clk);
      waited++;
      if (reset_count != resets) aborted = 1'b1;
    end while (!tap_rsp.ack && !aborted && waited < TRANSFER_LIMIT);
    check(aborted || tap_rsp.ack, $sformatf("TAP-side access at 0x%03h never acked", addr));
    rdata = tap_rsp.rdata;
    err   = tap_rsp.err;
    if (!aborted) @(negedge clk);
    tap_req = '0;
  endtask

  // Pulse status and interrupt events for one cycle
  task automatic pulse_events(input logic [31:0] mask);
    @(negedge clk);
    src_event = mask;
    @(negedge clk);
    src_event = '0;
    m_sticky = m_sticky | (mask & STICKY_BITS);
    m_irq_status = m_irq_status | irq_bits(mask);
  endtask

  function automatic logic [NUM_IRQ-1:0] irq_bits(input logic [31:0] mask);
    logic [NUM_IRQ-1:0] bits = '0;
    bits[IRQ_RUN_DONE]     = mask[ST_RUN_DONE];
    bits[IRQ_UNREPAIRABLE] = mask[ST_UNREPAIRABLE];
    bits[IRQ_CHAIN_ERR]    = mask[ST_CHAIN_ERR];
    bits[IRQ_FUSE_DONE]    = mask[ST_FUSE_DONE];
    bits[IRQ_FUSE_ERR]     = mask[ST_FUSE_ERR];
    bits[IRQ_PORT_ERR]     = mask[ST_PORT_ERR];
    bits[IRQ_CMD_ERR]      = mask[ST_CMD_ERR];
    bits[IRQ_ONL_REPAIR]   = mask[EVT_ONL_REPAIR];
    bits[IRQ_ONL_ERROR]    = mask[EVT_ONL_ERROR];
    bits[IRQ_REC_TRIGGER]  = mask[EVT_REC_TRIGGER];
    bits[IRQ_REC_FROZEN]   = mask[EVT_REC_FROZEN];
    bits[IRQ_LBIST_DONE]   = mask[EVT_LBIST_DONE];
    bits[IRQ_RET_ERR]      = mask[ST_RET_ERR];
    return bits;
  endfunction

  // The interrupt line is known out of reset
  always @(negedge clk) begin
    if (rst_n) check(!$isunknown(irq), "interrupt line unknown");
  end

  // Registers of the shared spare arrays: RANGE covers ids 0 to 179 out of
  // reset, SEL reaches the map words, SPARE_MAP gathers them and STATUS bit
  // 13 is sticky with no interrupt of its own
  task automatic test_spare_regs();
    logic [31:0] data;
    bit slverr;
    int unsigned waits;
    int unsigned seen_before;

    apb_read(REG_RANGE, data, slverr);
    check(!slverr && data == 32'h0000_B300, $sformatf("RANGE out of reset %h, expected B300", data));
    for (int id = IMG_MAP_BASE; id < NUM_IMG_WORDS; id++) begin
      write_check(REG_SEL, 32'(id), "SEL of a map word");
      read_check(REG_SEL, "SEL of a map word");
      read_check(REG_IMAGE_LO, $sformatf("IMAGE_LO of word %0d", id));
      read_check(REG_IMAGE_HI, $sformatf("IMAGE_HI of word %0d", id));
    end

    // Past the result file and past the image: 0, and no access
    for (int id = IMG_MAP_BASE - 1; id < NUM_IMG_WORDS + 2; id++) begin
      int unsigned reads_before;
      write_check(REG_SEL, 32'(id), "SEL past the arrays");
      reads_before = img_ids.size() + res_ids.size();
      read_check(REG_RESULT, $sformatf("RESULT of SEL %0d", id));
      read_check(REG_IMAGE_LO, $sformatf("IMAGE_LO of SEL %0d", id));
      check(img_ids.size() + res_ids.size() - reads_before == (id < NUM_ALL_ARRAYS) + (id < NUM_IMG_WORDS),
            $sformatf("SEL %0d: %0d reads", id, img_ids.size() + res_ids.size() - reads_before));
    end
    write_check(REG_SEL, 32'd255, "SEL 255");
    read_check(REG_IMAGE_HI, "IMAGE_HI of SEL 255");

    // Four image reads, spare 0 first, whatever SEL holds
    write_check(REG_SEL, 32'd17, "SEL before SPARE_MAP");
    seen_before = img_ids.size();
    apb_xfer(1'b0, {REG_SPARE_MAP, 2'b00}, '0, 4'h0, 3'b001, data, slverr, waits);
    check(!slverr && data == spare_map_of(), $sformatf("SPARE_MAP %h, expected %h", data, spare_map_of()));
    check(img_ids.size() == seen_before + NUM_SPARE_ARRAYS,
          $sformatf("SPARE_MAP made %0d image reads", img_ids.size() - seen_before));
    for (int p = 0; p < NUM_SPARE_ARRAYS && seen_before + p < img_ids.size(); p++) begin
      check(img_ids[seen_before+p] == ARRAY_ID_W'(IMG_MAP_BASE + p),
            $sformatf("SPARE_MAP read %0d of word %0d", p, img_ids[seen_before+p]));
    end
    write_check(REG_SPARE_MAP, 32'hFFFF_FFFF, "SPARE_MAP write");
    read_check(REG_SPARE_MAP, "SPARE_MAP after a write");
    read_check(REG_SEL, "SEL after SPARE_MAP");

    // STATUS.IN_USE_UNREP
    pulse_events(32'd1 << ST_IN_USE_UNREP);
    read_check(REG_STATUS, "IN_USE_UNREP set");
    check(!irq && m_irq_status == '0, "IN_USE_UNREP raised an interrupt");
    read_check(REG_IRQ_STATUS, "IN_USE_UNREP in IRQ_STATUS");
    pulse_events(32'd1 << ST_IN_USE_UNREP);
    read_check(REG_STATUS, "IN_USE_UNREP set twice");
    write_check(REG_STATUS, 32'd1 << ST_IN_USE_UNREP, "IN_USE_UNREP clear");
    read_check(REG_STATUS, "IN_USE_UNREP cleared");
  endtask

  // Tests
  task automatic test_basic();
    int unsigned waits;
    logic [31:0] data;
    bit slverr;

    read_all("after reset");

    // Wait states of an uncontended direct register
    apb_xfer(1'b0, {REG_ID, 2'b00}, '0, 4'h0, 3'b001, data, slverr, waits);
    check(waits == DIRECT_WAITS && !slverr && data == REG_ID_VALUE,
          $sformatf("ID read: %0d wait states, PSLVERR %0d, data %h", waits, slverr, data));

    write_check(REG_BUDGET, 32'd0, "budget 0");
    write_check(REG_BUDGET, 32'd45, "budget 45");
    write_check(REG_BUDGET, 32'd7, "budget 7");
    write_check(REG_ALGO, 32'h0000_01FB, "algo");
    write_check(REG_BGSEL, 32'hFFFF_FFFF, "bgsel");
    write_check(REG_RANGE, 32'h1234_2010, "range");
    write_check(REG_SEL, 32'd17, "sel");
    for (int i = 0; i < MAX_ELEMS; i++) begin
      write_check(REG_ELEM0 + 12'(i), $urandom, "elem");
    end
    write_check(REG_IRQ_ENABLE, 32'hFFFF_FFFF, "irq enable");
    for (int i = 0; i < 24; i++) write_check(REG_ONL_BASE + 12'(i), $urandom, "online block");
    for (int i = 0; i < 24; i++) write_check(REG_REC_BASE + 12'(i), $urandom, "recorder block");
    for (int i = 0; i < 24; i++) write_check(REG_LBIST_BASE + 12'(i), $urandom, "logic BIST block");
    read_all("after writes");
    write_check(REG_IRQ_ENABLE, 32'h0, "irq enable off");
  endtask

  task automatic test_errors();
    logic [31:0] data;
    bit slverr;
    int unsigned waits;
    logic [REG_ADDR_W-1:0] unknown[] = '{12'h00E, 12'h00F, 12'h022, 12'h03F, 12'h0A4,
                                         12'h0BF, 12'h7FF, 12'hFFF};
    int unsigned takes;

    foreach (unknown[i]) begin
      write_check(unknown[i], $urandom, "unknown write");
      read_check(unknown[i], "unknown read");
    end
    write_check(REG_ONL_BASE + 12'd30, 32'h1, "online block error");
    read_check(REG_REC_BASE + 12'd25, "recorder block error");
    write_check(REG_LBIST_BASE + 12'd31, 32'h1, "logic BIST block error");

    // Refused in the slave: nothing reaches the register bus
    takes = bus_takes;
    for (int strb = 0; strb < 15; strb++) begin
      apb_xfer(1'b1, {REG_BUDGET, 2'b00}, 32'd3, 4'(strb), 3'b001, data, slverr, waits);
      check(slverr && waits == 0, $sformatf("write with PSTRB %b: PSLVERR %0d after %0d waits",
                                            4'(strb), slverr, waits));
    end
    for (int prot = 0; prot < 8; prot += 2) begin
      apb_xfer(1'b1, {REG_BUDGET, 2'b00}, 32'd3, 4'hF, 3'(prot), data, slverr, waits);
      check(slverr, $sformatf("unprivileged write with PPROT %b not refused", 3'(prot)));
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb_xfer(1'b0, {REG_ID, 2'(offset)}, '0, 4'h0, 3'b001, data, slverr, waits);
      check(slverr && data == '0, $sformatf("unaligned read at offset %0d not refused", offset));
      apb_xfer(1'b1, {REG_BUDGET, 2'(offset)}, 32'd3, 4'hF, 3'b001, data, slverr, waits);
      check(slverr, $sformatf("unaligned write at offset %0d not refused", offset));
    end
    check(bus_takes == takes, $sformatf("%0d refused transfers reached the register bus",
                                        bus_takes - takes));
    read_all("after refused writes");

    // Any PPROT may read, and a privileged write ignores the other two bits
    for (int prot = 0; prot < 8; prot++) begin
      apb_xfer(1'b0, {REG_BUDGET, 2'b00}, '0, 4'h0, 3'(prot), data, slverr, waits);
      check(!slverr && data == 32'(m_budget), $sformatf("read with PPROT %b: %0d %h", 3'(prot),
                                                         slverr, data));
    end
    for (int prot = 1; prot < 8; prot += 2) begin
      apb_xfer(1'b1, {REG_BUDGET, 2'b00}, 32'(prot + 2), 4'hF, 3'(prot), data, slverr, waits);
      check(!slverr, $sformatf("privileged write with PPROT %b refused", 3'(prot)));
      void'(model_access(1'b1, REG_BUDGET, 32'(prot + 2), data));
    end
    read_all("after privileged writes");
  endtask

  // The element table is locked while BUSY, and the element count of a
  // running table keeps its value until BUSY falls
  task automatic test_table_lock();
    logic [4:0] count_before;
    write_check(REG_ALGO, 32'h0000_0057, "algo before lock");
    repeat (2) @(negedge clk);
    count_before = num_elems;
    check(count_before == 5'd5, $sformatf("element count %0d, expected 5", count_before));
    @(negedge clk);
    src_busy = 1'b1;
    for (int i = 0; i < MAX_ELEMS; i++) begin
      write_check(REG_ELEM0 + 12'(i), $urandom, "elem while busy");
      read_check(REG_ELEM0 + 12'(i), "elem read while busy");
    end
    write_check(REG_ALGO, 32'h0000_00C7, "algo while busy");
    read_check(REG_ALGO, "algo read while busy");
    check(num_elems == count_before, $sformatf("element count moved to %0d while busy", num_elems));
    read_all("busy");
    @(negedge clk);
    src_busy = 1'b0;
    repeat (2) @(negedge clk);
    check(num_elems == 5'd12, $sformatf("element count %0d after busy, expected 12", num_elems));
    write_check(REG_ELEM0 + 12'd3, 32'hDEAD_BEEF, "elem after busy");
    read_all("after busy");
  endtask

  // Every combination of the four CTRL commands, idle and busy. FUSE_PROG
  // is refused with CMD_ERR while busy and when the write also starts a RUN,
  // RELOAD or logic BIST session. The other pulses are judged by the
  // scheduler.
  task automatic test_commands();
    for (int busy = 0; busy < 2; busy++) begin
      for (int bits = 0; bits < 16; bits++) begin
        int unsigned runs;
        int unsigned reloads;
        int unsigned fuse_progs;
        int unsigned lbists;
        bit fuse_ok;
        runs = run_pulses;
        reloads = reload_pulses;
        fuse_progs = fuse_prog_pulses;
        lbists = lbist_pulses;
        @(negedge clk);
        src_busy = 1'(busy);
        write_check(REG_CTRL, 32'(bits) | ($urandom & 32'hFFFF_FFF0), "command write");
        repeat (2) @(negedge clk);
        fuse_ok = bits[CTRL_FUSE_PROG] && !busy && bits[3:0] == (4'd1 << CTRL_FUSE_PROG);
        check(run_pulses - runs == 32'(bits[CTRL_RUN]) &&
              reload_pulses - reloads == 32'(bits[CTRL_RELOAD]) &&
              lbist_pulses - lbists == 32'(bits[CTRL_LBIST]) &&
              fuse_prog_pulses - fuse_progs == 32'(fuse_ok),
              $sformatf("CTRL %b busy %0d: pulses run %0d reload %0d fuse %0d lbist %0d", 4'(bits),
                        busy, run_pulses - runs, reload_pulses - reloads,
                        fuse_prog_pulses - fuse_progs, lbist_pulses - lbists));
        if (bits[CTRL_FUSE_PROG] && !fuse_ok) begin
          m_sticky[ST_CMD_ERR] = 1'b1;
          m_irq_status[IRQ_CMD_ERR] = 1'b1;
        end
        read_check(REG_STATUS, $sformatf("status after CTRL %b busy %0d", 4'(bits), busy));
        read_check(REG_IRQ_STATUS, $sformatf("irq status after CTRL %b busy %0d", 4'(bits), busy));
        write_check(REG_STATUS, 32'd1 << ST_CMD_ERR, "clear CMD_ERR");
        write_check(REG_IRQ_STATUS, IRQ_ALL, "clear interrupts");
      end
    end
    @(negedge clk);
    src_busy = 1'b0;
    read_all("after commands");
  endtask

  task automatic test_irq();
    bit slverr;
    logic [31:0] every;
    every = STICKY_BITS | UNIT_EVENTS;

    // Status bits set with the line disabled
    pulse_events(every);
    check(!irq, "interrupt raised with every source disabled");
    read_check(REG_IRQ_STATUS, "irq status after events");
    read_check(REG_STATUS, "status after events");

    // Each bit alone drives the line
    for (int b = 0; b < NUM_IRQ; b++) begin
      write_check(REG_IRQ_ENABLE, 32'd1 << b, "irq enable one bit");
      check(irq_at_ready == m_irq_status[b], $sformatf("irq %0d as the enable of bit %0d completes",
                                                       irq_at_ready, b));
      @(negedge clk);
      check(irq == m_irq_status[b], $sformatf("irq %0d with only bit %0d enabled", irq, b));
    end

    // Clear all, then the line stays low
    write_check(REG_IRQ_STATUS, 32'hFFFF_FFFF, "irq clear");
    write_check(REG_IRQ_ENABLE, IRQ_ALL, "irq enable all");
    @(negedge clk);
    check(!irq, "interrupt high after clearing every status bit");
    read_check(REG_IRQ_STATUS, "irq status after clear");

    // An event raises the line one cycle after its pulse
    for (int e = 0; e < 32; e++) begin
      if (irq_bits(32'd1 << e) == '0) continue;
      @(negedge clk);
      src_event = 32'd1 << e;
      @(negedge clk);
      src_event = '0;
      check(irq, $sformatf("interrupt not raised one cycle after event %0d", e));
      m_irq_status = m_irq_status | irq_bits(32'd1 << e);
      m_sticky = m_sticky | ((32'd1 << e) & STICKY_BITS);
      read_check(REG_IRQ_STATUS, "irq status after one event");
      write_check(REG_IRQ_STATUS, 32'(irq_bits(32'd1 << e)), "irq clear one");
      check(!irq_at_ready, $sformatf("interrupt high as the clear of event %0d completes", e));
      @(negedge clk);
      check(!irq, $sformatf("interrupt still high after clearing event %0d", e));
    end

    // Power-on done sets its bit on the rising edge only
    @(negedge clk);
    src_poweron_done = 1'b1;
    @(negedge clk);
    check(irq, "interrupt not raised by power-on done");
    m_irq_status[IRQ_POWERON_DONE] = 1'b1;
    write_check(REG_IRQ_STATUS, 32'd1 << IRQ_POWERON_DONE, "clear power-on done");
    repeat (3) @(negedge clk);
    check(!irq, "power-on done level set its bit again");
    read_check(REG_IRQ_STATUS, "irq status with power-on done high");

    // An event in the cycle of the clearing write keeps the bit set
    for (int lag = 0; lag < 8; lag++) begin
      fork
        apb_write(REG_IRQ_STATUS, 32'd1 << IRQ_ONL_REPAIR, slverr);
        begin
          int unsigned waited = 0;
          while (!(u_dut.u_regs.take_write && u_dut.bus_req.addr == REG_IRQ_STATUS) &&
                 waited < TRANSFER_LIMIT) begin
            @(negedge clk);
            waited++;
          end
          repeat (lag) @(negedge clk);
          src_event[EVT_ONL_REPAIR] = 1'b1;
          @(negedge clk);
          src_event = '0;
        end
      join
      @(negedge clk);
      check(irq && u_dut.u_regs.irq_status_r[IRQ_ONL_REPAIR],
            $sformatf("event %0d cycles into a clearing write was lost", lag));
      m_irq_status[IRQ_ONL_REPAIR] = 1'b1;
      write_check(REG_IRQ_STATUS, IRQ_ALL, "irq clear all");
      m_sticky = '0;
      write_check(REG_STATUS, 32'hFFFF_FFFF, "status clear all");
    end
    write_check(REG_IRQ_ENABLE, 32'h0, "irq enable off");
  endtask

  // TAP side and APB present accesses to one register with a random offset
  // between them. An earlier arrival goes first and in the same cycle the
  // TAP goes first, so the APB read returns the TAP's value exactly then.
  task automatic test_collisions();
    int unsigned same = 0;
    for (int n = 0; n < COLLISIONS; n++) begin
      int lead;
      int tap_at;
      int apb_at;
      logic [5:0] old_value;
      logic [5:0] tap_value;
      logic [31:0] apb_data;
      logic [31:0] tap_rdata;
      bit apb_err;
      bit tap_err;
      bit aborted;
      int unsigned waits;
      bit tap_writes;

      lead = $urandom_range(4, 0) - 2;
      tap_writes = 1'($urandom);
      old_value = m_budget;
      tap_value = 6'($urandom_range(32, 1));
      if (tap_value == old_value) tap_value = (old_value == 6'd1) ? 6'd2 : 6'd1;
      @(negedge clk);
      fork
        begin
          apb_at = cycle + 3;
          if (tap_writes) begin
            apb_xfer(1'b0, {REG_BUDGET, 2'b00}, '0, 4'h0, 3'b001, apb_data, apb_err, waits);
          end else begin
            apb_xfer(1'b1, {REG_BUDGET, 2'b00}, 32'(tap_value), 4'hF, 3'b001, apb_data, apb_err,
                     waits);
          end
        end
        begin
          repeat (lead + 2) @(negedge clk);
          tap_at = cycle;
          tap_access(tap_writes, REG_BUDGET, 32'(tap_value), tap_rdata, tap_err, aborted);
        end
      join
      check(!apb_err && !tap_err && !aborted, "collision access refused");
      // Both now name the rising edge on which the arbiter first sees the request
      tap_at = tap_at + 2;
      if (tap_at == apb_at) same++;
      if (tap_writes) begin
        check(apb_data == 32'((tap_at <= apb_at) ? tap_value : old_value),
              $sformatf("collision %0d (TAP write at %0d, APB read at %0d): APB read %0d, old %0d, TAP wrote %0d",
                        n, tap_at, apb_at, apb_data, old_value, tap_value));
      end else begin
        check(tap_rdata == 32'((tap_at <= apb_at) ? old_value : tap_value),
              $sformatf("collision %0d (APB write at %0d, TAP read at %0d): TAP read %0d, old %0d, APB wrote %0d",
                        n, apb_at, tap_at, tap_rdata, old_value, tap_value));
      end
      m_budget = tap_value;
      read_check(REG_BUDGET, "after collision");
    end
    check(same > COLLISIONS / 10, $sformatf("only %0d same-cycle collisions", same));
  endtask

  // Random single-master traffic against the model, with status events
  task automatic test_random();
    for (int n = 0; n < RANDOM_ACCESSES; n++) begin
      logic [REG_ADDR_W-1:0] addr;
      int unsigned pick = $urandom_range(99, 0);
      if (pick < 40) addr = 12'($urandom_range(12'h021, 0));
      else if (pick < 70) addr = 12'($urandom_range(12'h09F, 12'h040));
      else if (pick < 75) addr = 12'($urandom);
      else if (pick < 80) addr = 12'($urandom_range(12'h0A3, 12'h0A0));
      else addr = 12'($urandom_range(12'h01F, 12'h010));
      src_ret_live = 4'($urandom);
      src_ret_cause = ret_cause_e'($urandom_range(4, 1));
      src_ret_id = 8'($urandom);
      if (addr == REG_CTRL) addr = REG_SEL;
      if ($urandom_range(9, 0) == 0) pulse_events($urandom & (STICKY_BITS | UNIT_EVENTS));
      if ($urandom_range(19, 0) == 0) begin
        @(negedge clk);
        src_busy = ~src_busy;
      end
      if ($urandom_range(1, 0) == 0) write_check(addr, $urandom, "random write");
      else read_check(addr, "random read");
    end
    @(negedge clk);
    src_busy = 1'b0;
    read_all("after random traffic");
  endtask

  // Resets alone, in mid-transfer, and an access in the first cycle after
  task automatic test_resets();
    for (int n = 0; n < RESET_SWEEPS; n++) begin
      logic [31:0] data;
      bit slverr;
      int unsigned waits;
      int unsigned delay;
      int unsigned takes;

      // A transfer whose setup phase falls in reset waits out the reset and
      // ends with PSLVERR, and nothing is issued
      write_check(REG_BUDGET, 32'd9, "before reset");
      @(negedge clk);
      rst_n = 1'b0;
      takes = bus_takes;
      fork
        apb_xfer(1'b1, {REG_BUDGET, 2'b00}, 32'd5, 4'hF, 3'b001, data, slverr, waits);
        begin
          repeat ($urandom_range(6, 2)) begin
            @(negedge clk);
            check(!apb_rsp.pready, "PREADY high during reset");
          end
          rst_n = 1'b1;
        end
      join
      model_reset();
      src_poweron_done = 1'b0;
      check(slverr, "transfer begun in reset completed without PSLVERR");
      check(bus_takes == takes, "transfer begun in reset reached the register bus");
      read_check(REG_BUDGET, "after reset in transfer");

      // Reset at a random point of an APB write and of a TAP-side access
      delay = $urandom_range(8, 1);
      fork
        apb_xfer(1'b1, {REG_SEL, 2'b00}, 32'd77, 4'hF, 3'b001, data, slverr, waits);
        begin
          logic [31:0] tap_rdata;
          bit tap_err;
          bit aborted;
          tap_access(1'b1, REG_BGSEL, 32'h55, tap_rdata, tap_err, aborted);
        end
        begin
          repeat (delay) @(negedge clk);
          rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      model_reset();
      src_poweron_done = 1'b0;
      read_check(REG_SEL, "SEL after reset in mid-write");
      read_check(REG_BGSEL, "BGSEL after reset in mid-write");

      // Setup phase in the first cycle after the reset ends
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      fork
        begin
          @(negedge clk);
          rst_n = 1'b1;
          model_reset();
        end
        apb_xfer(1'b1, {REG_BUDGET, 2'b00}, 32'd11, 4'hF, 3'b001, data, slverr, waits);
      join
      check(!slverr, "write in the first cycle after reset refused");
      void'(model_access(1'b1, REG_BUDGET, 32'd11, data));
      read_check(REG_BUDGET, "after first-cycle write");
    end
  endtask

  // Requester on the factory register file's bus
  task automatic fac_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit err);
    int unsigned waited = 0;
    @(negedge clk);
    fac_req.valid = 1'b1;
    fac_req.write = write;
    fac_req.addr  = addr;
    fac_req.wdata = wdata;
    do begin
      @(negedge clk);
      waited++;
    end while (!fac_rsp.ack && waited < TRANSFER_LIMIT);
    check(fac_rsp.ack, $sformatf("factory access at 0x%03h never acked", addr));
    rdata = fac_rsp.rdata;
    err   = fac_rsp.err;
    @(negedge clk);
    fac_req = '0;
  endtask

  // Screening registers: reset values, fields, the timeout floor, the
  // read-only status with the cause and id of the last error, STATUS.RET_ERR
  // and its interrupt bit, and the factory build, which keeps only RET_PAUSE
  task automatic test_screening();
    logic [31:0] data;
    bit slverr;
    logic [23:0] timeouts[] = '{24'd0, 24'd1, 24'd63, 24'd64, 24'd65, 24'd400, 24'hFF_FFFF};

    read_check(REG_RET_PAUSE, "RET_PAUSE reset");
    read_check(REG_RET_LEVEL, "RET_LEVEL reset");
    read_check(REG_RET_TIMEOUT, "RET_TIMEOUT reset");
    read_check(REG_RET_STATUS, "RET_STATUS reset");
    apb_read(REG_RET_PAUSE, data, slverr);
    check(data == 32'h0000_0190, $sformatf("RET_PAUSE resets to %h", data));
    apb_read(REG_RET_TIMEOUT, data, slverr);
    check(data == 32'h0001_0000, $sformatf("RET_TIMEOUT resets to %h", data));
    apb_read(REG_RET_STATUS, data, slverr);
    check(data == 32'h0000_00FF, $sformatf("RET_STATUS resets to %h", data));

    // Fields and the floor of 64
    write_check(REG_RET_PAUSE, 32'hFFFF_FFFF, "RET_PAUSE all ones");
    read_check(REG_RET_PAUSE, "RET_PAUSE all ones");
    write_check(REG_RET_PAUSE, 32'h0126_25A0, "RET_PAUSE 2,500,000 at prescale 1");
    read_check(REG_RET_PAUSE, "RET_PAUSE 2,500,000 at prescale 1");
    write_check(REG_RET_LEVEL, 32'hFFFF_FFFE, "RET_LEVEL");
    read_check(REG_RET_LEVEL, "RET_LEVEL");
    foreach (timeouts[i]) begin
      write_check(REG_RET_TIMEOUT, 32'hAB00_0000 | 32'(timeouts[i]), "RET_TIMEOUT");
      read_check(REG_RET_TIMEOUT, $sformatf("RET_TIMEOUT after writing %0d", timeouts[i]));
    end
    apb_read(REG_RET_TIMEOUT, data, slverr);
    check(data == 32'h00FF_FFFF, $sformatf("RET_TIMEOUT largest reads %h", data));
    write_check(REG_RET_TIMEOUT, 32'd10, "RET_TIMEOUT 10");
    apb_read(REG_RET_TIMEOUT, data, slverr);
    check(data == 32'd64, $sformatf("RET_TIMEOUT written 10 reads %0d", data));

    // Read-only status and its live bits
    for (int live = 0; live < 16; live++) begin
      @(negedge clk);
      src_ret_live = 4'(live);
      write_check(REG_RET_STATUS, $urandom, "RET_STATUS write");
      read_check(REG_RET_STATUS, $sformatf("RET_STATUS live %b", 4'(live)));
    end

    // Errors set RET_ERR and IRQ bit 13 in the next cycle and leave their
    // cause and id, which clearing the bits keeps
    write_check(REG_IRQ_ENABLE, 32'd1 << IRQ_RET_ERR, "enable RET_ERR");
    for (int n = 0; n < 6; n++) begin
      @(negedge clk);
      src_ret_cause = ret_cause_e'(n % 4 + 1);
      src_ret_id = (n == 5) ? RET_NO_ARRAY : 8'($urandom_range(179, 0));
      src_event[ST_RET_ERR] = 1'b1;
      check(!irq && !u_dut.u_regs.sticky_r[ST_RET_ERR], "RET_ERR set in the cycle of the error");
      @(negedge clk);
      src_event = '0;
      src_ret_cause = ret_cause_e'($urandom_range(4, 1));
      src_ret_id = 8'($urandom);
      check(irq && u_dut.u_regs.sticky_r[ST_RET_ERR],
            $sformatf("RET_ERR or its interrupt not set in the cycle after error %0d", n));
      m_sticky[ST_RET_ERR] = 1'b1;
      m_irq_status[IRQ_RET_ERR] = 1'b1;
      read_check(REG_STATUS, "STATUS after a handshake error");
      read_check(REG_IRQ_STATUS, "IRQ_STATUS after a handshake error");
      read_check(REG_RET_STATUS, "RET_STATUS after a handshake error");
      write_check(REG_STATUS, 32'd1 << ST_RET_ERR, "clear RET_ERR");
      write_check(REG_IRQ_STATUS, 32'd1 << IRQ_RET_ERR, "clear IRQ RET_ERR");
      check(!irq_at_ready, "interrupt high as RET_ERR is cleared");
      m_sticky[ST_RET_ERR] = 1'b0;
      read_check(REG_STATUS, "STATUS after clearing RET_ERR");
      read_check(REG_RET_STATUS, "RET_STATUS kept after clearing RET_ERR");
    end
    write_check(REG_IRQ_ENABLE, 32'h0, "irq enable off");
    src_ret_live = '0;
    read_all("after screening registers");

    // Factory build: RET_PAUSE only, the other three refused with err and
    // RET_ERR never set
    fac_access(1'b0, REG_RET_PAUSE, '0, data, slverr);
    check(!slverr && data == 32'h0000_0190, $sformatf("factory RET_PAUSE reset %h err %0d", data,
                                                      slverr));
    fac_access(1'b1, REG_RET_PAUSE, 32'hF300_1234, data, slverr);
    check(!slverr, "factory RET_PAUSE write refused");
    fac_access(1'b0, REG_RET_PAUSE, '0, data, slverr);
    check(!slverr && data == 32'h0300_1234, $sformatf("factory RET_PAUSE reads %h", data));
    check(fac_ret_pause == 26'h300_1234, $sformatf("factory pause output %h", fac_ret_pause));
    for (int a = 12'h0A1; a <= 12'h0A3; a++) begin
      fac_access(1'b0, 12'(a), '0, data, slverr);
      check(slverr && data == '0, $sformatf("factory read of 0x%03h: err %0d data %h", a, slverr,
                                            data));
      fac_access(1'b1, 12'(a), 32'hFFFF_FFFF, data, slverr);
      check(slverr, $sformatf("factory write of 0x%03h not refused", a));
    end
    @(negedge clk);
    src_event[ST_RET_ERR] = 1'b1;
    @(negedge clk);
    src_event = '0;
    m_sticky[ST_RET_ERR] = 1'b1;
    m_irq_status[IRQ_RET_ERR] = 1'b1;
    fac_access(1'b0, REG_STATUS, '0, data, slverr);
    check(!slverr && !data[ST_RET_ERR], $sformatf("factory STATUS %h after an error", data));
    write_check(REG_STATUS, 32'd1 << ST_RET_ERR, "clear RET_ERR");
    write_check(REG_IRQ_STATUS, 32'd1 << IRQ_RET_ERR, "clear IRQ RET_ERR");
    m_sticky[ST_RET_ERR] = 1'b0;
  endtask

  // STATUS read in the cycles around the end of a command. BUSY falls with
  // the run-done pulse and FUSE_BUSY with the fuse-done pulse, and a read
  // that shows the command no longer in progress must show it ended. A
  // handshake error reads in STATUS from the cycle after it. Each requester
  // reads once per trial, at a delay that moves its take across the event.
  localparam int unsigned VIA_APB = 0;
  localparam int unsigned VIA_TAP = 1;
  localparam int unsigned VIA_FACTORY = 2;
  localparam int unsigned END_RUN = 0;
  localparam int unsigned END_FUSE = 1;
  localparam int unsigned END_RET_ERR = 2;
  localparam int EVENT_STEP = 8;
  localparam int EVENT_STEPS = 32;
  localparam int MAX_READ_DELAY = 14;
  localparam int NEAR = 2;

  function automatic bit status_take(input int unsigned via);
    if (via == VIA_FACTORY) begin
      return rst_n && fac_req.valid && fac_idle_q && !fac_req.write && fac_req.addr == REG_STATUS;
    end
    return rst_n && bus_req.valid && bus_idle_q && !bus_req.write && bus_req.addr == REG_STATUS;
  endfunction

  // One read of STATUS and the step of its take after the event
  task automatic status_trial(input int unsigned via, input int unsigned kind,
                              input int read_delay, output logic [31:0] data,
                              output int offset);
    int take_step = -1;
    int unsigned event_bit;
    bit err = 1'b0;
    bit aborted = 1'b0;

    event_bit = (kind == END_RUN) ? ST_RUN_DONE : (kind == END_FUSE) ? ST_FUSE_DONE : ST_RET_ERR;
    @(negedge clk);
    src_busy = (kind == END_RUN);
    src_fuse_busy = (kind == END_FUSE);
    fork
      begin
        repeat (read_delay) @(negedge clk);
        case (via)
          VIA_APB: apb_read(REG_STATUS, data, err);
          VIA_TAP: tap_access(1'b0, REG_STATUS, '0, data, err, aborted);
          default: fac_access(1'b0, REG_STATUS, '0, data, err);
        endcase
      end
      begin
        for (int step = 0; step < EVENT_STEPS; step++) begin
          @(negedge clk);
          if (step == EVENT_STEP) begin
            src_busy = 1'b0;
            src_fuse_busy = 1'b0;
          end
          src_event[event_bit] = (step == EVENT_STEP);
          @(posedge clk);
          if (status_take(via)) take_step = step;
        end
      end
    join
    src_event = '0;
    check(!err && !aborted && take_step >= 0,
          $sformatf("STATUS read %0d/%0d/%0d: err %0d, aborted %0d, take step %0d", via, kind,
                    read_delay, err, aborted, take_step));
    offset = take_step - EVENT_STEP;
    m_sticky[event_bit] = 1'b1;
    m_irq_status = m_irq_status | irq_bits(32'd1 << event_bit);
  endtask

  task automatic test_status_at_end();
    string via_names[3] = '{"APB", "TAP side", "factory"};
    string kind_names[3] = '{"RUN", "FUSE_PROG", "handshake error"};
    logic [31:0] unused_data;
    bit unused_err;

    for (int unsigned via = 0; via < 3; via++) begin
      for (int unsigned kind = END_RUN; kind <= END_RET_ERR; kind++) begin
        int unsigned near_seen[2*NEAR+1];
        near_seen = '{default: 0};
        for (int read_delay = 0; read_delay <= MAX_READ_DELAY; read_delay++) begin
          logic [31:0] data;
          logic [31:0] want;
          int offset;

          write_check(REG_STATUS, STICKY_BITS, "clear sticky bits");
          fac_access(1'b1, REG_STATUS, STICKY_BITS, unused_data, unused_err);
          status_trial(via, kind, read_delay, data, offset);

          // Present state and the bit that records the end
          want = 32'(1) << ST_FUNC_READY;
          want[ST_POWERON_DONE] = (via == VIA_FACTORY) || src_poweron_done;
          if (kind == END_RUN) begin
            want[ST_BUSY] = (offset < 0);
            want[ST_RUN_DONE] = (offset >= 0);
          end else if (kind == END_FUSE) begin
            want[ST_FUSE_BUSY] = (offset < 0);
            want[ST_FUSE_DONE] = (offset >= 0);
          end else begin
            want[ST_RET_ERR] = (offset >= 1) && (via != VIA_FACTORY);
          end
          check(data == want, $sformatf("%s STATUS read %0d cycles after the %s event: %h, expected %h",
                                        via_names[via], offset, kind_names[kind], data, want));
          if (offset >= -NEAR && offset <= NEAR) near_seen[offset+NEAR]++;
        end
        foreach (near_seen[i]) begin
          check(near_seen[i] != 0, $sformatf("%s reads never taken %0d cycles after the %s event",
                                             via_names[via], i - NEAR, kind_names[kind]));
        end
      end
    end

    read_check(REG_STATUS, "STATUS after the end events");
    read_check(REG_IRQ_STATUS, "IRQ_STATUS after the end events");
    read_check(REG_RET_STATUS, "RET_STATUS after the end events");
    write_check(REG_STATUS, STICKY_BITS, "clear sticky bits");
    write_check(REG_IRQ_STATUS, IRQ_ALL, "clear interrupts");
    read_all("after the end events");
  endtask

  initial begin
    automatic string name = "regs_apb";
    foreach (m_onl[i]) m_onl[i] = 32'h0A00_0000 | i;
    foreach (m_rec[i]) m_rec[i] = 32'h0B00_0000 | i;
    foreach (m_lbist[i]) m_lbist[i] = 32'h0C00_0000 | i;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_spare_regs();
    test_basic();
    test_screening();
    test_errors();
    test_table_lock();
    test_commands();
    test_irq();
    test_collisions();
    test_random();
    test_resets();
    test_status_at_end();

    check(unit_bad_addr == 0, "a unit block saw an offset outside its 32 words");
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %0d errors, first: %s", name, errors, first_error);
    end
    $finish;
  end

endmodule
