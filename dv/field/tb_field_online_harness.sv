`timescale 1ns / 1ps
// Field build with the way-lock responder and a port scoreboard, for the online tests
module tb_field_online_harness
  import cnm_pkg::*;
  import cnm_ref_pkg::*;
  import cnm_ref_online_pkg::*;
  import cnm_cache_bfm_pkg::*;
#(
  parameter longint unsigned DEFAULT_WATCHDOG = 3_000_000
) ();

  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned POWERON_TIMEOUT = 200_000;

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

  dat_req_t   [NUM_BANKS-1:0] dat_req;
  logic       [NUM_BANKS-1:0] dat_ready;
  dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
  tag_req_t   [NUM_BANKS-1:0] tag_req;
  logic       [NUM_BANKS-1:0] tag_ready;
  tag_rdata_t [NUM_BANKS-1:0] tag_rdata;
  sf_req_t    [NUM_BANKS-1:0] sf_req;
  logic       [NUM_BANKS-1:0] sf_ready;
  sf_rdata_t  [NUM_BANKS-1:0] sf_rdata;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] write_hold;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] write_busy;

  efuse_req_t efuse_req;
  efuse_rsp_t efuse_rsp;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  lock_req_t [NUM_BANKS-1:0] lock_req;
  logic      [NUM_BANKS-1:0] lock_gnt;
  coh_evt_t  [NUM_BANKS-1:0] coh_evt;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  initial begin
    rst_n = 1'b0;
    bist_on_reset = 1'b0;
  end

  cnm_mbist_field u_dut (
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
    .i_efuse        (efuse_rsp),
    .i_apb_req      (apb_req),
    .o_apb_rsp      (apb_rsp),
    .o_irq          (irq),
    .o_lock_req     (lock_req),
    .i_lock_gnt     (lock_gnt),
    .i_coh_evt      (coh_evt)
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
    .o_dat_req   (dat_req),
    .i_dat_ready (dat_ready),
    .i_dat_rdata (dat_rdata),
    .o_tag_req   (tag_req),
    .i_tag_ready (tag_ready),
    .i_tag_rdata (tag_rdata),
    .o_sf_req    (sf_req),
    .i_sf_ready  (sf_ready),
    .i_sf_rdata  (sf_rdata),
    .i_write_hold(write_hold),
    .o_write_busy(write_busy)
  );

  cnm_efuse_model u_efuse (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_req  (efuse_req),
    .o_rsp  (efuse_rsp)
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

  // Bookkeeping
  string test_name = "online";
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = DEFAULT_WATCHDOG;
  bit finished = 1'b0;
  int unsigned reads_checked = 0;
  int unsigned reads_unknown = 0;
  int unsigned writes_taken = 0;
  int unsigned read_errors = 0;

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
    total = errors + u_tap.error_count + u_apb.error_count + u_evt.error_count +
        u_cache.violations + u_lock.violations + read_errors;
    finished = 1'b1;
    note($sformatf("%0d reads checked, %0d not judged, %0d writes, %0d lock grants", reads_checked,
                   reads_unknown, writes_taken, u_lock.grants));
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
  // Every completed request of the cache model is judged against the
  // functional memory in the order the ports took it. A word that an
  // injected fault may have damaged is stale until its next write.
  bit stale[int];

  function automatic void mark_stale(input int id, input int rows[$]);
    foreach (rows[i]) stale[func_key(id, rows[i])] = 1'b1;
  endfunction

  function automatic void judge_read(input int id, input int row, input logic [DAT_BITS-1:0] got);
    logic [DAT_BITS-1:0] want;
    logic [DAT_BITS-1:0] mask;
    if (!func_read(id, row, want) || stale.exists(func_key(id, row))) begin
      reads_unknown++;
      return;
    end
    mask = '0;
    for (int j = 0; j < main_bits(id); j++) mask[j] = 1'b1;
    reads_checked++;
    if (got !== (want & mask)) begin
      read_errors++;
      if (read_errors <= 20)
        $display("ERROR: %s [%0t]: read of array %0d row %0d returned %h, expected %h", test_name,
                 $realtime, id, row, got, want & mask);
    end
  endfunction

  function automatic int array_of(input txn_t txn, input int unsigned index);
    case (txn.port)
      PORT_DAT: return dat_id(txn.bank, txn.target);
      PORT_TAG: return tag_id(txn.bank, index);
      default: return sf_id(txn.bank, index);
    endcase
  endfunction

  function automatic void score(input txn_t txn);
    int slots;
    int id;
    logic [TAGS_PER_BANK-1:0] strobe;
    logic [DAT_BITS-1:0] mask;
    if (txn.reset_hit) return;
    slots = (txn.port == PORT_TAG) ? TAGS_PER_BANK : (txn.port == PORT_SF) ? SFS_PER_BANK : 1;
    if (txn.write) begin
      strobe = (txn.port == PORT_DAT) ? 1 : TAGS_PER_BANK'(1) << txn.target;
      for (int i = 0; i < slots; i++) begin
        if (txn.port != PORT_DAT && !strobe[i]) continue;
        id = array_of(txn, i);
        mask = '0;
        for (int j = 0; j < main_bits(id); j++) mask[j] = 1'b1;
        func_write(id, txn.addr, txn.wdata & mask);
        if (stale.exists(func_key(id, txn.addr))) stale.delete(func_key(id, txn.addr));
      end
      writes_taken++;
    end else begin
      for (int i = 0; i < slots; i++) judge_read(array_of(txn, i), txn.addr, txn.rdata[i]);
    end
  endfunction

  always @(negedge clk) begin
    while (u_cache.completed.size() != 0) score(u_cache.completed.pop_front());
  end

  // Power-on without BIST: the model takes the fuses while the clk domain is
  // in reset, every word then reads 0
  longint unsigned release_cycle = 0;
  longint unsigned ready_cycles = 0;

  task automatic power_on(input string label);
    logic [31:0] slots[NUM_FUSE_RECORDS];
    longint unsigned start;
    @(negedge clk);
    rst_n = 1'b0;
    bist_on_reset = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = u_efuse.peek(s);
    fuse_load(slots);
    clear_results();
    func_power_on();
    stale.delete();
    rst_n = 1'b1;
    release_cycle = cycle;
    start = cycle;
    while (func_ready !== 1'b1 && cycle - start < POWERON_TIMEOUT) @(posedge clk);
    if (func_ready !== 1'b1) begin
      fail($sformatf("%s: func_ready not raised within %0d cycles", label, POWERON_TIMEOUT));
      finish_test();
    end
    ready_cycles = cycle - start;
    note($sformatf("%s: func_ready after %0d cycles", label, ready_cycles));
    @(negedge clk);
  endtask

  // Register access over the APB, errors checked by the BFM. One process
  // makes every transfer and the tests post to it, so that Verilator builds
  // the BFM's transfer once instead of at every call.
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

  // Harness checks
  property p_not_ready_in_reset;
    @(posedge clk) !rst_n |-> (dat_ready == '0 && tag_ready == '0 && sf_ready == '0);
  endproperty
  a_not_ready_in_reset: assert property (p_not_ready_in_reset)
  else fail("a bank port is ready during reset");

  property p_no_lock_in_reset;
    @(posedge clk) !rst_n |=> !$isunknown(lock_req) && lock_req == '0;
  endproperty
  a_no_lock_in_reset: assert property (p_no_lock_in_reset)
  else fail("a lock request is up in the cycle after a reset cycle");

  property p_known_outputs;
    @(posedge clk) rst_n |-> !$isunknown({func_ready, dat_ready, tag_ready, sf_ready, irq,
                                          efuse_req.req, lock_req});
  endproperty
  a_known_outputs: assert property (p_known_outputs)
  else fail("a control output is unknown out of reset");

  // Online test never stalls the tag and snoop-filter ports
  property p_tag_sf_ready;
    @(posedge clk) rst_n && func_ready |-> tag_ready == '1 && sf_ready == '1;
  endproperty
  a_tag_sf_ready: assert property (p_tag_sf_ready)
  else fail("a tag or snoop-filter port is not ready after func_ready");

  // The online engine takes at most one cycle in a row from a waiting request
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    a_one_cycle_stall: assert property (@(posedge clk) disable iff (!rst_n || !func_ready)
                                        dat_req[b].valid && !dat_ready[b] |=> dat_ready[b] ||
                                        !func_ready)
    else fail($sformatf("bank %0d data port held a request for two cycles in a row", b));
  end

endmodule
