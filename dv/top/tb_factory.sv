`timescale 1ns / 1ps
// Top-level tests of the factory build in one model, chosen by +TEST=<name>
`include "cc_poweron.svh"
module tb_factory;
  import cnm_pkg::*;
  import cnm_ref_pkg::*;
  import cnm_cache_bfm_pkg::*;

  cnm_factory_harness u_h ();

  // Port scoreboard
  // A request is judged in the cycle it is taken: a write updates the
  // reference memory, and a read records the expected word, which the read
  // data must show in the next cycle.
  typedef struct {
    bit pending;
    bit known;
    int id;
    int served_by;  // the array whose macros serve the read
    int row;
    logic [DAT_BITS-1:0] data;
  } expect_t;

  expect_t dat_expect[NUM_BANKS];
  expect_t tag_expect[NUM_BANKS][TAGS_PER_BANK];
  expect_t sf_expect[NUM_BANKS][SFS_PER_BANK];
  bit traffic_checked[NUM_ALL_ARRAYS];  // reads of arrays with an escaped fault are not judged
  bit port_checks = 1'b0;
  int unsigned reads_checked = 0;
  int unsigned reads_unknown = 0;
  int unsigned writes_taken = 0;
  int unsigned port_errors_sent = 0;
  int unsigned read_errors = 0;

  initial begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      dat_expect[b].pending = 0;
      for (int t = 0; t < TAGS_PER_BANK; t++) tag_expect[b][t].pending = 0;
      for (int s = 0; s < SFS_PER_BANK; s++) sf_expect[b][s].pending = 0;
    end
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) traffic_checked[id] = 1;
  end

  function automatic logic [DAT_BITS-1:0] width_cut(input int id, input logic [DAT_BITS-1:0] data);
    logic [DAT_BITS-1:0] mask;
    mask = '0;
    for (int j = 0; j < main_bits(id); j++) mask[j] = 1'b1;
    return data & mask;
  endfunction

  // The port name is formatted on a mismatch only, because this runs for
  // every slot of every bank in every cycle
  function automatic void judge(input expect_t e, input logic [DAT_BITS-1:0] got,
                                input string port, input int bank);
    if (!e.pending) return;
    if (!e.known || !traffic_checked[e.served_by] || escaped_row[e.served_by][e.row]) begin
      reads_unknown++;
      return;
    end
    reads_checked++;
    if (got !== width_cut(e.id, e.data)) begin
      read_errors++;
      if (read_errors <= 20)
        u_h.fail($sformatf("%s port %0d read of array %0d row %0d returned %h, expected %h", port,
                           bank, e.id, e.row, got, width_cut(e.id, e.data)));
      else u_h.errors++;
    end
  endfunction

  function automatic expect_t expect_read(input int id, input int row);
    expect_t e;
    e.pending = 1;
    e.id = id;
    e.served_by = serving_id(id);
    e.row = row;
    e.known = func_read(id, row, e.data);
    return e;
  endfunction

  always @(posedge u_h.clk) begin
    if (port_checks) begin
      // read data of the requests taken in the previous cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (u_h.rst_n) begin
          judge(dat_expect[b], u_h.dat_rdata[b], "data", b);
          for (int t = 0; t < TAGS_PER_BANK; t++)
            judge(tag_expect[b][t], DAT_BITS'(u_h.tag_rdata[b][t]), "tag", b);
          for (int s = 0; s < SFS_PER_BANK; s++)
            judge(sf_expect[b][s], DAT_BITS'(u_h.sf_rdata[b][s]), "sf", b);
        end
        dat_expect[b].pending = 0;
        for (int t = 0; t < TAGS_PER_BANK; t++) tag_expect[b][t].pending = 0;
        for (int s = 0; s < SFS_PER_BANK; s++) sf_expect[b][s].pending = 0;
      end

      // requests taken in this cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (u_h.dat_req[b].valid === 1'b1 && u_h.dat_ready[b] === 1'b1) begin
          if (u_h.dat_req[b].write) begin
            func_write(dat_id(b, u_h.dat_req[b].way), u_h.dat_req[b].addr, u_h.dat_req[b].wdata);
            writes_taken++;
          end else begin
            dat_expect[b] = expect_read(dat_id(b, u_h.dat_req[b].way), u_h.dat_req[b].addr);
          end
        end
        if (u_h.tag_req[b].valid === 1'b1 && u_h.tag_ready[b] === 1'b1) begin
          if ($countones(u_h.tag_req[b].wstrb) > 1) begin
            port_errors_sent++;
          end else if (u_h.tag_req[b].wstrb != '0) begin
            for (int t = 0; t < TAGS_PER_BANK; t++)
              if (u_h.tag_req[b].wstrb[t]) func_write(tag_id(b, t), u_h.tag_req[b].set, DAT_BITS'(u_h.tag_req[b].wdata));
            writes_taken++;
          end else begin
            for (int t = 0; t < TAGS_PER_BANK; t++)
              tag_expect[b][t] = expect_read(tag_id(b, t), u_h.tag_req[b].set);
          end
        end
        if (u_h.sf_req[b].valid === 1'b1 && u_h.sf_ready[b] === 1'b1) begin
          if ($countones(u_h.sf_req[b].wstrb) > 1) begin
            port_errors_sent++;
          end else if (u_h.sf_req[b].wstrb != '0) begin
            for (int s = 0; s < SFS_PER_BANK; s++)
              if (u_h.sf_req[b].wstrb[s]) func_write(sf_id(b, s), u_h.sf_req[b].set, DAT_BITS'(u_h.sf_req[b].wdata));
            writes_taken++;
          end else begin
            for (int s = 0; s < SFS_PER_BANK; s++)
              sf_expect[b][s] = expect_read(sf_id(b, s), u_h.sf_req[b].set);
          end
        end
      end
    end
  end

  // Power-on bookkeeping
  longint unsigned reset_release_cycle;
  longint unsigned ready_cycle;
  longint unsigned first_take_cycle;
  bit counting = 1'b0;

  always @(posedge u_h.clk) begin
    if (!u_h.rst_n) begin
      counting <= 1'b1;
      reset_release_cycle <= u_h.cycle + 1;
      ready_cycle <= 0;
      first_take_cycle <= 0;
    end else begin
      if (counting && u_h.func_ready === 1'b1) begin
        counting <= 1'b0;
        ready_cycle <= u_h.cycle;
      end
      if (first_take_cycle == 0 && ((u_h.dat_req[0].valid && u_h.dat_ready[0]) === 1'b1))
        first_take_cycle <= u_h.cycle;
    end
  end

`ifndef CNM_NETLIST
  // Macro pins
  bit pins_on = 1'b0;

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
    cnm_march_gen_pkg::word_t covered;
    cnm_march_gen_pkg::word_t data;
  } pin_op_t;

  pin_op_t pin_op[NUM_ARRAYS];
  pin_op_t spare_pin_op[NUM_SPARE_ARRAYS];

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

`define CNM_DAT_RAM(b, w) u_h.u_dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_dat[w].u_collar.u_ram.g_split
`define CNM_TAG_RAM(b, t) u_h.u_dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_tag[t].u_collar.u_ram.g_tag_macro.u_main
`define CNM_SF_RAM(b, s) u_h.u_dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_sf[s].u_collar.u_ram.g_sf_macro.u_main

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pins
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_dat
      always @(negedge u_h.clk) begin
        pin_op_t op;
        if (pins_on) begin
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
    end
    for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_tag
      always @(negedge u_h.clk) begin
        pin_op_t op;
        if (pins_on) begin
          op = '0;
          op = merge(op, `CNM_TAG_RAM(b, t).ce_in, `CNM_TAG_RAM(b, t).we_in,
                10'(`CNM_TAG_RAM(b, t).addr_in), 0, 0, 105, `CNM_TAG_RAM(b, t).wd_in);
          pin_op[TAG_ID_BASE+b*TAGS_PER_BANK+t] <= op;
        end
      end
    end
    for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_sf
      always @(negedge u_h.clk) begin
        pin_op_t op;
        if (pins_on) begin
          op = '0;
          op = merge(op, `CNM_SF_RAM(b, s).ce_in, `CNM_SF_RAM(b, s).we_in,
                10'(`CNM_SF_RAM(b, s).addr_in), 0, 0, 61, 128'(`CNM_SF_RAM(b, s).wd_in));
          pin_op[SF_ID_BASE+b*SFS_PER_BANK+s] <= op;
        end
      end
    end
  end

`undef CNM_DAT_RAM
`undef CNM_TAG_RAM
`undef CNM_SF_RAM

  // The spare arrays' macros report their pins through the fault package,
  // which finds them by their instance paths
  initial for (int id = NUM_ARRAYS; id < NUM_ALL_ARRAYS; id++) cnm_fault_pkg::pins_wanted[id] = 1'b1;

  // Ready of all 24 ports, sampled with the pins
  logic [3*NUM_BANKS-1:0] ready_pins;
  logic func_ready_pin;

  always @(negedge u_h.clk) begin
    if (pins_on) begin
      ready_pins <= {u_h.sf_ready, u_h.tag_ready, u_h.dat_ready};
      func_ready_pin <= u_h.func_ready;
    end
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
    cnm_march_gen_pkg::word_t data;
    cnm_march_gen_pkg::word_t covered;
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
  logic [515:0] init_rows[NUM_ALL_ARRAYS];
  int unsigned init_count[NUM_ALL_ARRAYS];

  // Run
  cnm_march_gen_pkg::exp_q_t exp_list[4];
  bit in_range[NUM_ALL_ARRAYS];
  int unsigned run_index[NUM_ALL_ARRAYS];
  longint unsigned last_cycle[NUM_ALL_ARRAYS];
  int unsigned read_count[NUM_ALL_ARRAYS];
  int unsigned write_count[NUM_ALL_ARRAYS];
  bit run_bad[NUM_ALL_ARRAYS];
  bit tested_since_reset[NUM_ALL_ARRAYS];
  int unsigned range_first;
  int unsigned outside_ops[4];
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
    outside_ops = '{0, 0, 0, 0};
    ready_seen_low = 1'b0;
    ready_seen_rise = 1'b0;
    ready_fall_cycle = 0;
    ready_rise_cycle = 0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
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
    cnm_march_gen_pkg::word_t mask;
    kind = cnm_march_gen_pkg::kind_of(id);
    mask = cnm_march_gen_pkg::width_mask(kind);
    if (!op.write) begin
      u_h.fail($sformatf("array %0d: read of row %0d in the initialization sweep", id, op.row));
    end else if (op.row >= cnm_march_gen_pkg::depth(kind)) begin
      u_h.fail($sformatf("array %0d: sweep write to row %0d beyond the array", id, op.row));
    end else begin
      if (init_rows[id][op.row]) u_h.fail($sformatf("array %0d: row %0d swept twice", id, op.row));
      if ((op.covered & mask) != mask) begin
        u_h.fail($sformatf("array %0d: sweep write of row %0d misses columns %h", id, op.row,
                       ~op.covered & mask));
      end
      if ((op.data & mask) != '0) begin
        u_h.fail($sformatf("array %0d: sweep writes %h to row %0d", id, op.data & mask, op.row));
      end
      init_rows[id][op.row] = 1'b1;
      init_count[id]++;
    end
  endfunction

  function automatic void run_op(input int unsigned id, input pin_op_t op);
    arr_type_e kind;
    cnm_march_gen_pkg::word_t mask;
    cnm_march_gen_pkg::exp_op_t expected;
    int gap;
    kind = cnm_march_gen_pkg::kind_of(id);
    mask = cnm_march_gen_pkg::width_mask(kind);
    if (op.write) write_count[id]++;
    else read_count[id]++;
    if (!in_range[id]) begin
      if (!run_bad[id]) begin
        u_h.fail($sformatf("array %0d outside RANGE: %s of row %0d with ready %h", id,
                       op.write ? "write" : "read", op.row, ready_pins));
      end
      run_bad[id] = 1'b1;
      outside_ops[kind]++;
      return;
    end
    if (run_index[id] >= exp_list[kind].size()) begin
      if (!run_bad[id]) begin
        u_h.fail($sformatf("array %0d: operation beyond the %0d expected (row %0d, write %0b)", id,
                       exp_list[kind].size(), op.row, op.write));
      end
      run_bad[id] = 1'b1;
      return;
    end
    expected = exp_list[kind][run_index[id]];
    if (!run_bad[id] && (op.write != expected.write || op.row != expected.row ||
                         (expected.write && ((op.data ^ expected.data) & mask) != '0) ||
                         (op.covered & mask) != mask)) begin
      u_h.fail($sformatf(
           "array %0d op %0d (bg %0d element %0d): pins %s row %0d data %h cover %h, expected %s row %0d data %h",
           id, run_index[id], expected.bg, expected.elem, op.write ? "write" : "read", op.row,
           op.data & mask, op.covered & mask, expected.write ? "write" : "read", expected.row,
           expected.data));
      run_bad[id] = 1'b1;
    end
    if (run_index[id] > 0 && !run_bad[id]) begin
      gap = int'(u_h.cycle - last_cycle[id] - 1);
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
        u_h.fail($sformatf("array %0d op %0d: %0d idle cycles inside element %0d", id, run_index[id],
                       gap, expected.elem));
        run_bad[id] = 1'b1;
      end
    end
    run_index[id]++;
    last_cycle[id] = u_h.cycle;
  endfunction

  always @(posedge u_h.clk) begin
    int unsigned active;
    int unsigned first_id;
    pin_op_t op;
    pin_op_t first_op;
    for (int unsigned p = 0; p < NUM_SPARE_ARRAYS; p++)
      spare_pin_op[p] = pin_op_t'(cnm_fault_pkg::take_pins(NUM_ARRAYS + p));
    if (mon_mode != MON_OFF && u_h.rst_n) begin
      active = 0;
      first_id = 0;
      first_op = '0;
      for (int unsigned id = 0; id < NUM_ALL_ARRAYS; id++) begin
        op = (id < NUM_ARRAYS) ? pin_op[id] : spare_pin_op[id-NUM_ARRAYS];
        if (!op.valid && !op.unknown) continue;
        if (op.unknown || op.mixed || op.two_rows) begin
          u_h.fail($sformatf("array %0d: macro pins disagree (unknown %0b, read and write %0b, two rows %0b)",
                         id, op.unknown, op.mixed, op.two_rows));
          continue;
        end
        if (active == 0) begin
          first_id = id;
          first_op = op;
        end else if (mon_mode != MON_FUNC) begin
          if (cnm_march_gen_pkg::kind_of(id) != cnm_march_gen_pkg::kind_of(first_id)) begin
            u_h.fail($sformatf("arrays %0d and %0d of different types active in one cycle", first_id,
                           id));
          end else if (op.write != first_op.write || op.row != first_op.row ||
                       (op.write && op.data != first_op.data)) begin
            u_h.fail($sformatf("arrays %0d and %0d run different operations in one cycle", first_id,
                           id));
          end
        end
        active++;
        case (mon_mode)
          MON_INIT: init_op(id, op);
          MON_RUN: run_op(id, op);
          default: obs_q.push_back('{u_h.cycle, id, op.write, op.row, op.data, op.covered});
        endcase
      end

      if (mon_mode != MON_FUNC) begin
        if (active > max_active) max_active = active;
        if (active > budget_limit) begin
          u_h.fail($sformatf("%0d arrays active in one cycle, budget %0d", active, budget_limit));
        end
        if (active != 0) begin
          if (op_cycles == 0) first_op_cycle = u_h.cycle;
          last_op_cycle = u_h.cycle;
          op_cycles++;
          if (ready_pins != '0) u_h.fail($sformatf("test operation with ready high (%h)", ready_pins));
        end
        // A session is a set of arrays, so a pause does not start a new one
        if (active != 0 && (active != prev_active || first_id != prev_first_id)) session_starts++;
        if (active != 0) begin
          prev_active = active;
          prev_first_id = first_id;
        end
      end

      // Ready of the factory build is all or nothing
      if (ready_pins != '0 && ready_pins != '1) u_h.fail($sformatf("ports disagree on ready: %h",
                                                               ready_pins));
      if (ready_pins != {3 * NUM_BANKS{func_ready_pin}}) begin
        u_h.fail($sformatf("ready %h with func_ready %0b", ready_pins, func_ready_pin));
      end
      if (mon_mode == MON_RUN) begin
        if (ready_pins == '0 && !ready_seen_low) begin
          ready_seen_low = 1'b1;
          ready_fall_cycle = u_h.cycle;
        end else if (ready_pins == '1 && ready_seen_low && !ready_seen_rise) begin
          ready_seen_rise = 1'b1;
          ready_rise_cycle = u_h.cycle;
        end else if (ready_pins == '0 && ready_seen_rise) begin
          u_h.fail("ready fell again after it returned");
        end
      end
    end
  end
`endif

  // Tests are static methods of one class per group, so that Verilator
  // builds each body once instead of inlining it at every call
`include "top_tests.svh"
`ifndef CNM_NETLIST
`include "march_tests.svh"
`include "fault_tests.svh"
`include "release_tests.svh"
`include "lbist_tests.svh"
`include "spare_tests.svh"
`include "screen_tests.svh"
`include "result_tests.svh"
`include "status_tests.svh"
`endif

  initial begin
    string name;
    bit custom_watchdog;
    if (!$value$plusargs("TEST=%s", name) && !$value$plusargs("name=%s", name))
      name = "top_main_short";
    u_h.test_name = name;
    custom_watchdog = $value$plusargs("WATCHDOG=%d", u_h.watchdog_limit);
    u_h.progress = $test$plusargs("PROGRESS");

`ifdef CNM_NETLIST
    // The macro pin checks and the fault models need the RTL hierarchy
    if (name.substr(0, 8) == "topmarch_" || name.substr(0, 12) == "vinfra_faults" ||
        name.substr(0, 7) == "release_")
      u_h.fail($sformatf("%s cannot run on a netlist", name));
    else top_tests::run(name);
`else
    if (name.substr(0, 8) == "topmarch_") begin
      if (!custom_watchdog) u_h.watchdog_limit = 400_000;
      march_tests::run_test(name);
    end else if (name.substr(0, 12) == "vinfra_faults") begin
      if (!custom_watchdog) u_h.watchdog_limit = 6_000_000;
      fault_tests::run_test();
    end else if (name == "release_fused_spare_retire") begin
      release_tests::release_fused_spare_retire();
    end else if (name.substr(0, 5) == "lbist_") begin
      lbist_tests::run(name);
    end else if (name.substr(0, 5) == "spare_") begin
      spare_tests::run(name);
    end else if (name == "screen_factory_algo4") begin
      screen_tests::test_algo4();
    end else if (name.substr(0, 6) == "result_") begin
      result_tests::run(name);
    end else if (name.substr(0, 6) == "status_") begin
      status_tests::run(name);
    end else begin
      top_tests::run(name);
    end
`endif
    u_h.finish_test();
  end

endmodule
