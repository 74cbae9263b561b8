`timescale 1ns / 1ps
`ifndef CNM_NETLIST
`include "cc_poweron.svh"
`endif
// Field build with its models, monitors and port scoreboard, for the field testbenches
module cnm_field_harness
  import cnm_pkg::*;
  import cnm_ref_pkg::*;
  import cnm_cache_bfm_pkg::*;
#(
    parameter longint unsigned DEFAULT_WATCHDOG = 20_000_000
) ();

  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned POWERON_TIMEOUT = 600_000;

  // Clocks, resets and straps
  logic                                     clk;
  logic                                     rst_n;
  logic                                     tck;
  logic                                     trst_n;
  logic                                     tms;
  logic                                     tdi;
  logic                                     tdo;
  logic                                     tdo_oe;
  logic                                     bist_on_reset;
  logic                                     lbist_on_reset;
  logic                                     func_ready;

  // Bank ports, with the requests and ready of the cache BFM on their own
  // nets, because the controller model shares bank 0's data and tag ports
  dat_req_t   [NUM_BANKS-1:0]               bfm_dat_req;
  logic       [NUM_BANKS-1:0]               bfm_dat_ready;
  tag_req_t   [NUM_BANKS-1:0]               bfm_tag_req;
  logic       [NUM_BANKS-1:0]               bfm_tag_ready;
  dat_req_t   [NUM_BANKS-1:0]               dat_req;
  logic       [NUM_BANKS-1:0]               dat_ready;
  dat_rdata_t [NUM_BANKS-1:0]               dat_rdata;
  tag_req_t   [NUM_BANKS-1:0]               tag_req;
  logic       [NUM_BANKS-1:0]               tag_ready;
  tag_rdata_t [NUM_BANKS-1:0]               tag_rdata;
  sf_req_t    [NUM_BANKS-1:0]               sf_req;
  logic       [NUM_BANKS-1:0]               sf_ready;
  sf_rdata_t  [NUM_BANKS-1:0]               sf_rdata;
  logic       [NUM_BANKS-1:0][NUM_WAYS-1:0] write_hold;
  logic       [NUM_BANKS-1:0][NUM_WAYS-1:0] write_busy;

  efuse_req_t                               efuse_req;
  efuse_rsp_t                               efuse_rsp;

  // Field ports
  apb_req_t                                 apb_req;
  apb_rsp_t                                 apb_rsp;
  logic                                     irq;
  lock_req_t  [NUM_BANKS-1:0]               lock_req;
  logic       [NUM_BANKS-1:0]               lock_gnt;
  coh_evt_t   [NUM_BANKS-1:0]               coh_evt;

  // Supply handshakes
  logic                                     ret_req;
  logic       [RET_LEVEL_W-1:0]             ret_level;
  logic                                     ret_ack;
  logic                                     pm_hold_req;
  logic                                     pm_hold_ack;

  // Grants a test raises on its own, without a request
  logic       [NUM_BANKS-1:0]               lock_gnt_extra = '0;
  logic       [NUM_BANKS-1:0]               lock_gnt_dut;

  // Logic BIST ports of the cache controller
  logic                                     cc_test_mode;
  logic                                     cc_clk_en;
  logic                                     cc_scan_en;
  logic                                     cc_tp_en;
  logic       [NUM_SCAN_PATHS-1:0]          cc_scan_in;
  logic       [NUM_SCAN_PATHS-1:0]          cc_scan_out;
  logic                                     cc_rst;

  assign lock_gnt_dut = lock_gnt | lock_gnt_extra;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  initial begin
    rst_n = 1'b0;
    bist_on_reset = 1'b1;
    lbist_on_reset = 1'b0;
  end

  // The power-on settings of the logic BIST are those of the controller
  // model. A synthesized netlist keeps the defaults of the top module.
`ifndef CNM_NETLIST
  cnm_mbist_field #(
      .LBIST_SEED    (`CNM_CC_LBIST_SEED),
      .LBIST_PATTERNS(`CNM_CC_LBIST_PATTERNS),
      .LBIST_SHIFT   (`CNM_CC_LBIST_SHIFT),
      .LBIST_DIV     (`CNM_CC_LBIST_DIV),
      .LBIST_DEAD    (`CNM_CC_LBIST_DEAD),
      .LBIST_CAPTURES(`CNM_CC_LBIST_CAPTURES),
      .LBIST_RST_LEN (`CNM_CC_LBIST_RST_LEN),
      .LBIST_TP_EN   (`CNM_CC_LBIST_TP_EN),
      .LBIST_REPEAT  (`CNM_CC_LBIST_REPEAT),
      .LBIST_MASK    (`CNM_CC_LBIST_MASK),
      .LBIST_EXPECT  (`CNM_CC_LBIST_EXPECT)
  ) u_dut (
`else
  cnm_mbist_field u_dut (
`endif
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tck           (tck),
      .i_trst_n        (trst_n),
      .i_tms           (tms),
      .i_tdi           (tdi),
      .o_tdo           (tdo),
      .o_tdo_oe        (tdo_oe),
      .i_bist_on_reset (bist_on_reset),
      .o_func_ready    (func_ready),
      .i_lbist_on_reset(lbist_on_reset),
      .o_cc_test_mode  (cc_test_mode),
      .o_cc_clk_en     (cc_clk_en),
      .o_cc_scan_en    (cc_scan_en),
      .o_cc_tp_en      (cc_tp_en),
      .o_cc_scan_in    (cc_scan_in),
      .i_cc_scan_out   (cc_scan_out),
      .o_cc_rst        (cc_rst),
      .i_dat_req       (dat_req),
      .o_dat_ready     (dat_ready),
      .o_dat_rdata     (dat_rdata),
      .i_tag_req       (tag_req),
      .o_tag_ready     (tag_ready),
      .o_tag_rdata     (tag_rdata),
      .i_sf_req        (sf_req),
      .o_sf_ready      (sf_ready),
      .o_sf_rdata      (sf_rdata),
      .o_efuse         (efuse_req),
      .i_efuse         (efuse_rsp),
      .i_apb_req       (apb_req),
      .o_apb_rsp       (apb_rsp),
      .o_irq           (irq),
      .o_lock_req      (lock_req),
      .i_lock_gnt      (lock_gnt_dut),
      .i_coh_evt       (coh_evt),
      .o_ret_req       (ret_req),
      .o_ret_level     (ret_level),
      .i_ret_ack       (ret_ack),
      .i_pm_hold_req   (pm_hold_req),
      .o_pm_hold_ack   (pm_hold_ack)
  );

  cnm_tap_bfm u_tap (
      .o_tck   (tck),
      .o_trst_n(trst_n),
      .o_tms   (tms),
      .o_tdi   (tdi),
      .i_tdo   (tdo),
      .i_tdo_oe(tdo_oe)
  );

  cnm_apb_bfm u_apb (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_apb  (apb_req),
      .i_apb  (apb_rsp)
  );

  cnm_event_bfm u_evt (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_evt  (coh_evt)
  );

  cnm_cache_bfm u_cache (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_dat_req   (bfm_dat_req),
      .i_dat_ready (bfm_dat_ready),
      .i_dat_rdata (dat_rdata),
      .o_tag_req   (bfm_tag_req),
      .i_tag_ready (bfm_tag_ready),
      .i_tag_rdata (tag_rdata),
      .o_sf_req    (sf_req),
      .i_sf_ready  (sf_ready),
      .i_sf_rdata  (sf_rdata),
      .i_write_hold(write_hold),
      .o_write_busy(write_busy)
  );

  cnm_cc_hookup u_cc_hookup (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cc_test_mode (cc_test_mode),
      .i_cc_clk_en    (cc_clk_en),
      .i_cc_scan_en   (cc_scan_en),
      .i_cc_tp_en     (cc_tp_en),
      .i_cc_scan_in   (cc_scan_in),
      .o_cc_scan_out  (cc_scan_out),
      .i_cc_rst       (cc_rst),
      .i_func_ready   (func_ready),
      .i_bfm_dat_req  (bfm_dat_req),
      .o_bfm_dat_ready(bfm_dat_ready),
      .i_bfm_tag_req  (bfm_tag_req),
      .o_bfm_tag_ready(bfm_tag_ready),
      .o_dat_req      (dat_req),
      .i_dat_ready    (dat_ready),
      .i_dat_rdata    (dat_rdata),
      .o_tag_req      (tag_req),
      .i_tag_ready    (tag_ready),
      .i_tag_rdata    (tag_rdata),
      .i_sf_ready     (sf_ready),
      .i_sf_rdata     (sf_rdata)
  );

  cnm_efuse_model u_efuse (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (efuse_req),
      .o_rsp  (efuse_rsp)
  );

  cnm_pm_bfm u_pm (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ret_req    (ret_req),
      .i_ret_level  (ret_level),
      .o_ret_ack    (ret_ack),
      .o_pm_hold_req(pm_hold_req),
      .i_pm_hold_ack(pm_hold_ack)
  );

  cnm_lock_bfm u_lock (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_lock_req  (lock_req),
      .o_lock_gnt  (lock_gnt),
      .o_write_hold(write_hold),
      .i_write_busy(write_busy),
      .i_dat_req   (dat_req),
      .i_dat_ready (dat_ready)
  );

  cnm_online_monitor u_mon (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dat_req  (dat_req),
      .i_dat_ready(dat_ready),
      .i_lock_req (lock_req)
  );

  // Monitor reactions, posted at the falling edge at which they arise
  logic [DAT_BITS-1:0] reaction_word = '0;

  always @(negedge clk) begin
    txn_t txn;
    u_mon.step();
    while (u_mon.snoop_posts.size() != 0) begin
      txn = u_cache.new_txn(PORT_DAT, u_mon.watch_bank, 1'b0, u_mon.watch_way,
                            u_mon.snoop_posts.pop_front(), '0);
      txn.snoop = 1'b1;
      void'(u_cache.post(txn));
    end
    while (u_mon.write_posts.size() != 0)
      void'(u_cache.post(u_cache.new_txn(PORT_DAT, u_mon.watch_bank, 1'b1, u_mon.watch_way,
                                         u_mon.write_posts.pop_front(), reaction_word)));
  end

  // Test bookkeeping
  string test_name = "field";
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = DEFAULT_WATCHDOG;
  bit finished = 1'b0;
  int unsigned reads_checked = 0;
  int unsigned reads_unknown = 0;
  int unsigned writes_taken = 0;
  int unsigned read_errors = 0;

  // Checks of the online tests only, because offline runs hold the ports
  bit online_checks = 1'b0;

  // Accesses at the macros while the supply is not nominal, which only a
  // test that breaks the power controller's contract may allow
  bit off_nominal_allowed = 1'b0;

  initial u_apb.log_enable = 1'b0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR: %s [%0t]: %s", test_name, $realtime, msg);
  endfunction

  function automatic void note(input string msg);
    $display("%s: %s", test_name, msg);
  endfunction

  task automatic finish_test();
    int unsigned total;
    while (u_cache.completed.size() != 0) score(u_cache.completed.pop_front());
    total = errors + u_tap.error_count + u_apb.error_count + u_evt.error_count +
        u_efuse.error_count + u_cache.violations + u_lock.violations + read_errors +
        u_pm.breaks + u_pm.tb_errors;
    if (!off_nominal_allowed && cnm_fault_pkg::off_nominal_accesses != 0) begin
      $display("ERROR: %s: %0d array accesses while the supply was not nominal", test_name,
               cnm_fault_pkg::off_nominal_accesses);
      total++;
    end
    finished = 1'b1;
    note($sformatf("%0d reads checked, %0d not judged, %0d writes, %0d lock grants, %0d cycles",
                   reads_checked, reads_unknown, writes_taken, u_lock.grants, cycle));
    if (total == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total);
      $error("FAIL %s", test_name);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit && !finished) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $error("watchdog");
      $finish;
    end
  end

  // Port scoreboard
  // Completed requests of the cache BFM, judged in the order they were
  // taken. Reads of an array whose faults the model cannot vouch for are
  // counted but not judged, and so are reads of a word that an injected
  // fault may have damaged (stale) until its next write.
  bit judged[NUM_ALL_ARRAYS];
  bit stale[int];

  function automatic void mark_stale(input int id, input int rows[$]);
    foreach (rows[i]) stale[func_key(id, rows[i])] = 1'b1;
  endfunction

  initial for (int id = 0; id < NUM_ALL_ARRAYS; id++) judged[id] = 1'b1;

  function automatic int unsigned array_of(input txn_t txn, input int unsigned index);
    case (txn.port)
      PORT_DAT: return dat_id(txn.bank, txn.target);
      PORT_TAG: return tag_id(txn.bank, index);
      default:  return sf_id(txn.bank, index);
    endcase
  endfunction

  function automatic logic [DAT_BITS-1:0] width_cut(input int id, input logic [DAT_BITS-1:0] data);
    logic [DAT_BITS-1:0] mask;
    mask = '0;
    for (int j = 0; j < main_bits(id); j++) mask[j] = 1'b1;
    return data & mask;
  endfunction

  function automatic void judge_read(input int id, input int row, input logic [DAT_BITS-1:0] got);
    logic [DAT_BITS-1:0] want;
    if (!func_read(id, row, want) || !judged[serving_id(id)] || escaped_row[serving_id(id)][row] ||
        stale.exists(func_key(id, row))) begin
      reads_unknown++;
      return;
    end
    reads_checked++;
    if (got !== width_cut(id, want)) begin
      read_errors++;
      if (read_errors <= 20)
        $display(
            "ERROR: %s: read of array %0d row %0d returned %h, expected %h",
            test_name,
            id,
            row,
            got,
            width_cut(
                id, want
            )
        );
    end
  endfunction

  function automatic void score(input txn_t txn);
    int unsigned slots;
    logic [TAGS_PER_BANK-1:0] strobe;
    if (txn.reset_hit) return;
    slots = (txn.port == PORT_TAG) ? TAGS_PER_BANK : (txn.port == PORT_SF) ? SFS_PER_BANK : 1;
    if (txn.write) begin
      if (txn.port == PORT_DAT) begin
        func_write(array_of(txn, 0), txn.addr, txn.wdata);
        if (stale.exists(func_key(array_of(txn, 0), txn.addr)))
          stale.delete(func_key(array_of(txn, 0), txn.addr));
      end else begin
        strobe = txn.raw_strobe ? txn.strobe[TAGS_PER_BANK-1:0] : TAGS_PER_BANK'(1) << txn.target;
        // two or more strobes write nothing
        if ($countones(strobe) != 1) return;
        for (int i = 0; i < slots; i++)
        if (strobe[i])
          func_write(array_of(txn, i), txn.addr, width_cut(array_of(txn, i), txn.wdata));
      end
      writes_taken++;
    end else if (txn.port == PORT_DAT) begin
      judge_read(array_of(txn, 0), txn.addr, txn.rdata[0]);
    end else begin
      for (int i = 0; i < slots; i++) judge_read(array_of(txn, i), txn.addr, txn.rdata[i]);
    end
  endfunction

  always @(negedge clk) begin
    while (u_cache.completed.size() != 0) score(u_cache.completed.pop_front());
  end

  // Server processes
  // TAP accesses and the heavier model calls run in these processes, and the
  // tests post a request and wait, so that Verilator builds each body once.
  typedef enum int {
    SRV_TAP_READ,
    SRV_TAP_WRITE,
    SRV_TAP_WRITE_CUT,
    SRV_TAP_SCAN,
    SRV_TAP_IDLE,
    SRV_TAP_DR,
    SRV_PREDICT,
    SRV_PREDICT_RUN,
    SRV_JUDGE
  } srv_op_e;

  srv_op_e srv_op;
  int unsigned srv_req = 0;
  int unsigned srv_ack = 0;
  logic srv_write;
  logic [REG_ADDR_W-1:0] srv_addr;
  logic [31:0] srv_wdata;
  bit srv_expect_err;
  int unsigned srv_count;
  logic [TAP_STATUS_W-1:0] srv_status;
  logic [31:0] srv_rdata;
  logic [63:0] srv_scan_out;
  bit srv_bist;
  int srv_ids[$];
  int srv_alg;
  string srv_label;
  result_t srv_results[NUM_ALL_ARRAYS];
  img_entry_t srv_images[NUM_ALL_ARRAYS];

  initial begin
    forever begin
      wait (srv_req != srv_ack && srv_op <= SRV_TAP_DR);
      case (srv_op)
        SRV_TAP_READ: u_tap.reg_read(srv_addr, srv_rdata, srv_expect_err);
        SRV_TAP_WRITE: u_tap.reg_write(srv_addr, srv_wdata, srv_expect_err);
        SRV_TAP_WRITE_CUT: begin
          fork
            u_tap.reg_write(srv_addr, srv_wdata);
            repeat (srv_count) @(posedge tck);
          join_any
          disable fork;
        end
        SRV_TAP_SCAN: begin
          u_tap.regacc_scan(srv_write, srv_addr, srv_wdata, srv_status, srv_rdata);
          u_tap.idle(u_tap.IDLE_TCKS);
        end
        SRV_TAP_IDLE: u_tap.idle(srv_count);
        default: u_tap.dr_scan(srv_count, 64'(srv_wdata), srv_scan_out);
      endcase
      srv_ack = srv_req;
    end
  end

  initial begin
    forever begin
      wait (srv_req != srv_ack && srv_op > SRV_TAP_DR);
      case (srv_op)
        SRV_PREDICT: model_power_on(srv_bist);
        SRV_PREDICT_RUN: model_run(srv_ids, srv_alg);
        default: judge_list(srv_ids, srv_label, srv_results, srv_images);
      endcase
      srv_ack = srv_req;
    end
  end

  semaphore srv_lock = new(1);

  task automatic serve(input srv_op_e op);
    srv_lock.get(1);
    srv_op = op;
    srv_req++;
    wait (srv_ack == srv_req);
    srv_lock.put(1);
  endtask

  // TAP register access, one at a time
  task automatic tap_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    srv_lock.get(1);
    srv_op = SRV_TAP_READ;
    srv_addr = addr;
    srv_expect_err = expect_err;
    srv_req++;
    wait (srv_ack == srv_req);
    data = srv_rdata;
    srv_lock.put(1);
  endtask

  task automatic tap_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    srv_lock.get(1);
    srv_op = SRV_TAP_WRITE;
    srv_addr = addr;
    srv_wdata = data;
    srv_expect_err = expect_err;
    srv_req++;
    wait (srv_ack == srv_req);
    srv_lock.put(1);
  endtask

  // A write abandoned after a number of TCK cycles
  task automatic tap_write_cut(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                               input int unsigned tcks);
    srv_lock.get(1);
    srv_op = SRV_TAP_WRITE_CUT;
    srv_addr = addr;
    srv_wdata = data;
    srv_count = tcks;
    srv_req++;
    wait (srv_ack == srv_req);
    srv_lock.put(1);
  endtask

  // One REGACC scan and its idle cycles: the status and data of the access
  // before it, and this scan's access started at its update
  task automatic tap_scan(input logic write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, output logic [TAP_STATUS_W-1:0] status,
                          output logic [31:0] rdata);
    srv_lock.get(1);
    srv_op = SRV_TAP_SCAN;
    srv_write = write;
    srv_addr = addr;
    srv_wdata = wdata;
    srv_req++;
    wait (srv_ack == srv_req);
    status = srv_status;
    rdata  = srv_rdata;
    srv_lock.put(1);
  endtask

  task automatic tap_idle(input int unsigned tcks);
    srv_lock.get(1);
    srv_op = SRV_TAP_IDLE;
    srv_count = tcks;
    srv_req++;
    wait (srv_ack == srv_req);
    srv_lock.put(1);
  endtask

  task automatic tap_dr(input int unsigned length, input logic [31:0] data_in,
                        output logic [63:0] data_out);
    srv_lock.get(1);
    srv_op = SRV_TAP_DR;
    srv_count = length;
    srv_wdata = data_in;
    srv_req++;
    wait (srv_ack == srv_req);
    data_out = srv_scan_out;
    srv_lock.put(1);
  endtask

  // TAP reset with TCK stopped, then Run-Test/Idle
  task automatic tap_reset();
    u_tap.tck_stop();
    u_tap.trst_release();
    #1ns;
    u_tap.trst_assert();
    repeat (4) @(negedge clk);
    u_tap.trst_release();
    u_tap.tck_start();
    tap_idle(1);
  endtask

  // APB access with the error flag checked
  task automatic apb_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    u_apb.read_check(addr, data, expect_err);
  endtask

  task automatic apb_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    u_apb.write_check(addr, data, expect_err);
  endtask

  // Power-on flow
  // The model gets the fuses and the physical cells as they stand while the
  // clk domain is in reset, then the reset is released.
  longint unsigned release_cycle = 0;
  longint unsigned ready_cycle = 0;
  int unsigned poweron_cycles = 0;

  task automatic model_power_on(input bit bist);
    logic [31:0] slots[NUM_FUSE_RECORDS];
    march_elem_t none[MAX_ELEMS];
    cnm_fault_pkg::word_t mem[];
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = u_efuse.peek(s);
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    fuse_load(slots);
    clear_results();
    func_power_on();
    stale.delete();
    cnm_fault_pkg::commit();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      judged[id] = 1'b1;
      for (int r = 0; r < DAT_ROWS; r++) escaped_row[id][r] = 1'b0;
      if (!bist) continue;
      tested[id] = 1;
      if (cnm_fault_pkg::faults[id].size() == 0) continue;
      mem = cnm_fault_pkg::cells[id];
      predict_array(id, mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
      void'(faults_detected(id));
      if (ra_min_cost(id, img_start[id]) < 0) judged[id] = 1'b0;
    end
    if (bist) allocate_spares(0, NUM_ALL_ARRAYS - 1);
  endtask

  // An on-demand run of a ROM algorithm, solid background, over a list of
  // arrays. Their words are undefined afterwards.
  task automatic model_run(input int ids[$], input int alg);
    march_elem_t none[MAX_ELEMS];
    cnm_fault_pkg::word_t mem[];
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;
    cnm_fault_pkg::commit();
    foreach (ids[i]) begin
      mem = cnm_fault_pkg::cells[ids[i]];
      predict_array(ids[i], mem, alg, NUM_BG'(1), 1'b0, none, 0);
      void'(faults_detected(ids[i]));
      if (ra_min_cost(ids[i], img_start[ids[i]]) < 0) judged[ids[i]] = 1'b0;
      func_forget(ids[i], ids[i]);
    end
    if (ids.size() != 0) allocate_spares(ids[0], ids[ids.size()-1]);
  endtask

  task automatic predict_run(input int ids[$], input int alg);
    srv_ids = ids;
    srv_alg = alg;
    serve(SRV_PREDICT_RUN);
  endtask

  task automatic power_on(input bit bist, input string label);
    @(negedge clk);
    rst_n = 1'b0;
    bist_on_reset = bist;
    repeat (RESET_CYCLES) @(negedge clk);
    srv_bist = bist;
    serve(SRV_PREDICT);
    rst_n = 1'b1;
    release_cycle = cycle;
    wait_ready(label);
  endtask

  task automatic wait_ready(input string label);
    longint unsigned start;
    start = cycle;
    while (func_ready !== 1'b1 && cycle - start < POWERON_TIMEOUT) @(posedge clk);
    if (func_ready !== 1'b1) begin
      fail($sformatf("%s: func_ready not raised within %0d cycles", label, POWERON_TIMEOUT));
      finish_test();
    end
    ready_cycle = cycle;
    poweron_cycles = int'(ready_cycle - release_cycle);
    note($sformatf("%s: func_ready after %0d cycles", label, poweron_cycles));
    @(negedge clk);
  endtask

  // Register access over the APB, one process for every transfer
  bit reg_req_write;
  logic [REG_ADDR_W-1:0] reg_req_addr;
  logic [31:0] reg_req_data;
  logic [31:0] reg_rsp_data;
  int unsigned reg_posted = 0;
  int unsigned reg_served = 0;
  semaphore reg_lock = new(1);

  initial begin
    forever begin
      wait (reg_posted != reg_served);
      if (reg_req_write) u_apb.write_check(reg_req_addr, reg_req_data, 1'b0);
      else u_apb.read_check(reg_req_addr, reg_rsp_data, 1'b0);
      reg_served = reg_posted;
    end
  end

  task automatic reg_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    reg_lock.get(1);
    reg_req_write = write;
    reg_req_addr = addr;
    reg_req_data = wdata;
    reg_posted++;
    wait (reg_served == reg_posted);
    rdata = reg_rsp_data;
    reg_lock.put(1);
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    reg_access(1'b0, addr, '0, data);
  endtask

  task automatic read_image(input int id, output img_entry_t entry);
    logic [31:0] lo;
    logic [31:0] hi;
    reg_write(REG_SEL, 32'(id));
    reg_read(REG_IMAGE_LO, lo);
    reg_read(REG_IMAGE_HI, hi);
    entry = img_entry_t'({hi, lo});
  endtask

  // Result and image entries of a list of arrays, read over the APB. The
  // other entries of the arrays are left as they were.
  task automatic read_entries(input int ids[$], ref result_t results[NUM_ALL_ARRAYS],
                              ref img_entry_t images[NUM_ALL_ARRAYS]);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] res;
    foreach (ids[i]) begin
      apb_write(REG_SEL, 32'(ids[i]));
      apb_read(REG_RESULT, res);
      apb_read(REG_IMAGE_LO, lo);
      apb_read(REG_IMAGE_HI, hi);
      results[ids[i]] = result_t'(res);
      images[ids[i]]  = img_entry_t'({hi, lo});
    end
  endtask

  function automatic void judge_list(input int ids[$], input string label,
                                     input result_t results[NUM_ALL_ARRAYS],
                                     input img_entry_t images[NUM_ALL_ARRAYS]);
    string msg;
    int bad;
    bad = 0;
    foreach (ids[i]) begin
      msg = check_array(ids[i], results[ids[i]], images[ids[i]]);
      if (msg != "") begin
        bad++;
        fail($sformatf(
             "%s: array %0d: %s (result %08h image %016h fused %016h)",
             label,
             ids[i],
             msg,
             results[ids[i]],
             images[ids[i]],
             img_start[ids[i]]
             ));
        cnm_fault_pkg::print_faults(ids[i]);
      end
    end
    note($sformatf("%s: %0d arrays checked, %0d wrong", label, ids.size(), bad));
  endfunction

  task automatic check_arrays(input int ids[$], input string label);
    read_entries(ids, srv_results, srv_images);
    srv_ids   = ids;
    srv_label = label;
    serve(SRV_JUDGE);
  endtask

  function automatic void faulty_ids(output int ids[$]);
    ids.delete();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
    if (cnm_fault_pkg::faults[id].size() != 0) ids.push_back(id);
  endfunction

  // Harness checks
  property p_not_ready_in_reset;
    @(posedge clk) !rst_n |-> (dat_ready == '0 && tag_ready == '0 && sf_ready == '0);
  endproperty
  a_not_ready_in_reset :
  assert property (p_not_ready_in_reset)
  else fail("a bank port is ready during reset");

  property p_irq_low_in_reset;
    @(posedge clk) !rst_n |-> !irq;
  endproperty
  a_irq_low_in_reset :
  assert property (p_irq_low_in_reset)
  else fail("o_irq is high during reset");

  property p_known_outputs;
    @(posedge clk) rst_n |-> !$isunknown(
        {func_ready, dat_ready, tag_ready, sf_ready, irq, efuse_req.req, lock_req}
    );
  endproperty
  a_known_outputs :
  assert property (p_known_outputs)
  else fail("a control output is unknown out of reset");

  property p_no_lock_in_reset;
    @(posedge clk) !rst_n |=> !$isunknown(lock_req) && lock_req == '0;
  endproperty
  a_no_lock_in_reset :
  assert property (p_no_lock_in_reset)
  else fail("a lock request is up in the cycle after a reset cycle");

  // Logic BIST ports out of reset, and idle whenever the ports are functional
  property p_cc_known;
    @(posedge clk) rst_n |-> !$isunknown(
        {cc_test_mode, cc_clk_en, cc_scan_en, cc_tp_en, cc_rst}
    );
  endproperty
  a_cc_known :
  assert property (p_cc_known)
  else fail("a logic BIST control output is unknown out of reset");

  property p_cc_idle;
    @(posedge clk) rst_n && func_ready |->
        cc_clk_en && !cc_test_mode && !cc_scan_en && !cc_tp_en && !cc_rst;
  endproperty
  a_cc_idle :
  assert property (p_cc_idle)
  else fail("the logic BIST ports are not idle while func_ready is high");

  // Online test never stalls the tag and snoop-filter ports
  property p_tag_sf_ready;
    @(posedge clk) online_checks && rst_n && func_ready |-> tag_ready == '1 && sf_ready == '1;
  endproperty
  a_tag_sf_ready :
  assert property (p_tag_sf_ready)
  else fail("a tag or snoop-filter port is not ready after func_ready");

  // The online engine takes at most one cycle in a row from a waiting request
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    a_one_cycle_stall :
    assert property (@(posedge clk) disable iff (!online_checks || !rst_n || !func_ready)
                     dat_req[b].valid && !dat_ready[b] |=> dat_ready[b] || !func_ready)
    else fail($sformatf("bank %0d data port held a request for two cycles in a row", b));
  end

endmodule
