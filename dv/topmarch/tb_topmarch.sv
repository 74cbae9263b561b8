`timescale 1ns / 1ps
// March runs of the factory build checked at the macro pins, test chosen by +TEST=<name>
module tb_topmarch;
  import cnm_pkg::*;
  import cnm_march_gen_pkg::*;
  import cnm_cache_bfm_pkg::*;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned POWERON_TIMEOUT = 300_000;
  localparam longint unsigned DEFAULT_WATCHDOG = 400_000;
  localparam int unsigned MAX_MESSAGES = 30;
  localparam int unsigned INIT_BUDGET = 16;

  // Clocks, resets and straps
  logic clk;
  logic rst_n;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;
  logic bist_on_reset;
  logic func_ready;

  // Bank ports
  dat_req_t   [NUM_BANKS-1:0] dat_req;
  logic       [NUM_BANKS-1:0] dat_ready;
  dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
  tag_req_t   [NUM_BANKS-1:0] tag_req;
  logic       [NUM_BANKS-1:0] tag_ready;
  tag_rdata_t [NUM_BANKS-1:0] tag_rdata;
  sf_req_t    [NUM_BANKS-1:0] sf_req;
  logic       [NUM_BANKS-1:0] sf_ready;
  sf_rdata_t  [NUM_BANKS-1:0] sf_rdata;

  efuse_req_t efuse_req;
  efuse_rsp_t efuse_rsp;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  cnm_mbist_factory u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_tck          (tck),
    .i_trst_n       (trst_n),
    .i_tms          (tms),
    .i_tdi          (tdi),
    .o_tdo          (tdo),
    .o_tdo_oe       (tdo_oe),
    .i_bist_on_reset(bist_on_reset),
    .o_func_ready   (func_ready),
    .i_dat_req      (dat_req),
    .o_dat_ready    (dat_ready),
    .o_dat_rdata    (dat_rdata),
    .i_tag_req      (tag_req),
    .o_tag_ready    (tag_ready),
    .o_tag_rdata    (tag_rdata),
    .i_sf_req       (sf_req),
    .o_sf_ready     (sf_ready),
    .o_sf_rdata     (sf_rdata),
    .o_efuse        (efuse_req),
    .i_efuse        (efuse_rsp)
  );

  cnm_tap_bfm u_tap (
    .o_tck   (tck),
    .o_trst_n(trst_n),
    .o_tms   (tms),
    .o_tdi   (tdi),
    .i_tdo   (tdo),
    .i_tdo_oe(tdo_oe)
  );

  cnm_efuse_model u_efuse (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_req  (efuse_req),
    .o_rsp  (efuse_rsp)
  );

  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] write_busy;

  cnm_cache_bfm u_bfm (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .o_dat_req   (dat_req),
    .i_dat_ready (dat_ready),
    .i_dat_rdata (dat_rdata),
    .o_tag_req   (tag_req),
    .i_tag_ready (tag_ready),
    .i_tag_rdata (tag_rdata),
    .o_sf_req    (sf_req),
    .i_sf_ready  (sf_ready),
    .i_sf_rdata  (sf_rdata),
    .i_write_hold('0),
    .o_write_busy(write_busy)
  );

  // Test bookkeeping
  string test_name;
  int unsigned errors;
  int unsigned messages;
  longint unsigned cycle;
  longint unsigned watchdog_limit;

  function automatic void fail(input string msg);
    errors++;
    if (messages < MAX_MESSAGES) $error("%s: %s", test_name, msg);
    else if (messages == MAX_MESSAGES) $display("%s: further errors not shown", test_name);
    messages++;
  endfunction

  task automatic finish_test();
    errors += u_tap.error_count + u_bfm.violations;
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $error("FAIL %s: %0d errors", test_name, errors);
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $error("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // Macro pins
  // Each array's macros are sampled on the falling edge, where their inputs
  // hold what the next rising edge takes, and merged into one array-level
  // operation on one physical row.
  typedef struct packed {
    logic valid;
    logic write;
    logic unknown;  // an X on an enable or address
    logic mixed;  // read and write in one cycle
    logic two_rows;  // macros of one array on different rows
    logic [9:0] row;
    word_t covered;
    word_t data;
  } pin_op_t;

  pin_op_t pin_op[NUM_ARRAYS];

  // Returns the operation with one macro's pins merged in. It takes the
  // operation by value and returns it, because Verilator kept only the last
  // of several merges when it was an inout argument.
  function automatic pin_op_t merge(input pin_op_t op_in, input logic ce, input logic we,
                                    input logic [9:0] addr, input int unsigned row_base,
                                    input int unsigned col_base, input int unsigned cols,
                                    input logic [127:0] wd);
    pin_op_t op;
    int unsigned row;
    op = op_in;
    if (ce !== 1'b0) begin
      if (ce !== 1'b1 || $isunknown(we) || $isunknown(addr)) begin
        op.unknown = 1'b1;
      end else begin
        row = row_base + int'(addr);
        if (!op.valid) begin
          op.valid = 1'b1;
          op.write = we;
          op.row   = 10'(row);
        end else begin
          if (op.write != we) op.mixed = 1'b1;
          if (int'(op.row) != row) op.two_rows = 1'b1;
        end
        for (int unsigned c = 0; c < cols; c++) begin
          op.covered[col_base+c] = 1'b1;
          op.data[col_base+c]  = wd[c];
        end
      end
    end
    return op;
  endfunction

`define CNM_DAT_RAM(b, w) u_dut.u_core.g_bank[b].u_bank_port.g_dat[w].u_collar.u_ram.g_split
`define CNM_TAG_RAM(b, t) u_dut.u_core.g_bank[b].u_bank_port.g_tag[t].u_collar.u_ram.g_tag_macro.u_main
`define CNM_SF_RAM(b, s) u_dut.u_core.g_bank[b].u_bank_port.g_sf[s].u_collar.u_ram.g_sf_macro.u_main

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pins
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_dat
      always @(negedge clk) begin
        pin_op_t op;
        op = '0;
        op = merge(op, `CNM_DAT_RAM(b, w).u_main_lo.ce_in, `CNM_DAT_RAM(b, w).u_main_lo.we_in,
              10'(`CNM_DAT_RAM(b, w).u_main_lo.addr_in), 0, 0, 128,
              `CNM_DAT_RAM(b, w).u_main_lo.wd_in);
        op = merge(op, `CNM_DAT_RAM(b, w).u_main_hi.ce_in, `CNM_DAT_RAM(b, w).u_main_hi.we_in,
              10'(`CNM_DAT_RAM(b, w).u_main_hi.addr_in), 256, 0, 128,
              `CNM_DAT_RAM(b, w).u_main_hi.wd_in);
        op = merge(op, `CNM_DAT_RAM(b, w).u_main_top.ce_in, `CNM_DAT_RAM(b, w).u_main_top.we_in,
              10'(`CNM_DAT_RAM(b, w).u_main_top.addr_in), 0, 128, 1,
              128'(`CNM_DAT_RAM(b, w).u_main_top.wd_in));
        op = merge(op, `CNM_DAT_RAM(b, w).g_spare[0].u_spare.ce_in,
              `CNM_DAT_RAM(b, w).g_spare[0].u_spare.we_in,
              10'(`CNM_DAT_RAM(b, w).g_spare[0].u_spare.addr_in), 512, 0, 46,
              128'(`CNM_DAT_RAM(b, w).g_spare[0].u_spare.wd_in));
        op = merge(op, `CNM_DAT_RAM(b, w).g_spare[1].u_spare.ce_in,
              `CNM_DAT_RAM(b, w).g_spare[1].u_spare.we_in,
              10'(`CNM_DAT_RAM(b, w).g_spare[1].u_spare.addr_in), 512, 46, 46,
              128'(`CNM_DAT_RAM(b, w).g_spare[1].u_spare.wd_in));
        op = merge(op, `CNM_DAT_RAM(b, w).g_spare[2].u_spare.ce_in,
              `CNM_DAT_RAM(b, w).g_spare[2].u_spare.we_in,
              10'(`CNM_DAT_RAM(b, w).g_spare[2].u_spare.addr_in), 512, 92, 37,
              128'(`CNM_DAT_RAM(b, w).g_spare[2].u_spare.wd_in));
        pin_op[b*NUM_WAYS+w] <= op;
      end
    end
    for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_tag
      always @(negedge clk) begin
        pin_op_t op;
        op = '0;
        op = merge(op, `CNM_TAG_RAM(b, t).ce_in, `CNM_TAG_RAM(b, t).we_in,
              10'(`CNM_TAG_RAM(b, t).addr_in), 0, 0, 105, `CNM_TAG_RAM(b, t).wd_in);
        pin_op[TAG_ID_BASE+b*TAGS_PER_BANK+t] <= op;
      end
    end
    for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_sf
      always @(negedge clk) begin
        pin_op_t op;
        op = '0;
        op = merge(op, `CNM_SF_RAM(b, s).ce_in, `CNM_SF_RAM(b, s).we_in,
              10'(`CNM_SF_RAM(b, s).addr_in), 0, 0, 61, 128'(`CNM_SF_RAM(b, s).wd_in));
        pin_op[SF_ID_BASE+b*SFS_PER_BANK+s] <= op;
      end
    end
  end

`undef CNM_DAT_RAM
`undef CNM_TAG_RAM
`undef CNM_SF_RAM

  // Ready of all 24 ports, sampled with the pins
  logic [3*NUM_BANKS-1:0] ready_pins;
  logic func_ready_pin;

  always @(negedge clk) begin
    ready_pins <= {sf_ready, tag_ready, dat_ready};
    func_ready_pin <= func_ready;
  end

  // Pin checker
  typedef enum int {
    MON_OFF,
    MON_INIT,
    MON_RUN,
    MON_FUNC
  } mon_mode_e;

  typedef struct {
    longint unsigned cycle;
    int unsigned id;
    bit write;
    int unsigned row;
    word_t data;
    word_t covered;
  } obs_t;

  mon_mode_e mon_mode = MON_OFF;
  int unsigned budget_limit;

  // Per-cycle statistics
  int unsigned max_active;
  longint unsigned first_op_cycle;
  longint unsigned last_op_cycle;
  int unsigned op_cycles;
  int unsigned session_starts;
  int unsigned prev_active;
  int unsigned prev_first_id;

  // Initialization sweep
  logic [515:0] init_rows[NUM_ARRAYS];
  int unsigned init_count[NUM_ARRAYS];

  // Run
  exp_q_t exp_list[3];
  bit in_range[NUM_ARRAYS];
  int unsigned run_index[NUM_ARRAYS];
  longint unsigned last_cycle[NUM_ARRAYS];
  int unsigned read_count[NUM_ARRAYS];
  int unsigned write_count[NUM_ARRAYS];
  bit run_bad[NUM_ARRAYS];
  bit tested_since_reset[NUM_ARRAYS];
  int unsigned range_first;
  int unsigned outside_ops[3];
  int boundary_gap_min;
  int boundary_gap_max;
  int bg_gap_min;
  int bg_gap_max;
  int pause_gap[$];
  int pause_len[$];

  // Ready during a run
  bit ready_seen_low;
  bit ready_seen_rise;
  longint unsigned ready_fall_cycle;
  longint unsigned ready_rise_cycle;

  // Functional accesses
  obs_t obs_q[$];

  function automatic void reset_run_stats();
    max_active = 0;
    first_op_cycle = 0;
    last_op_cycle = 0;
    op_cycles = 0;
    session_starts = 0;
    prev_active = 0;
    prev_first_id = 0;
    boundary_gap_min = -1;
    boundary_gap_max = -1;
    bg_gap_min = -1;
    bg_gap_max = -1;
    pause_gap.delete();
    pause_len.delete();
    outside_ops = '{0, 0, 0};
    ready_seen_low = 1'b0;
    ready_seen_rise = 1'b0;
    ready_fall_cycle = 0;
    ready_rise_cycle = 0;
    for (int id = 0; id < NUM_ARRAYS; id++) begin
      run_index[id] = 0;
      last_cycle[id] = 0;
      read_count[id] = 0;
      write_count[id] = 0;
      run_bad[id] = 1'b0;
      init_rows[id] = '0;
      init_count[id] = 0;
    end
  endfunction

  function automatic void note_gap(inout int gap_min, inout int gap_max, input int gap);
    if (gap_min < 0 || gap < gap_min) gap_min = gap;
    if (gap_max < 0 || gap > gap_max) gap_max = gap;
  endfunction

  function automatic void init_op(input int unsigned id, input pin_op_t op);
    arr_type_e kind;
    word_t mask;
    kind = kind_of(id);
    mask = width_mask(kind);
    if (!op.write) begin
      fail($sformatf("array %0d: read of row %0d in the initialization sweep", id, op.row));
    end else if (op.row >= depth(kind)) begin
      fail($sformatf("array %0d: sweep write to row %0d beyond the array", id, op.row));
    end else begin
      if (init_rows[id][op.row]) fail($sformatf("array %0d: row %0d swept twice", id, op.row));
      if ((op.covered & mask) != mask) begin
        fail($sformatf("array %0d: sweep write of row %0d misses columns %h", id, op.row,
                       ~op.covered & mask));
      end
      if ((op.data & mask) != '0) begin
        fail($sformatf("array %0d: sweep writes %h to row %0d", id, op.data & mask, op.row));
      end
      init_rows[id][op.row] = 1'b1;
      init_count[id]++;
    end
  endfunction

  function automatic void run_op(input int unsigned id, input pin_op_t op);
    arr_type_e kind;
    word_t mask;
    exp_op_t expected;
    int gap;
    kind = kind_of(id);
    mask = width_mask(kind);
    if (op.write) write_count[id]++;
    else read_count[id]++;
    if (!in_range[id]) begin
      if (!run_bad[id]) begin
        fail($sformatf("array %0d outside RANGE: %s of row %0d with ready %h", id,
                       op.write ? "write" : "read", op.row, ready_pins));
      end
      run_bad[id] = 1'b1;
      outside_ops[kind]++;
      return;
    end
    if (run_index[id] >= exp_list[kind].size()) begin
      if (!run_bad[id]) begin
        fail($sformatf("array %0d: operation beyond the %0d expected (row %0d, write %0b)", id,
                       exp_list[kind].size(), op.row, op.write));
      end
      run_bad[id] = 1'b1;
      return;
    end
    expected = exp_list[kind][run_index[id]];
    if (!run_bad[id] && (op.write != expected.write || op.row != expected.row ||
                         (expected.write && ((op.data ^ expected.data) & mask) != '0) ||
                         (op.covered & mask) != mask)) begin
      fail($sformatf(
           "array %0d op %0d (bg %0d element %0d): pins %s row %0d data %h cover %h, expected %s row %0d data %h",
           id, run_index[id], expected.bg, expected.elem, op.write ? "write" : "read", op.row,
           op.data & mask, op.covered & mask, expected.write ? "write" : "read", expected.row,
           expected.data));
      run_bad[id] = 1'b1;
    end
    if (run_index[id] > 0 && !run_bad[id]) begin
      gap = int'(cycle - last_cycle[id] - 1);
      if (expected.bg_first) begin
        note_gap(bg_gap_min, bg_gap_max, gap);
      end else if (expected.elem_first) begin
        if (expected.pause_before == 0) begin
          note_gap(boundary_gap_min, boundary_gap_max, gap);
        end else if (id == range_first) begin
          pause_gap.push_back(gap);
          pause_len.push_back(int'(expected.pause_before));
        end
      end else if (gap != 0) begin
        fail($sformatf("array %0d op %0d: %0d idle cycles inside element %0d", id, run_index[id],
                       gap, expected.elem));
        run_bad[id] = 1'b1;
      end
    end
    run_index[id]++;
    last_cycle[id] = cycle;
  endfunction

  always @(posedge clk) begin
    int unsigned active;
    int unsigned first_id;
    pin_op_t op;
    pin_op_t first_op;
    if (mon_mode != MON_OFF && rst_n) begin
      active = 0;
      first_id = 0;
      first_op = '0;
      for (int unsigned id = 0; id < NUM_ARRAYS; id++) begin
        op = pin_op[id];
        if (!op.valid && !op.unknown) continue;
        if (op.unknown || op.mixed || op.two_rows) begin
          fail($sformatf("array %0d: macro pins disagree (unknown %0b, read and write %0b, two rows %0b)",
                         id, op.unknown, op.mixed, op.two_rows));
          continue;
        end
        if (active == 0) begin
          first_id = id;
          first_op = op;
        end else if (mon_mode != MON_FUNC) begin
          if (kind_of(id) != kind_of(first_id)) begin
            fail($sformatf("arrays %0d and %0d of different types active in one cycle", first_id,
                           id));
          end else if (op.write != first_op.write || op.row != first_op.row ||
                       (op.write && op.data != first_op.data)) begin
            fail($sformatf("arrays %0d and %0d run different operations in one cycle", first_id,
                           id));
          end
        end
        active++;
        case (mon_mode)
          MON_INIT: init_op(id, op);
          MON_RUN: run_op(id, op);
          default: obs_q.push_back('{cycle, id, op.write, op.row, op.data, op.covered});
        endcase
      end

      if (mon_mode != MON_FUNC) begin
        if (active > max_active) max_active = active;
        if (active > budget_limit) begin
          fail($sformatf("%0d arrays active in one cycle, budget %0d", active, budget_limit));
        end
        if (active != 0) begin
          if (op_cycles == 0) first_op_cycle = cycle;
          last_op_cycle = cycle;
          op_cycles++;
          if (ready_pins != '0) fail($sformatf("test operation with ready high (%h)", ready_pins));
        end
        // A session is a set of arrays, so a pause does not start a new one
        if (active != 0 && (active != prev_active || first_id != prev_first_id)) session_starts++;
        if (active != 0) begin
          prev_active = active;
          prev_first_id = first_id;
        end
      end

      // Ready of the factory build is all or nothing
      if (ready_pins != '0 && ready_pins != '1) fail($sformatf("ports disagree on ready: %h",
                                                               ready_pins));
      if (ready_pins != {3 * NUM_BANKS{func_ready_pin}}) begin
        fail($sformatf("ready %h with func_ready %0b", ready_pins, func_ready_pin));
      end
      if (mon_mode == MON_RUN) begin
        if (ready_pins == '0 && !ready_seen_low) begin
          ready_seen_low = 1'b1;
          ready_fall_cycle = cycle;
        end else if (ready_pins == '1 && ready_seen_low && !ready_seen_rise) begin
          ready_seen_rise = 1'b1;
          ready_rise_cycle = cycle;
        end else if (ready_pins == '0 && ready_seen_rise) begin
          fail("ready fell again after it returned");
        end
      end
    end
  end

  // Server processes
  // The TAP tasks, the run and the port accesses each run in a process of
  // their own, and callers post a request and wait for it. Verilator copies
  // every task into each caller, and inlined into the test sequence they
  // made one coroutine too large to compile in reasonable time.
  typedef enum int {
    TAP_READ,
    TAP_WRITE,
    TAP_SCAN,
    TAP_RESET
  } tap_op_e;

  tap_op_e tap_op;
  logic tap_write;
  logic [REG_ADDR_W-1:0] tap_addr;
  logic [31:0] tap_wdata;
  logic [31:0] tap_rdata;
  logic [TAP_STATUS_W-1:0] tap_status;
  int unsigned tap_req = 0;
  int unsigned tap_ack = 0;

  initial begin
    int unsigned tries;
    forever begin
      wait (tap_req != tap_ack);
      case (tap_op)
        TAP_READ: u_tap.reg_read(tap_addr, tap_rdata);
        TAP_WRITE: u_tap.reg_write(tap_addr, tap_wdata);
        TAP_SCAN: begin
          // repeated while its capture shows the previous access in flight
          tries = 0;
          do begin
            u_tap.regacc_scan(tap_write, tap_addr, tap_wdata, tap_status, tap_rdata);
            u_tap.idle(u_tap.IDLE_TCKS);
            tries++;
          end while (tap_status[TAP_ST_BUSY] && tries < 100);
          if (tap_status[TAP_ST_BUSY]) fail($sformatf("register access to 0x%03h never taken", tap_addr));
        end
        default: u_tap.tap_reset();
      endcase
      tap_ack = tap_req;
    end
  end

  task automatic tap_call(input tap_op_e op, input logic write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [31:0] wdata);
    tap_op = op;
    tap_write = write;
    tap_addr = addr;
    tap_wdata = wdata;
    tap_req++;
    wait (tap_ack == tap_req);
  endtask

  // Register access
  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    tap_call(TAP_READ, 1'b0, addr, '0);
    data = tap_rdata;
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    tap_call(TAP_WRITE, 1'b1, addr, data);
  endtask

  // Configuration registers are written only when they change
  logic [31:0] shadow[REG_ELEM0 + MAX_ELEMS];

  function automatic void reset_shadow();
    foreach (shadow[a]) shadow[a] = '0;
    shadow[REG_BUDGET] = 32'd16;
    shadow[REG_ALGO] = 32'd2;
    shadow[REG_BGSEL] = 32'd1;
    shadow[REG_RANGE] = 32'h0000_af00;
  endfunction

  task automatic write_config(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    if (shadow[addr] != data) reg_write(addr, data);
    shadow[addr] = data;
  endtask

  // One REGACC scan, repeated while its capture shows the previous access in
  // flight. Returns the status and read data of that previous access.
  task automatic scan_taken(input logic write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [TAP_STATUS_W-1:0] status,
                            output logic [31:0] rdata);
    tap_call(TAP_SCAN, write, addr, wdata);
    status = tap_status;
    rdata = tap_rdata;
  endtask

  // RESULT of a list of arrays with two scans each: the SEL write of the next
  // array captures the RESULT read of the one before
  task automatic read_results(input uint_q_t ids, output logic [31:0] results[$]);
    logic [TAP_STATUS_W-1:0] status;
    logic [31:0] rdata;
    results.delete();
    foreach (ids[i]) begin
      scan_taken(1'b1, REG_SEL, 32'(ids[i]), status, rdata);
      if (i > 0) begin
        if (!status[TAP_ST_DONE] || status[TAP_ST_ERR]) begin
          fail($sformatf("RESULT read of array %0d: status %03b", ids[i-1], status));
        end
        results.push_back(rdata);
      end
      scan_taken(1'b0, REG_RESULT, '0, status, rdata);
      if (!status[TAP_ST_DONE] || status[TAP_ST_ERR]) begin
        fail($sformatf("SEL write of array %0d: status %03b", ids[i], status));
      end
    end
    scan_taken(1'b0, REG_ID, '0, status, rdata);
    if (!status[TAP_ST_DONE] || status[TAP_ST_ERR]) begin
      fail($sformatf("RESULT read of the last array: status %03b", status));
    end
    results.push_back(rdata);
    shadow[REG_SEL] = 32'(ids[ids.size()-1]);
  endtask

  // Power-on without BIST
  // The initialization sweep is checked at the pins: every row of every array
  // written once with 0, at most the default budget at once.
  task automatic power_on();
    logic [31:0] status;
    logic [31:0] poweron;
    longint unsigned rise_cycle;
    longint unsigned release_cycle;
    arr_type_e kind;
    int unsigned missing;
    elem_q_t no_elems;

    mon_mode = MON_OFF;
    rst_n = 1'b0;
    bist_on_reset = 1'b0;

    // The model drives TRST high at time 0, so assert it after that
    @(posedge clk);
    u_tap.trst_assert();
    repeat (RESET_CYCLES) @(posedge clk);
    u_tap.trst_release();
    reset_run_stats();
    reset_shadow();
    foreach (tested_since_reset[id]) tested_since_reset[id] = 1'b0;
    budget_limit = INIT_BUDGET;

    @(negedge clk);
    mon_mode = MON_INIT;
    cnm_fault_pkg::activity_start();
    rst_n = 1'b1;
    @(posedge clk);
    release_cycle = cycle;
    while (!func_ready && cycle < release_cycle + POWERON_TIMEOUT) @(posedge clk);
    cnm_fault_pkg::activity_stop($realtime);
    if (!func_ready) begin
      fail($sformatf("func_ready still low %0d cycles after reset", POWERON_TIMEOUT));
      finish_test();
    end
    rise_cycle = cycle;
    check_session_order(0, NUM_ARRAYS - 1, INIT_BUDGET, ALG_INIT, 13'h1, no_elems, "power-on");
    @(negedge clk);
    mon_mode = MON_FUNC;

    missing = 0;
    for (int id = 0; id < NUM_ARRAYS; id++) begin
      kind = kind_of(id);
      if (init_count[id] != depth(kind)) begin
        missing++;
        fail($sformatf("array %0d: %0d of %0d rows swept at power-on", id, init_count[id],
                       depth(kind)));
      end
    end
    if (rise_cycle < last_op_cycle + CHAIN_LEN) begin
      fail($sformatf("func_ready %0d cycles after the last sweep write, faster than a chain load",
                     rise_cycle - last_op_cycle));
    end
    $display("power-on: sweep in %0d cycles, at most %0d arrays at once, func_ready after %0d cycles",
             last_op_cycle - first_op_cycle + 1, max_active, rise_cycle - release_cycle);

    tap_call(TAP_RESET, 1'b0, '0, '0);
    reg_read(REG_STATUS, status);
    if (!status[ST_FUNC_READY] || !status[ST_POWERON_DONE] || status[ST_BUSY]) begin
      fail($sformatf("STATUS after power-on %h", status));
    end
    reg_read(REG_POWERON, poweron);
    if (longint'(poweron) + 1 < rise_cycle - release_cycle ||
        longint'(poweron) > rise_cycle - release_cycle + 1) begin
      fail($sformatf("POWERON %0d, func_ready rose %0d cycles after reset", poweron,
                     rise_cycle - release_cycle));
    end
    if (obs_q.size() != 0) fail($sformatf("%0d macro operations after power-on", obs_q.size()));
    obs_q.delete();
  endtask

  // Sessions seen at the macros against the reference model's plan for a
  // run without failures
  function automatic void check_session_order(input int unsigned first, input int unsigned last,
                                              input int unsigned budget, input march_alg_e alg,
                                              input logic [12:0] bgsel, input elem_q_t elems,
                                              input string label);
    march_elem_t table_elems[MAX_ELEMS];
    string msg;
    foreach (table_elems[e]) table_elems[e] = (e < elems.size()) ? elems[e] : '0;
    cnm_ref_pkg::plan_run(first, last, budget, '0, '0);
    msg = cnm_ref_pkg::check_sessions(cnm_fault_pkg::activity, alg, bgsel, table_elems, elems.size());
    if (msg != "") fail($sformatf("%s: %s", label, msg));
    else $display("%s: %0d sessions in the planned order", label, cnm_ref_pkg::plan.size());
  endfunction

  // One on-demand run, checked at the pins against the generator
  typedef struct {
    march_alg_e alg;
    bit row_fast;
    elem_q_t table_elems;
    logic [12:0] bgsel;
    int unsigned first;
    int unsigned last;
    int unsigned budget;
  } run_cfg_t;

  function automatic run_cfg_t run_cfg(input march_alg_e alg, input int unsigned first,
                                       input int unsigned last);
    run_cfg_t cfg;
    cfg.alg = alg;
    cfg.row_fast = 1'b0;
    cfg.bgsel = 13'h1;
    cfg.first = first;
    cfg.last = last;
    cfg.budget = 16;
    return cfg;
  endfunction

  longint unsigned run_cycles;
  run_cfg_t run_arg;
  string run_label;
  int unsigned run_req = 0;
  int unsigned run_ack = 0;

  initial begin
    forever begin
      wait (run_req != run_ack);
      run_body(run_arg, run_label);
      run_ack = run_req;
    end
  end

  task automatic run(input run_cfg_t cfg, input string label);
    run_arg = cfg;
    run_label = label;
    run_req++;
    wait (run_ack == run_req);
  endtask

  task automatic run_body(input run_cfg_t cfg, input string label);
    logic [31:0] status;
    elem_q_t elems;
    int unsigned polls;
    int unsigned in_range_count;
    longint unsigned start_cycle;
    int unsigned base_gap;

    // Program
    write_config(REG_BUDGET, 32'(cfg.budget));
    write_config(REG_ALGO, {23'd0, 5'(cfg.table_elems.size()), cfg.row_fast, cfg.alg});
    write_config(REG_BGSEL, 32'(cfg.bgsel));
    write_config(REG_RANGE, {16'd0, 8'(cfg.last), 8'(cfg.first)});
    foreach (cfg.table_elems[e]) write_config(REG_ELEM0 + REG_ADDR_W'(e), cfg.table_elems[e]);
    reg_write(REG_STATUS, 32'h1 << ST_RUN_DONE);

    // Expected operations
    elems = (cfg.alg == ALG_TABLE) ? cfg.table_elems : rom_algorithm(cfg.alg);
    exp_list[ARR_DAT] = expected_ops(ARR_DAT, elems, cfg.row_fast, cfg.bgsel);
    exp_list[ARR_TAG] = expected_ops(ARR_TAG, elems, cfg.row_fast, cfg.bgsel);
    exp_list[ARR_SF] = expected_ops(ARR_SF, elems, cfg.row_fast, cfg.bgsel);
    in_range_count = 0;
    for (int id = 0; id < NUM_ARRAYS; id++) begin
      in_range[id] = (id >= cfg.first && id <= cfg.last);
      if (in_range[id]) begin
        in_range_count++;
        tested_since_reset[id] = 1'b1;
      end
    end
    range_first = cfg.first;
    if (obs_q.size() != 0) fail($sformatf("%s: %0d stray macro operations", label, obs_q.size()));
    obs_q.delete();

    // Start and wait
    @(negedge clk);
    reset_run_stats();
    budget_limit = cfg.budget;
    mon_mode = MON_RUN;
    start_cycle = cycle;
    cnm_fault_pkg::activity_start();
    reg_write(REG_CTRL, 32'h1 << CTRL_RUN);
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
      if (!status[ST_BUSY] && !status[ST_RUN_DONE]) begin
        fail($sformatf("%s: STATUS %h neither busy nor done", label, status));
      end
    end while (!status[ST_RUN_DONE] && polls < 2000);
    if (!status[ST_RUN_DONE]) begin
      fail($sformatf("%s: RUN_DONE not set after %0d polls", label, polls));
      finish_test();
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    cnm_fault_pkg::activity_stop($realtime);
    mon_mode = MON_FUNC;
    run_cycles = last_op_cycle - first_op_cycle + 1;
    check_session_order(cfg.first, cfg.last, cfg.budget, cfg.alg, cfg.bgsel, cfg.table_elems, label);

    // Every array of the range ran its list once
    for (int id = 0; id < NUM_ARRAYS; id++) begin
      if (in_range[id] && !run_bad[id] && run_index[id] != exp_list[kind_of(id)].size()) begin
        fail($sformatf("%s: array %0d ran %0d of %0d operations", label, id, run_index[id],
                       exp_list[kind_of(id)].size()));
      end
    end

    if (outside_ops[ARR_DAT] + outside_ops[ARR_TAG] + outside_ops[ARR_SF] != 0) begin
      fail($sformatf("%s: operations outside RANGE on data %0d, tag %0d, snoop-filter %0d arrays",
                     label, outside_ops[ARR_DAT], outside_ops[ARR_TAG], outside_ops[ARR_SF]));
    end

    // Gaps
    if (boundary_gap_min != boundary_gap_max) begin
      fail($sformatf("%s: element boundaries take %0d to %0d idle cycles", label,
                     boundary_gap_min, boundary_gap_max));
    end
    base_gap = (boundary_gap_min < 0) ? 0 : boundary_gap_min;
    foreach (pause_gap[i]) begin
      if (pause_gap[i] != pause_len[i] + int'(base_gap)) begin
        fail($sformatf("%s: pause of %0d cycles shows as %0d idle cycles (element boundary %0d)",
                       label, pause_len[i], pause_gap[i], base_gap));
      end
    end

    // Ready and status
    if (!ready_seen_low) fail($sformatf("%s: ready never went low", label));
    if (!ready_seen_rise) fail($sformatf("%s: ready did not return", label));
    if (ready_seen_rise && ready_rise_cycle <= last_op_cycle + CHAIN_LEN) begin
      fail($sformatf("%s: ready back %0d cycles after the last test operation, before a chain load could end",
                     label, ready_rise_cycle - last_op_cycle));
    end
    if (status[ST_BUSY] || !status[ST_FUNC_READY] || (status & 32'h1c70) != 0) begin
      fail($sformatf("%s: STATUS %h after the run", label, status));
    end
    if (ready_pins != '1) fail($sformatf("%s: ports not ready after RUN_DONE", label));

    $display("%s: %0d arrays, %0d test cycles, %0d sessions, at most %0d arrays at once",
             label, in_range_count, run_cycles, session_starts, max_active);
    $display("%s: idle cycles at element boundaries %0d, between backgrounds %0d..%0d, pauses %0d",
             label, base_gap, bg_gap_min, bg_gap_max, pause_gap.size());
    $display("%s: ready low from cycle +%0d to +%0d, last operation +%0d", label,
             ready_fall_cycle - start_cycle, ready_rise_cycle - start_cycle,
             last_op_cycle - start_cycle);
  endtask

  // Result entries: tested and clean after a run, clear where no run reached
  task automatic check_results(input uint_q_t ids, input string label);
    logic [31:0] results[$];
    read_results(ids, results);
    foreach (ids[i]) begin
      if (results[i] != 32'(tested_since_reset[ids[i]])) begin
        fail($sformatf("%s: RESULT of array %0d is %h, expected %h", label, ids[i], results[i],
                       32'(tested_since_reset[ids[i]])));
      end
    end
  endtask

  // No repair in the image of one array
  task automatic check_image(input int unsigned id, input string label);
    logic [31:0] image;
    write_config(REG_SEL, 32'(id));
    reg_read(REG_IMAGE_LO, image);
    if (image != 0) fail($sformatf("%s: IMAGE_LO of array %0d is %h", label, id, image));
    reg_read(REG_IMAGE_HI, image);
    if (image != 0) fail($sformatf("%s: IMAGE_HI of array %0d is %h", label, id, image));
  endtask

  function automatic uint_q_t id_span(input int unsigned first, input int unsigned last);
    uint_q_t ids;
    for (int unsigned id = first; id <= last; id++) ids.push_back(id);
    return ids;
  endfunction

  // Up to five array ids, ids of NUM_ARRAYS and above left out
  function automatic uint_q_t id_list(input int unsigned a, input int unsigned b = NUM_ARRAYS,
                                      input int unsigned c = NUM_ARRAYS,
                                      input int unsigned d = NUM_ARRAYS,
                                      input int unsigned e = NUM_ARRAYS);
    uint_q_t ids;
    if (a < NUM_ARRAYS) ids.push_back(a);
    if (b < NUM_ARRAYS) ids.push_back(b);
    if (c < NUM_ARRAYS) ids.push_back(c);
    if (d < NUM_ARRAYS) ids.push_back(d);
    if (e < NUM_ARRAYS) ids.push_back(e);
    return ids;
  endfunction

  // Operation counts of the ROM algorithms, two algorithms per test.
  // The range holds one data array, all tag arrays and one snoop-filter array.
  task automatic test_counts(input int unsigned first_alg);
    // Reads and writes per address of each algorithm, from its notation
    int unsigned reads[4] = '{2, 3, 5, 6};
    int unsigned writes[4] = '{3, 3, 5, 11};
    int unsigned length[4] = '{5, 6, 10, 17};
    run_cfg_t cfg;
    int unsigned n;
    for (int alg = first_alg; alg < first_alg + 2; alg++) begin
      cfg = run_cfg(march_alg_e'(alg), 127, 160);
      cfg.budget = 32;
      run(cfg, $sformatf("algorithm %0d", alg));
      for (int id = 0; id < NUM_ARRAYS; id++) begin
        n = (id >= 127 && id <= 160) ? depth(kind_of(id)) : 0;
        if (read_count[id] != reads[alg] * n || write_count[id] != writes[alg] * n ||
            read_count[id] + write_count[id] != length[alg] * n) begin
          fail($sformatf("algorithm %0d array %0d: %0d reads and %0d writes, expected %0d and %0d (%0dn, n = %0d)",
                         alg, id, read_count[id], write_count[id], reads[alg] * n,
                         writes[alg] * n, length[alg], n));
        end
      end
      $display("algorithm %0d: %0d operations on array 127, %0d on 128, %0d on 160", alg,
               read_count[127] + write_count[127], read_count[128] + write_count[128],
               read_count[160] + write_count[160]);
    end
    check_results(id_list(126, 127, 128, 159, 160), "counts");
    check_results(id_list(126, 161), "counts");
    check_image(127, "counts");
    check_image(160, "counts");
  endtask

  // Exact sequences. A programmed table with an either, a descending
  // and a six-operation element and two pause boundaries runs on two
  // backgrounds, and a short table runs every background code.
  function automatic elem_q_t feature_table();
    elem_q_t elems;
    elems.push_back(element(DIR_EITHER, "w0"));
    elems.push_back(pause(100));
    elems.push_back(element(DIR_DOWN, "r0 w1 r1 w0 r0 w1"));
    elems.push_back(pause(1));
    elems.push_back(pause(6));
    elems.push_back(element(DIR_EITHER, "r1 w0"));
    elems.push_back(element(DIR_UP, "r0"));
    return elems;
  endfunction

  function automatic elem_q_t background_table();
    elem_q_t elems;
    elems.push_back(element(DIR_EITHER, "w1"));
    elems.push_back(element(DIR_DOWN, "r1"));
    return elems;
  endfunction

  task automatic test_sequence(input bit row_fast, input bit all_backgrounds);
    run_cfg_t cfg;
    int unsigned first;
    int unsigned last;

    // Column-fast: one data array, every tag array and one snoop-filter array.
    // Row-fast: two data arrays and a tag array.
    first = row_fast ? 126 : 127;
    last = row_fast ? 128 : 160;
    cfg = run_cfg(ALG_TABLE, first, last);
    cfg.row_fast = row_fast;
    cfg.budget = 32;
    if (!all_backgrounds) begin
      cfg.table_elems = feature_table();
      cfg.bgsel = row_fast ? 13'h0005 : 13'h0003;
      run(cfg, row_fast ? "feature table row-fast" : "feature table column-fast");
      if (pause_gap.size() != 2 * $countones(cfg.bgsel)) begin
        fail($sformatf("%0d pause boundaries measured", pause_gap.size()));
      end
    end else begin
      cfg.table_elems = background_table();
      cfg.bgsel = 13'h1fff;
      run(cfg, row_fast ? "all backgrounds row-fast" : "all backgrounds column-fast");
    end
    check_results(id_list(first - 1, first, 128, last, last + 1), "sequence");
    check_image(first, "sequence");

    // A ROM algorithm in row-fast order
    if (row_fast && all_backgrounds) begin
      cfg = run_cfg(ALG_MARCH_CM, 0, 0);
      cfg.row_fast = 1'b1;
      cfg.bgsel = 13'h0004;
      run(cfg, "March C- row-fast");
      check_results(id_list(0, 1), "sequence");
    end
  endtask

  // Session budget, with ranges that cross from data to tag arrays
  task automatic test_budget(input int unsigned budget);
    run_cfg_t cfg;
    logic [31:0] data;
    int unsigned first;
    int unsigned last;

    // Register clamps
    reg_write(REG_BUDGET, 32'd0);
    reg_read(REG_BUDGET, data);
    if (data != 1) fail($sformatf("BUDGET 0 reads %0d", data));
    reg_write(REG_BUDGET, 32'd40);
    reg_read(REG_BUDGET, data);
    if (data != 32) fail($sformatf("BUDGET 40 reads %0d", data));
    shadow[REG_BUDGET] = 32'd32;
    reg_write(REG_BUDGET, 32'(budget));
    reg_read(REG_BUDGET, data);
    if (data != 32'(budget)) fail($sformatf("BUDGET %0d reads %0d", budget, data));
    shadow[REG_BUDGET] = 32'(budget);

    case (budget)
      1: begin
        first = 126;
        last = 133;
      end
      16: begin
        first = 108;
        last = 145;
      end
      default: begin
        first = 92;
        last = 129;
      end
    endcase
    cfg = run_cfg(ALG_MATS_PLUS, first, last);
    cfg.budget = budget;
    run(cfg, $sformatf("budget %0d", budget));
    if (max_active != budget) begin
      $display("budget %0d: sessions reached %0d arrays at most", budget, max_active);
    end
    check_results(id_span(first - 1, last + 1), "budget");
  endtask

  // Ports around a run
  typedef struct {
    arr_type_e kind;
    int unsigned bank;
    int unsigned slot;
    int unsigned row;
    logic [DAT_BITS-1:0] data;
  } word_ref_t;

  function automatic int unsigned array_id(input arr_type_e kind, input int unsigned bank,
                                           input int unsigned slot);
    case (kind)
      ARR_DAT: return bank * NUM_WAYS + slot;
      ARR_TAG: return TAG_ID_BASE + bank * TAGS_PER_BANK + slot;
      default: return SF_ID_BASE + bank * SFS_PER_BANK + slot;
    endcase
  endfunction

  function automatic logic [DAT_BITS-1:0] random_word(input arr_type_e kind);
    logic [DAT_BITS-1:0] word;
    word = {$urandom, $urandom, $urandom, $urandom};
    return word & DAT_BITS'(width_mask(kind) >> 1);
  endfunction

  // One request through the cache controller model, in a process of its own
  word_ref_t port_word;
  bit port_write;
  logic [DAT_BITS-1:0] port_rdata;
  int unsigned port_req = 0;
  int unsigned port_ack = 0;

  initial begin
    txn_t request;
    txn_t result;
    forever begin
      wait (port_req != port_ack);
      case (port_word.kind)
        ARR_DAT: request = u_bfm.new_txn(PORT_DAT, port_word.bank, port_write, port_word.slot,
                                         port_word.row, port_word.data);
        ARR_TAG: request = u_bfm.new_txn(PORT_TAG, port_word.bank, port_write, port_word.slot,
                                         port_word.row, port_word.data);
        default: request = u_bfm.new_txn(PORT_SF, port_word.bank, port_write, port_word.slot,
                                         port_word.row, port_word.data);
      endcase
      u_bfm.run(request, result);
      port_rdata = (port_word.kind == ARR_DAT) ? result.rdata[0] : result.rdata[port_word.slot];
      check_access_pins(port_word, port_write);
      port_ack = port_req;
    end
  end

  task automatic port_access(input word_ref_t ref_word, input bit write,
                             output logic [DAT_BITS-1:0] rdata);
    port_word = ref_word;
    port_write = write;
    port_req++;
    wait (port_ack == port_req);
    rdata = port_rdata;
  endtask

  // Pins of one functional access: a write is one full-width write of the
  // array with the spare I/O 0, a read touches no other row and writes nothing
  task automatic check_access_pins(input word_ref_t ref_word, input bit write);
    int unsigned id;
    word_t mask;
    bit found;
    repeat (3) @(posedge clk);
    id = array_id(ref_word.kind, ref_word.bank, ref_word.slot);
    mask = width_mask(ref_word.kind);
    found = 1'b0;
    foreach (obs_q[i]) begin
      if (write) begin
        if (obs_q[i].id != id || !obs_q[i].write || obs_q[i].row != ref_word.row ||
            (obs_q[i].covered & mask) != mask ||
            (obs_q[i].data & mask) != (word_t'(ref_word.data) & mask)) begin
          fail($sformatf("write of array %0d row %0d data %h: pins show array %0d %s row %0d data %h cover %h",
                         id, ref_word.row, ref_word.data, obs_q[i].id,
                         obs_q[i].write ? "write" : "read", obs_q[i].row,
                         obs_q[i].data & mask, obs_q[i].covered & mask));
        end
        found = 1'b1;
      end else begin
        if (obs_q[i].write) fail($sformatf("read of array %0d wrote array %0d", id, obs_q[i].id));
        if (obs_q[i].id == id && obs_q[i].row == ref_word.row) found = 1'b1;
      end
    end
    if (!found || (write && obs_q.size() != 1)) begin
      fail($sformatf("%s of array %0d row %0d: %0d operations at the pins", write ? "write" :
                     "read", id, ref_word.row, obs_q.size()));
    end
    obs_q.delete();
  endtask

  task automatic write_and_check(inout word_ref_t words[$]);
    logic [DAT_BITS-1:0] rdata;
    foreach (words[i]) begin
      words[i].data = random_word(words[i].kind);
      port_access(words[i], 1'b1, rdata);
    end
    foreach (words[i]) begin
      port_access(words[i], 1'b0, rdata);
      if ((rdata ^ words[i].data) & DAT_BITS'(width_mask(words[i].kind) >> 1)) begin
        fail($sformatf("array %0d row %0d reads %h, written %h",
                       array_id(words[i].kind, words[i].bank, words[i].slot), words[i].row,
                       rdata, words[i].data));
      end
    end
  endtask

  task automatic test_ports();
    word_ref_t words[$];
    run_cfg_t cfg;
    logic [31:0] status;

    // Words in tested and untested arrays, spare-adjacent rows included
    words.push_back('{ARR_DAT, 0, 0, 0, '0});
    words.push_back('{ARR_DAT, 0, 1, 511, '0});
    words.push_back('{ARR_DAT, 0, 5, 300, '0});
    words.push_back('{ARR_DAT, 3, 15, 17, '0});
    words.push_back('{ARR_TAG, 0, 0, 127, '0});
    words.push_back('{ARR_TAG, 0, 3, 5, '0});
    words.push_back('{ARR_TAG, 7, 2, 64, '0});
    words.push_back('{ARR_SF, 0, 0, 0, '0});
    words.push_back('{ARR_SF, 0, 1, 127, '0});
    words.push_back('{ARR_SF, 5, 1, 33, '0});

    write_and_check(words);

    // Requests on every port while not ready must have no effect
    u_bfm.ghost_start('1);
    cfg = run_cfg(ALG_MARCH_X, 0, 2);
    cfg.budget = 2;
    run(cfg, "March X with pestering");
    u_bfm.ghost_stop();
    $display("ports: %0d requests offered while not ready", u_bfm.ghost_offers);
    if (u_bfm.ghost_offers == 0) fail("no request was offered during the run");
    reg_read(REG_STATUS, status);
    if (status[ST_PORT_ERR]) fail("PORT_ERR set by requests that were never taken");

    // Second run over tag and snoop-filter arrays, then the words again
    cfg = run_cfg(ALG_MATS_PLUS, 128, 161);
    cfg.budget = 32;
    run(cfg, "MATS+ tag and snoop filter");
    write_and_check(words);
    check_results(id_list(0, 2, 128, 161), "ports");
    check_results(id_list(3, 162), "ports");
  endtask

  initial begin
    int unsigned budget;
    errors = 0;
    messages = 0;
    cycle = 0;
    rst_n = 1'b0;
    bist_on_reset = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "topmarch_counts_a";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = DEFAULT_WATCHDOG;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 16;

    power_on();
    case (test_name)
      "topmarch_counts_a": test_counts(0);
      "topmarch_counts_b": test_counts(2);
      "topmarch_seq_colfast": test_sequence(1'b0, 1'b0);
      "topmarch_seq_rowfast": test_sequence(1'b1, 1'b0);
      "topmarch_bg_colfast": test_sequence(1'b0, 1'b1);
      "topmarch_bg_rowfast": test_sequence(1'b1, 1'b1);
      "topmarch_budget1", "topmarch_budget16", "topmarch_budget32": test_budget(budget);
      "topmarch_ports": test_ports();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d cycles", test_name, cycle);
    finish_test();
  end

endmodule
