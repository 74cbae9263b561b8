// Unit test of the access path: TAP, TCK crossing and register file
module tb_access;
  timeunit 1ns;
  timeprecision 1ps;

  import cnm_pkg::*;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned WATCHDOG_CYCLES = 6_000_000;
  localparam int unsigned NUM_ELEM_REGS = 16;
  localparam int unsigned RANDOM_WRITES = 60;
  localparam int unsigned RESET_SWEEPS = 24;
  localparam int unsigned RANDOM_ACCESSES = 150;

  // TCK runs 100 ppm slow, so its phase against clk drifts through the run
  localparam realtime TCK_PERIOD = 20.002ns;

  // Sticky STATUS bits as the register map lists them
  localparam logic [31:0] STICKY_BITS = 32'h0000_3F78;
  localparam logic [31:0] LIVE_BITS = 32'h0000_0087;

  logic clk = 1'b0;
  logic rst_n;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;

  logic acc_valid;
  logic [TAP_STATUS_W-1:0] acc_status;

  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  logic [5:0] budget;
  march_alg_e alg;
  logic row_fast;
  logic [NUM_BG-1:0] bg_mask;
  logic [ARRAY_ID_W-1:0] range_first;
  logic [ARRAY_ID_W-1:0] range_last;
  march_elem_t [MAX_ELEMS-1:0] elems;
  logic [4:0] num_elems;
  logic cmd_run;
  logic cmd_fuse_prog;
  logic cmd_reload;
  logic cmd_lbist;

  // Status sources driven by the testbench
  logic src_busy = 1'b0;
  logic src_func_ready = 1'b0;
  logic src_poweron_done = 1'b0;
  logic src_fuse_busy = 1'b0;
  logic [31:0] src_poweron_cycles = '0;
  logic [7:0] src_fuse_used = '0;
  logic [7:0] src_fuse_bad = '0;
  logic [31:0] src_event = '0;

  res_rd_t res_rd;
  logic [RESULT_W-1:0] res_rdata;
  logic res_rvalid;
  img_req_t img_req;
  img_rsp_t img_rsp;
  reg_req_t lbist_req;
  reg_rsp_t lbist_rsp;

  int unsigned errors = 0;
  string first_error = "";

  // clk starts at a random phase
  initial begin
    #($urandom_range(2499, 0) * 1ps);
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // TAP bus-functional model
  cnm_tap_bfm #(
    .TCK_PERIOD (TCK_PERIOD)
  ) u_bfm (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo),
    .i_tdo_oe (tdo_oe)
  );

  // Design under test
  tb_access_dut u_dut (
    .tck                (tck),
    .trst_n             (trst_n),
    .tms                (tms),
    .tdi                (tdi),
    .tdo                (tdo),
    .tdo_oe             (tdo_oe),
    .clk                (clk),
    .rst_n              (rst_n),
    .budget             (budget),
    .alg                (alg),
    .row_fast           (row_fast),
    .bg_mask            (bg_mask),
    .range_first        (range_first),
    .range_last         (range_last),
    .elems              (elems),
    .num_elems          (num_elems),
    .cmd_run            (cmd_run),
    .cmd_fuse_prog      (cmd_fuse_prog),
    .cmd_reload         (cmd_reload),
    .cmd_lbist          (cmd_lbist),
    .src_busy           (src_busy),
    .src_func_ready     (src_func_ready),
    .src_poweron_done   (src_poweron_done),
    .src_fuse_busy      (src_fuse_busy),
    .src_poweron_cycles (src_poweron_cycles),
    .src_fuse_used      (src_fuse_used),
    .src_fuse_bad       (src_fuse_bad),
    .src_event          (src_event),
    .res_rd             (res_rd),
    .res_rdata          (res_rdata),
    .res_rvalid         (res_rvalid),
    .img_req            (img_req),
    .img_rsp            (img_rsp),
    .lbist_req          (lbist_req),
    .lbist_rsp          (lbist_rsp),
    .acc_valid          (acc_valid),
    .acc_status         (acc_status),
    .reg_req            (reg_req),
    .reg_rsp            (reg_rsp)
  );

  // Failures are counted and reported at the end, so the run always ends
  // with its PASS or FAIL line
  function automatic void check(input bit ok, input string msg);
    if (!ok) begin
      errors++;
      if (first_error == "") first_error = msg;
      $display("[%0t] ERROR: %s", $realtime, msg);
    end
  endfunction

  // Watchdog
  int unsigned cycle_count = 0;
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count == WATCHDOG_CYCLES) begin
      $display("FAIL access_path: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      $error("watchdog expired");
      $finish;
    end
  end

  // Read data at the TAP changes only on the TCK edge that completes an access
  logic [31:0] tap_rdata_seen;
  logic tap_complete_seen;
  bit tap_rdata_valid = 1'b0;

  always @(posedge tck) begin
    if (tap_rdata_valid && !tap_complete_seen) begin
      check(u_dut.u_tck_cdc.o_acc_rdata === tap_rdata_seen,
            $sformatf("TAP read data changed to %h with no access completing",
                      u_dut.u_tck_cdc.o_acc_rdata));
    end
    tap_rdata_seen    = u_dut.u_tck_cdc.o_acc_rdata;
    tap_complete_seen = u_dut.u_tck_cdc.complete;
    tap_rdata_valid   = !$isunknown(tap_complete_seen);
  end

  // Result file stand-in: data is a fixed function of the id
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

  int unsigned res_wait;
  logic res_busy;

  always @(posedge clk) begin
    res_rvalid <= 1'b0;
    if (!rst_n || !res_rd.valid) begin
      res_busy <= 1'b0;
    end else if (!res_busy && !res_rvalid) begin
      res_busy <= 1'b1;
      res_wait <= $urandom_range(4, 0);
    end else if (res_busy) begin
      if (res_wait == 0) begin
        res_rvalid <= 1'b1;
        res_rdata  <= result_of(res_rd.id);
        res_busy   <= 1'b0;
      end else begin
        res_wait <= res_wait - 1;
      end
    end
  end

  // Repair image stand-in: grant after a delay, data IMG_RD_LATENCY cycles later
  int unsigned img_gnt_delay_min = 0;
  int unsigned img_gnt_delay_max = 3;
  int unsigned img_wait;
  logic img_busy;
  logic img_gnt;
  logic [IMG_RD_LATENCY-1:0] img_pipe;
  logic [IMG_W-1:0] img_data_q [IMG_RD_LATENCY];

  always @(posedge clk) begin
    img_gnt  <= 1'b0;
    img_pipe <= {img_pipe[IMG_RD_LATENCY-2:0], img_gnt && img_req.valid};
    img_data_q[0] <= image_of(img_req.id);
    for (int i = 1; i < IMG_RD_LATENCY; i++) img_data_q[i] <= img_data_q[i-1];
    if (!rst_n || !img_req.valid || img_gnt) begin
      img_busy <= 1'b0;
    end else if (!img_busy) begin
      img_busy <= 1'b1;
      img_wait <= $urandom_range(img_gnt_delay_max, img_gnt_delay_min);
    end else if (img_wait == 0) begin
      img_gnt  <= 1'b1;
      img_busy    <= 1'b0;
    end else begin
      img_wait <= img_wait - 1;
    end
  end

  assign img_rsp = '{gnt: img_gnt, rvalid: img_pipe[IMG_RD_LATENCY-1],
                    rdata: img_data_q[IMG_RD_LATENCY-1]};

  // Register bus monitor
  int unsigned reset_epoch = 0;
  int unsigned issue_count = 0;
  int unsigned ack_count = 0;
  logic reg_valid_q = 1'b0;
  logic [REG_ADDR_W-1:0] issue_addr [$];
  logic [31:0] issue_data [$];
  logic issue_write [$];
  int unsigned issue_epoch [$];
  int unsigned run_pulses = 0;
  int unsigned fuse_prog_pulses = 0;
  int unsigned reload_pulses = 0;
  int unsigned lbist_pulses = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_valid_q <= 1'b0;
    end else begin
      reg_valid_q <= reg_req.valid && !reg_rsp.ack;
      if (reg_req.valid && !reg_valid_q) begin
        issue_count++;
        issue_addr.push_back(reg_req.addr);
        issue_data.push_back(reg_req.wdata);
        issue_write.push_back(reg_req.write);
        issue_epoch.push_back(reset_epoch);
      end
      if (reg_rsp.ack) ack_count++;
    end
    if (rst_n && cmd_run) run_pulses++;
    if (rst_n && cmd_fuse_prog) fuse_prog_pulses++;
    if (rst_n && cmd_reload) reload_pulses++;
    if (rst_n && cmd_lbist) lbist_pulses++;
  end

  // Stand-in for the logic BIST block, which the factory build forwards to:
  // nine words, and err for the offsets the block does not list
  localparam int unsigned LBIST_WORDS = 9;
  logic [31:0] lbist_mem [LBIST_WORDS];
  int unsigned lbist_wait = 0;
  int unsigned lbist_bad_addr = 0;

  initial begin
    foreach (lbist_mem[i]) lbist_mem[i] = 32'h0C00_0000 | i;
  end

  always @(posedge clk) begin
    lbist_rsp <= '0;
    if (!rst_n || !lbist_req.valid || lbist_rsp.ack) begin
      lbist_wait <= $urandom_range(4, 0);
    end else if (lbist_wait == 0) begin
      if (lbist_req.addr >= REG_ADDR_W'(1 << UNIT_REG_W)) lbist_bad_addr++;
      lbist_rsp.ack <= 1'b1;
      lbist_rsp.err <= lbist_req.addr >= REG_ADDR_W'(LBIST_WORDS);
      if (lbist_req.addr < REG_ADDR_W'(LBIST_WORDS)) begin
        lbist_rsp.rdata <= lbist_mem[lbist_req.addr];
        if (lbist_req.write) lbist_mem[lbist_req.addr] <= lbist_req.wdata;
      end
    end else begin
      lbist_wait <= lbist_wait - 1;
    end
  end

  // Accesses of one kind in a range of issue indices
  function automatic int unsigned issues_between(input int unsigned from, input int unsigned to,
                                                 input logic write, input logic [REG_ADDR_W-1:0] addr,
                                                 input logic [31:0] data, input int unsigned epoch);
    int unsigned count = 0;
    for (int unsigned i = from; i < to; i++) begin
      if (issue_write[i] == write && issue_addr[i] == addr && (!write || issue_data[i] == data) &&
          issue_epoch[i] == epoch) begin
        count++;
      end
    end
    return count;
  endfunction

  // Writes of one address and data since a given issue index
  function automatic int unsigned writes_since(input int unsigned from, input logic [REG_ADDR_W-1:0] addr,
                                               input logic [31:0] data, input int unsigned epoch,
                                               input bit any_epoch);
    int unsigned count = 0;
    for (int unsigned i = from; i < issue_addr.size(); i++) begin
      if (issue_write[i] && issue_addr[i] == addr && issue_data[i] == data &&
          (any_epoch || issue_epoch[i] == epoch)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Register map model
  logic [5:0] m_budget;
  logic [2:0] m_alg;
  logic m_row_fast;
  logic [4:0] m_num_elems;
  logic [4:0] m_run_elems;
  logic [12:0] m_bgsel;
  logic [7:0] m_first;
  logic [7:0] m_last;
  logic [7:0] m_sel;
  logic [31:0] m_elem [NUM_ELEM_REGS];
  logic [31:0] m_sticky;
  int unsigned m_run;
  int unsigned m_fuse_prog;
  int unsigned m_reload;
  int unsigned m_lbist;
  logic [31:0] m_lbist_mem [LBIST_WORDS];

  function automatic void model_reset();
    m_budget    = 6'd16;
    m_alg       = 3'd2;
    m_row_fast  = 1'b0;
    m_num_elems = 5'd0;
    m_run_elems = 5'd0;
    m_bgsel     = 13'd1;
    m_first     = 8'd0;
    m_last      = 8'd179;
    m_sel       = 8'd0;
    foreach (m_elem[i]) m_elem[i] = '0;
    m_sticky = '0;
  endfunction

  function automatic bit model_known(input logic [REG_ADDR_W-1:0] addr);
    return (addr <= 12'h00D) || (addr >= 12'h010 && addr <= 12'h01F) ||
           (addr >= REG_LBIST_BASE && addr < REG_LBIST_BASE + 12'(LBIST_WORDS));
  endfunction

  // The element table is locked while BUSY: such a write is refused with err
  function automatic bit model_refused(input bit write, input logic [REG_ADDR_W-1:0] addr);
    return !model_known(addr) || (write && addr >= 12'h010 && addr <= 12'h01F && src_busy);
  endfunction

  function automatic void model_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    case (addr)
      12'h001: begin
        if (data[0]) m_run++;
        // fuse programming is refused while an offline operation or programming
        // runs, and when the same write starts another command
        if (data[1]) begin
          if (!src_busy && !src_fuse_busy && !data[0] && !data[2] && !data[3]) m_fuse_prog++;
          else m_sticky[12] = 1'b1;
        end
        if (data[2]) m_reload++;
        if (data[3]) m_lbist++;
      end
      12'h002: m_sticky = m_sticky & ~data;
      12'h003: begin
        if (data[5:0] == 0) m_budget = 6'd1;
        else if (data[5:0] > 32) m_budget = 6'd32;
        else m_budget = data[5:0];
      end
      12'h004: begin
        m_alg       = data[2:0];
        m_row_fast  = data[3];
        m_num_elems = (data[8:4] > 16) ? 5'd16 : data[8:4];
        if (!src_busy) m_run_elems = m_num_elems;
      end
      12'h005: m_bgsel = data[12:0];
      12'h006: begin
        m_first = data[7:0];
        m_last  = data[15:8];
      end
      12'h009: m_sel = data[7:0];
      default: begin
        if (addr >= 12'h010 && addr <= 12'h01F && !src_busy) m_elem[addr-12'h010] = data;
        if (addr >= REG_LBIST_BASE && addr < REG_LBIST_BASE + 12'(LBIST_WORDS)) begin
          m_lbist_mem[addr-REG_LBIST_BASE] = data;
        end
      end
    endcase
  endfunction

  function automatic logic [31:0] model_read(input logic [REG_ADDR_W-1:0] addr);
    logic [IMG_W-1:0] image;
    image = image_of(m_sel);
    case (addr)
      12'h000: return 32'hC0A7_0100;
      12'h001: return '0;
      12'h002: return m_sticky | {24'd0, src_fuse_busy, 4'd0, src_poweron_done, src_func_ready, src_busy};
      12'h003: return {26'd0, m_budget};
      12'h004: return {23'd0, m_num_elems, m_row_fast, m_alg};
      12'h005: return {19'd0, m_bgsel};
      12'h006: return {16'd0, m_last, m_first};
      12'h007: return src_poweron_cycles;
      12'h008: return {16'd0, src_fuse_bad, src_fuse_used};
      12'h009: return {24'd0, m_sel};
      12'h00A: return (m_sel < NUM_ALL_ARRAYS) ? result_of(m_sel) : '0;
      12'h00B: return (m_sel < NUM_IMG_WORDS) ? image[31:0] : '0;
      12'h00C: return (m_sel < NUM_IMG_WORDS) ? image[63:32] : '0;
      12'h00D: return spare_map_of();
      default: begin
        if (addr >= REG_LBIST_BASE) return m_lbist_mem[addr-REG_LBIST_BASE];
        return m_elem[addr-12'h010];
      end
    endcase
  endfunction

  // Configuration outputs against the model
  task automatic check_outputs(input string where);
    if (!src_busy) m_run_elems = m_num_elems;
    check(budget == m_budget, $sformatf("%s: o_budget %0d, model %0d", where, budget, m_budget));
    check(alg == march_alg_e'(m_alg), $sformatf("%s: o_alg %0d, model %0d", where, alg, m_alg));
    check(row_fast == m_row_fast, $sformatf("%s: o_row_fast", where));
    check(num_elems == m_run_elems, $sformatf("%s: o_num_elems %0d, model %0d", where, num_elems, m_run_elems));
    check(bg_mask == m_bgsel, $sformatf("%s: o_bg_mask %h, model %h", where, bg_mask, m_bgsel));
    check(range_first == m_first && range_last == m_last, $sformatf("%s: o_range", where));
    for (int i = 0; i < NUM_ELEM_REGS; i++) begin
      check(elems[i] == m_elem[i], $sformatf("%s: o_elems[%0d] %h, model %h", where, i, elems[i], m_elem[i]));
    end
    check(run_pulses == m_run && fuse_prog_pulses == m_fuse_prog && reload_pulses == m_reload &&
          lbist_pulses == m_lbist,
          $sformatf("%s: command pulses %0d/%0d/%0d/%0d, model %0d/%0d/%0d/%0d", where, run_pulses,
                    fuse_prog_pulses, reload_pulses, lbist_pulses, m_run, m_fuse_prog, m_reload,
                    m_lbist));
    check(lbist_bad_addr == 0, $sformatf("%s: logic BIST block saw an offset past its block", where));
  endtask

  task automatic read_check(input logic [REG_ADDR_W-1:0] addr, input string where);
    logic [31:0] data;
    u_bfm.reg_read(addr, data);
    check(data == model_read(addr), $sformatf("%s: read 0x%03h = %h, model %h", where, addr, data,
                                              model_read(addr)));
  endtask

  task automatic read_all(input string where);
    for (int a = 0; a <= 12'h01F; a++) begin
      if (model_known(12'(a))) read_check(12'(a), where);
    end
    check_outputs(where);
  endtask

  task automatic write_model(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    u_bfm.reg_write(addr, data, model_refused(1'b1, addr));
    model_write(addr, data);
  endtask

  // Pulse status events for one clk cycle
  task automatic pulse_events(input logic [31:0] mask);
    @(negedge clk);
    src_event = mask;
    @(negedge clk);
    src_event = '0;
    m_sticky = m_sticky | (mask & STICKY_BITS);
  endtask

  task automatic randomize_sources();
    @(negedge clk);
    if (!src_busy) m_run_elems = m_num_elems;
    src_busy           = 1'($urandom);
    src_func_ready     = 1'($urandom);
    src_poweron_done   = 1'($urandom);
    src_fuse_busy      = 1'($urandom);
    src_poweron_cycles = $urandom;
    src_fuse_used      = 8'($urandom);
    src_fuse_bad       = 8'($urandom);
  endtask

  task automatic clk_reset_assert();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  task automatic clk_reset_release();
    @(negedge clk);
    rst_n = 1'b1;
    reset_epoch++;
    model_reset();
  endtask

  // Wait until the crossing has returned to idle, polling without issuing
  task automatic wait_crossing_idle(input string where);
    int unsigned limit = 0;
    while (acc_status[TAP_ST_BUSY] && limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    check(!acc_status[TAP_ST_BUSY], $sformatf("%s: crossing still busy", where));
  endtask

  // Poll a REGACC result with ID reads, returning the final status
  task automatic collect(output logic [TAP_STATUS_W-1:0] status, output logic [31:0] rdata,
                         input string where);
    int unsigned polls = 0;
    do begin
      u_bfm.idle(16);
      u_bfm.regacc_scan(1'b0, REG_ID, '0, status, rdata);
      polls++;
    end while (status[TAP_ST_BUSY] && polls < 100);
    check(!status[TAP_ST_BUSY], $sformatf("%s: access hung, status %03b", where, status));
    check(status[TAP_ST_DONE], $sformatf("%s: access not done, status %03b", where, status));
    u_bfm.idle(16);
  endtask

  // Power-up with TCK stopped: nothing may reach the register bus
  task automatic test_stopped_tck_powerup();
    u_bfm.tck_stop();
    rst_n = 1'b0;
    #1ns;
    u_bfm.trst_assert();
    repeat (40) @(posedge clk);
    clk_reset_release();
    repeat (400) @(posedge clk);
    check(issue_count == 0, $sformatf("stopped tck: %0d register accesses after rst_n", issue_count));
    check(run_pulses == 0 && fuse_prog_pulses == 0 && reload_pulses == 0, "stopped tck: command pulse");
    check(tdo_oe == 1'b0, "stopped tck: TDO enabled in reset");
    u_bfm.tck_start();
    repeat (3) @(posedge tck);
    @(negedge tck);
    u_bfm.trst_release();
    u_bfm.tap_reset();
    check(issue_count == 0, "stopped tck: register access after trst_n");
    read_all("reset values");
  endtask

  // Instruction register, IDCODE, BYPASS and REGACC lengths
  task automatic test_instructions();
    logic [IR_W-1:0] captured;
    logic [63:0] din;
    logic [63:0] dout;
    int unsigned length;

    u_bfm.tap_reset();
    din = {$urandom, $urandom};
    u_bfm.dr_scan(40, din, dout);
    check(dout[31:0] == TAP_IDCODE, $sformatf("IDCODE after reset %h", dout[31:0]));
    check(dout[39:32] == din[7:0], "IDCODE register is not 32 bits long");

    for (int code = 0; code < 16; code++) begin
      u_bfm.ir_scan(IR_W'(code), captured);
      check(captured == 4'b0001, $sformatf("IR capture %b", captured));
      din = {$urandom, $urandom};
      if (code == IR_IDCODE) begin
        length = 32;
      end else if (code == IR_REGACC) begin
        length = REGACC_DR_W;
        din[8+:REGACC_DR_W] = {4'b0000, REG_ID, 32'd0};
        wait_crossing_idle("REGACC length");
      end else begin
        length = 1;
      end
      u_bfm.dr_scan(length + 8, din, dout);
      check(dout[length+:8] == din[7:0], $sformatf("IR %h: data register is not %0d bits", code, length));
      if (code == IR_IDCODE) begin
        check(dout[31:0] == TAP_IDCODE, $sformatf("IDCODE %h", dout[31:0]));
      end else if (code != IR_REGACC) begin
        check(dout[0] == 1'b0, $sformatf("IR %h: bypass captured 1", code));
      end
      u_bfm.idle(16);
    end

    // TMS reset selects IDCODE again
    u_bfm.ir_scan(IR_BYPASS, captured);
    u_bfm.tap_reset();
    u_bfm.dr_scan(32, '0, dout);
    check(dout[31:0] == TAP_IDCODE, "IDCODE not selected by TMS reset");

    // Pause-DR and Pause-IR in the middle of a shift
    u_bfm.clock_tms(1'b1);
    u_bfm.clock_tms(1'b0);
    u_bfm.clock_tms(1'b0);
    begin
      logic bit_out;
      logic oe;
      logic [31:0] id_bits;
      for (int i = 0; i < 32; i++) begin
        u_bfm.clock((i == 11 || i == 31), 1'b0, bit_out, oe);
        id_bits[i] = bit_out;
        if (i == 11) begin
          u_bfm.clock_tms(1'b0);
          u_bfm.clock_tms(1'b0);
          u_bfm.clock_tms(1'b1);
          u_bfm.clock_tms(1'b0);
        end
      end
      u_bfm.clock_tms(1'b1);
      u_bfm.clock_tms(1'b0);
      check(id_bits == TAP_IDCODE, $sformatf("IDCODE through Pause-DR %h", id_bits));

      u_bfm.clock_tms(1'b1);
      u_bfm.clock_tms(1'b1);
      u_bfm.clock_tms(1'b0);
      u_bfm.clock_tms(1'b0);
      for (int i = 0; i < IR_W; i++) begin
        u_bfm.clock((i == 1 || i == IR_W - 1), IR_BYPASS[i], bit_out, oe);
        if (i == 1) begin
          u_bfm.clock_tms(1'b0);
          u_bfm.clock_tms(1'b1);
          u_bfm.clock_tms(1'b0);
        end
      end
      u_bfm.clock_tms(1'b1);
      u_bfm.clock_tms(1'b0);
      u_bfm.cur_ir = IR_BYPASS;
      din = 64'h1;
      u_bfm.dr_scan(2, din, dout);
      check(dout[1:0] == 2'b10, "BYPASS not selected through Pause-IR");
    end
  endtask

  // Every register through REGACC against the model
  task automatic test_registers();
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [REG_ADDR_W-1:0] rw_addrs [8] = '{12'h003, 12'h004, 12'h005, 12'h006, 12'h009,
                                            12'h010, 12'h017, 12'h01F};
    logic [31:0] budget_values [9] = '{0, 1, 31, 32, 33, 63, 64, 32'h0000_0150, 32'hFFFF_FFFF};
    logic [31:0] algo_values [4] = '{32'h0000_0100, 32'h0000_0110, 32'h0000_01F5, 32'hFFFF_FE0B};

    randomize_sources();
    read_all("sources");
    begin
      logic [31:0] data;
      u_bfm.reg_poll(REG_BUDGET, 32'h3F, 32'(m_budget), 3, data);
    end

    foreach (budget_values[i]) begin
      write_model(REG_BUDGET, budget_values[i]);
      read_check(REG_BUDGET, "budget clamp");
    end
    foreach (algo_values[i]) begin
      write_model(REG_ALGO, algo_values[i]);
      read_check(REG_ALGO, "algo clamp");
    end
    check_outputs("clamps");

    for (int i = 0; i < RANDOM_WRITES; i++) begin
      if ($urandom_range(3, 0) == 0) begin
        addr = 12'h010 + 12'($urandom_range(15, 0));
      end else begin
        addr = rw_addrs[$urandom_range(7, 0)];
      end
      data = $urandom;
      if (addr == REG_SEL) data[7:0] = 8'($urandom_range(NUM_IMG_WORDS + 3, 0));
      write_model(addr, data);
      read_check(addr, "random write");
      if (addr == REG_SEL) begin
        read_check(REG_RESULT, "result of SEL");
        read_check(REG_IMAGE_LO, "image low of SEL");
        read_check(REG_IMAGE_HI, "image high of SEL");
      end
    end
    check_outputs("random writes");

    // Read-only registers ignore writes
    write_model(REG_ID, $urandom);
    write_model(REG_POWERON, $urandom);
    write_model(REG_FUSE, $urandom);
    write_model(REG_RESULT, $urandom);
    write_model(REG_IMAGE_LO, $urandom);
    write_model(REG_IMAGE_HI, $urandom);

    // Commands
    for (int i = 0; i < 12; i++) begin
      write_model(REG_CTRL, (i < 4) ? (32'(1) << i) : $urandom);
      check_outputs($sformatf("command %0d", i));
    end

    // Fuse programming in the same write as a logic BIST session is refused
    write_model(REG_CTRL, 32'h0000_000A);
    read_check(REG_STATUS, "fuse programming with a session");
    write_model(REG_STATUS, 32'(1) << ST_CMD_ERR);
    check_outputs("fuse programming with a session");

    // The logic BIST block is passed on with its word offset in both builds
    for (int i = 0; i < 1 << UNIT_REG_W; i++) begin
      write_model(REG_LBIST_BASE + 12'(i), $urandom);
      u_bfm.reg_read(REG_LBIST_BASE + 12'(i), data, !model_known(REG_LBIST_BASE + 12'(i)));
      if (model_known(REG_LBIST_BASE + 12'(i))) begin
        check(data == model_read(REG_LBIST_BASE + 12'(i)),
              $sformatf("logic BIST offset %0d read %h, model %h", i, data,
                        model_read(REG_LBIST_BASE + 12'(i))));
      end
    end

    // Sticky status bits, set by events and cleared by writing 1
    for (int i = 0; i < 12; i++) begin
      randomize_sources();
      pulse_events($urandom & STICKY_BITS);
      read_check(REG_STATUS, "sticky set");
      write_model(REG_STATUS, $urandom);
      read_check(REG_STATUS, "sticky clear");
    end
    pulse_events(STICKY_BITS | LIVE_BITS);
    read_check(REG_STATUS, "all sticky");

    // An event in the cycle of a clearing write keeps its bit
    fork
      write_model(REG_STATUS, STICKY_BITS);
      begin
        @(negedge clk iff (reg_req.valid && reg_req.write && reg_req.addr == REG_STATUS));
        src_event = 32'(1) << ST_CMD_ERR;
        @(negedge clk);
        src_event = '0;
      end
    join
    m_sticky = 32'(1) << ST_CMD_ERR;
    read_check(REG_STATUS, "set wins over clear");

    // Unknown addresses report err and change nothing
    for (int i = 0; i < 12; i++) begin
      do addr = 12'($urandom); while (model_known(addr));
      if (i < 2) addr = 12'h00E + 12'(i);
      u_bfm.reg_write(addr, $urandom, 1'b1);
      u_bfm.reg_read(addr, data, 1'b1);
    end
    read_all("after unknown addresses");
  endtask

  // done, busy and err as the capture shows them
  task automatic test_status();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    int unsigned issues;
    logic [31:0] old_budget;

    wait_crossing_idle("status");

    // err for an unknown address
    u_bfm.regacc_scan(1'b0, 12'h0FF, '0, status, rdata);
    check(!status[TAP_ST_BUSY], "status: idle crossing shows busy");
    u_bfm.idle(16);
    u_bfm.regacc_scan(1'b0, REG_ID, '0, status, rdata);
    check(status == 3'b101, $sformatf("status: unknown address gives %03b, expected err and done", status));
    u_bfm.idle(16);
    u_bfm.regacc_scan(1'b0, REG_BUDGET, '0, status, rdata);
    check(status == 3'b001 && rdata == REG_ID_VALUE,
          $sformatf("status: ID read gives %03b %h", status, rdata));
    u_bfm.idle(16);

    // busy while an image read waits for its grant, and updates are ignored
    old_budget = model_read(REG_BUDGET);
    wait_crossing_idle("busy");
    img_gnt_delay_min = 2500;
    img_gnt_delay_max = 2500;
    issues = issue_count;
    u_bfm.regacc_scan(1'b0, REG_IMAGE_LO, '0, status, rdata);
    u_bfm.regacc_scan(1'b1, REG_BUDGET, 32'd5, status, rdata);
    check(status[TAP_ST_BUSY] && !status[TAP_ST_DONE], $sformatf("busy: capture shows %03b", status));
    u_bfm.regacc_scan(1'b1, REG_BUDGET, 32'd6, status, rdata);
    check(status[TAP_ST_BUSY], $sformatf("busy: second capture shows %03b", status));
    img_gnt_delay_min = 0;
    img_gnt_delay_max = 3;
    wait_crossing_idle("busy");

    // The update ignored in flight shows busy once more, after the access ended
    u_bfm.regacc_scan(1'b1, REG_BUDGET, 32'd7, status, rdata);
    check(status == 3'b010, $sformatf("busy: capture after an ignored update shows %03b", status));
    u_bfm.regacc_scan(1'b0, REG_ID, '0, status, rdata);
    check(status == 3'b001 && rdata == model_read(REG_IMAGE_LO),
          $sformatf("busy: result %03b %h, expected done %h", status, rdata, model_read(REG_IMAGE_LO)));
    u_bfm.idle(16);
    check(issue_count == issues + 2, $sformatf("busy: %0d accesses issued, expected 2", issue_count - issues));
    read_check(REG_BUDGET, "busy: ignored write");
    check(model_read(REG_BUDGET) == old_budget, "busy: model changed");
  endtask

  // rst_n alone at every point of an access
  task automatic test_clk_reset_mid_access();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    logic [31:0] value;
    logic [REG_ADDR_W-1:0] addr;
    int unsigned first_issue;
    int unsigned epoch;
    int unsigned delay;
    int unsigned length;
    int unsigned writes_before;
    int unsigned writes_after;

    for (int i = 0; i < RESET_SWEEPS; i++) begin
      wait_crossing_idle("clk reset");
      addr  = 12'h010 + 12'(i % 16);
      value = $urandom | 32'h1;
      delay = (i * 3) % 40;
      length = (i % 4 == 0) ? 1 : (i % 4 == 1) ? 3 : (i % 4 == 2) ? 12 : 100;
      first_issue = issue_count;
      epoch = reset_epoch;
      fork
        u_bfm.regacc_scan(1'b1, addr, value, status, rdata);
        begin
          @(posedge tck iff acc_valid);
          repeat (delay) @(posedge clk);
          clk_reset_assert();
          repeat (length) @(posedge clk);
          clk_reset_release();
        end
      join
      check(!status[TAP_ST_BUSY], "clk reset: write scan not taken");
      collect(status, rdata, $sformatf("clk reset %0d", i));
      writes_before = writes_since(first_issue, addr, value, epoch, 1'b0);
      writes_after  = writes_since(first_issue, addr, value, epoch + 1, 1'b0);
      check(writes_before + writes_after <= 1, $sformatf("clk reset %0d: write issued %0d times", i,
                                                         writes_before + writes_after));
      if (writes_after == 1) begin
        check(!status[TAP_ST_ERR], $sformatf("clk reset %0d: issued after reset but err", i));
        model_write(addr, value);
      end else if (writes_before == 0) begin
        check(status[TAP_ST_ERR], $sformatf("clk reset %0d: never issued but no err", i));
      end
      read_check(addr, $sformatf("clk reset %0d", i));
      read_check(REG_BUDGET, $sformatf("clk reset %0d", i));
    end
    read_all("after clk resets");
  endtask

  // Accesses while rst_n is low, and with the update near the end of the reset
  task automatic test_clk_reset_edges();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    logic [31:0] value;
    int unsigned issues;
    int unsigned first_issue;
    realtime accept_time;
    realtime release_time;

    // Refused during the reset, nothing issued then or after
    wait_crossing_idle("in reset");
    clk_reset_assert();
    repeat (10) @(posedge clk);
    issues = issue_count;
    u_bfm.reg_write(12'h015, 32'h1234_5678, 1'b1);
    u_bfm.reg_read(REG_ID, rdata, 1'b1);
    repeat (20) @(posedge clk);
    clk_reset_release();
    repeat (100) @(posedge clk);
    check(issue_count == issues, "in reset: access issued");
    read_check(12'h015, "in reset");

    // Update around the end of the reset. BUSY is held low because these
    // updates write the element table.
    @(negedge clk);
    src_busy = 1'b0;
    u_bfm.select_ir(IR_REGACC);
    for (int offset = 0; offset < 40; offset++) begin
      wait_crossing_idle("reset edge");
      value = $urandom;
      first_issue = issue_count;
      clk_reset_assert();
      fork
        u_bfm.regacc_scan(1'b1, 12'h01E, value, status, rdata);
        begin
          @(negedge tdo_oe);
          repeat (offset) @(posedge clk);
          clk_reset_release();
          release_time = $realtime;
        end
        begin
          @(posedge tck iff acc_valid);
          accept_time = $realtime;
        end
      join
      collect(status, rdata, $sformatf("reset edge %0d", offset));
      if (writes_since(first_issue, 12'h01E, value, 0, 1'b1) == 1) begin
        check(!status[TAP_ST_ERR], $sformatf("reset edge %0d: written but err", offset));
        model_write(12'h01E, value);
      end else begin
        check(writes_since(first_issue, 12'h01E, value, 0, 1'b1) == 0,
              $sformatf("reset edge %0d: written twice", offset));
        check(status[TAP_ST_ERR], $sformatf("reset edge %0d: not written, no err", offset));
      end
      // An update two cycles clear of the release must give the defined outcome
      if (accept_time > release_time + 2 * CLK_PERIOD) begin
        check(!status[TAP_ST_ERR], $sformatf("reset edge %0d: update after the reset refused", offset));
      end else if (accept_time < release_time - 2 * CLK_PERIOD) begin
        check(status[TAP_ST_ERR], $sformatf("reset edge %0d: update in reset carried out", offset));
      end
      read_check(12'h01E, $sformatf("reset edge %0d", offset));
    end
  endtask

  // trst_n alone at every point of an access, TCK running
  task automatic test_tap_reset_mid_access();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    logic [31:0] value;
    logic [REG_ADDR_W-1:0] addr;
    int unsigned first_issue;
    int unsigned delay;
    int unsigned writes;

    for (int i = 0; i < RESET_SWEEPS; i++) begin
      wait_crossing_idle("tap reset");
      addr  = 12'h010 + 12'((i + 5) % 16);
      value = $urandom;
      delay = (i * 2) % 30;
      first_issue = issue_count;
      fork
        u_bfm.regacc_scan(1'b1, addr, value, status, rdata);
        begin
          @(posedge tck iff acc_valid);
          repeat (delay) @(posedge clk);
          u_bfm.trst_assert();
          repeat ((i % 3 == 0) ? 1 : 30) @(posedge clk);
          u_bfm.trst_release();
        end
      join
      u_bfm.tap_reset();
      writes = writes_since(first_issue, addr, value, 0, 1'b1);
      check(writes <= 1, $sformatf("tap reset %0d: write issued %0d times", i, writes));
      if (writes == 1) model_write(addr, value);

      // Status after trst_n shows no access until the next one completes
      wait_crossing_idle("tap reset");
      u_bfm.regacc_scan(1'b0, REG_ID, '0, status, rdata);
      check(status == 3'b000, $sformatf("tap reset %0d: first capture %03b", i, status));
      collect(status, rdata, $sformatf("tap reset %0d", i));
      check(status == 3'b001 && rdata == REG_ID_VALUE, $sformatf("tap reset %0d: ID read", i));
      read_check(addr, $sformatf("tap reset %0d", i));
    end

    // First access right after trst_n ends
    u_bfm.trst_assert();
    repeat (5) @(posedge clk);
    u_bfm.trst_release();
    u_bfm.idle(1);
    write_model(12'h011, 32'hA5A5_0F0F);
    read_check(12'h011, "first after trst_n");
  endtask

  // Test-Logic-Reset by TMS alone clears the crossing's status like trst_n
  task automatic test_logic_reset();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;

    write_model(12'h014, 32'h3C3C_5AA5);
    wait_crossing_idle("logic reset");
    u_bfm.tap_reset();
    u_bfm.regacc_scan(1'b0, REG_ID, '0, status, rdata);
    check(status == 3'b000, $sformatf("logic reset: first capture %03b", status));
    collect(status, rdata, "logic reset");
    check(status == 3'b001 && rdata == REG_ID_VALUE, "logic reset: ID read");
    read_check(12'h014, "logic reset");
  endtask

  // TCK stopped with a request pending, then resets
  task automatic test_stopped_tck_pending();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    int unsigned issues;

    // Pending request cleared by trst_n alone without TCK
    wait_crossing_idle("stopped tck");
    clk_reset_assert();
    issues = issue_count;
    fork
      u_bfm.regacc_scan(1'b1, 12'h012, 32'hDEAD_BEEF, status, rdata);
      begin
        @(posedge tck iff acc_valid);
        @(posedge tck);
        #1ns;
        u_bfm.tck_stop();
      end
    join
    check(u_dut.u_tck_cdc.req_r == 1'b1, "stopped tck: no request pending");
    u_bfm.trst_assert();
    #1ns;
    check(u_dut.u_tck_cdc.req_r == 1'b0, "stopped tck: request not cleared by trst_n");
    repeat (20) @(posedge clk);
    clk_reset_release();
    repeat (200) @(posedge clk);
    check(issue_count == issues, "stopped tck: register write when rst_n ended");
    check(u_dut.u_tck_cdc.ack_r == 1'b0, "stopped tck: cleared request answered");
    u_bfm.tck_start();
    repeat (4) @(posedge tck);
    u_bfm.trst_release();
    u_bfm.tap_reset();
    read_check(12'h012, "stopped tck");

    // Pending request across a clk reset without trst_n is refused, never issued
    wait_crossing_idle("stopped tck 2");
    clk_reset_assert();
    issues = issue_count;
    fork
      u_bfm.regacc_scan(1'b1, 12'h013, 32'hFEED_F00D, status, rdata);
      begin
        @(posedge tck iff acc_valid);
        @(posedge tck);
        #1ns;
        u_bfm.tck_stop();
      end
    join
    repeat (20) @(posedge clk);
    clk_reset_release();
    repeat (200) @(posedge clk);
    check(issue_count == issues, "stopped tck 2: stale request issued");
    u_bfm.tck_start();
    collect(status, rdata, "stopped tck 2");
    check(status[TAP_ST_ERR], "stopped tck 2: stale request not refused");
    read_check(12'h013, "stopped tck 2");
  endtask

  // Random accesses, some of them hit by a reset of one domain
  task automatic test_random_traffic();
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] value;
    logic write;
    int unsigned kind;
    int unsigned first_issue;
    int unsigned last_issue;
    int unsigned epoch;
    int unsigned now_count;
    int unsigned old_count;
    logic [31:0] expected;
    string where;
    int unsigned tally_done = 0;
    int unsigned tally_refused = 0;
    int unsigned tally_lost = 0;
    int unsigned tally_tap_reset = 0;

    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      where = $sformatf("random %0d", i);
      wait_crossing_idle(where);
      kind = $urandom_range(9, 0);
      case ($urandom_range(9, 0))
        0: addr = REG_STATUS;
        1: addr = 12'($urandom_range(12, 0));
        2: do addr = 12'($urandom); while (model_known(addr));
        3: addr = REG_SEL;
        default: addr = 12'h010 + 12'($urandom_range(15, 0));
      endcase
      if (addr == REG_CTRL && kind >= 6) addr = REG_ID;
      write = 1'($urandom);
      value = $urandom;
      first_issue = issue_count;
      epoch = reset_epoch;

      fork
        u_bfm.regacc_scan(write, addr, value, status, rdata);
        begin
          if (kind >= 6) begin
            @(posedge tck iff acc_valid);
            repeat ($urandom_range(40, 0)) @(posedge clk);
            if (kind < 8) begin
              clk_reset_assert();
              repeat ($urandom_range(30, 1)) @(posedge clk);
              clk_reset_release();
            end else begin
              u_bfm.trst_assert();
              repeat ($urandom_range(30, 1)) @(posedge clk);
              u_bfm.trst_release();
            end
          end
        end
      join
      check(!status[TAP_ST_BUSY], $sformatf("%s: scan not taken", where));
      if (kind >= 8) u_bfm.tap_reset();
      u_bfm.idle(16);
      wait_crossing_idle(where);
      repeat (8) @(posedge clk);
      last_issue = issue_count;
      now_count = issues_between(first_issue, last_issue, write, addr, value, reset_epoch);
      old_count = (reset_epoch == epoch) ? 0 : issues_between(first_issue, last_issue, write, addr, value, epoch);
      check(now_count + old_count <= 1, $sformatf("%s: issued %0d times", where, now_count + old_count));
      expected = model_read(addr);
      if (now_count == 1 && write) model_write(addr, value);
      if (kind >= 8) tally_tap_reset++;
      else if (now_count == 1) tally_done++;
      else if (old_count == 1) tally_lost++;
      else tally_refused++;

      if (kind < 8) begin
        collect(status, rdata, where);
        if (now_count == 1) begin
          check(status[TAP_ST_ERR] == model_refused(write, addr),
                $sformatf("%s: err %0b for address 0x%03h", where, status[TAP_ST_ERR], addr));
          if (!write && model_known(addr)) begin
            check(rdata == expected, $sformatf("%s: read 0x%03h = %h, model %h", where, addr, rdata, expected));
          end
        end else if (old_count == 0) begin
          check(status[TAP_ST_ERR], $sformatf("%s: not issued but no err", where));
        end
      end
    end
    repeat (4) @(posedge clk);
    $display("random traffic: %0d carried out, %0d refused, %0d cleared by rst_n, %0d under trst_n",
             tally_done, tally_refused, tally_lost, tally_tap_reset);
    read_all("after random traffic");
  endtask

  initial begin
    model_reset();
    m_run = 0;
    m_fuse_prog = 0;
    m_reload = 0;
    m_lbist = 0;
    foreach (m_lbist_mem[i]) m_lbist_mem[i] = 32'h0C00_0000 | i;
    test_stopped_tck_powerup();
    test_instructions();
    test_registers();
    test_status();
    test_clk_reset_mid_access();
    test_clk_reset_edges();
    test_tap_reset_mid_access();
    test_logic_reset();
    test_stopped_tck_pending();
    test_random_traffic();
    read_all("end");

    check(u_bfm.error_count == 0, $sformatf("%0d errors in the TAP model", u_bfm.error_count));
    if (errors == 0) begin
      $display("PASS access_path");
    end else begin
      $display("FAIL access_path: %0d errors, first: %s", errors, first_error);
      $error("access_path failed");
    end
    $finish;
  end

endmodule
