// Unit testbench of the online engine with the eight online ports in front of
// behavioural bank data ports. +case selects the scenario. Expected outcomes
// come from the online test rules of the specification, functional reads are
// checked against a shadow of the functional writes, and every tested word is
// compared with the shadow through the remap once the engine has stopped.
module tb_cnm_online
  import cnm_pkg::*;
  import cnm_online_pkg::*;
  import tb_online_pkg::*;
#(
    // Bank 0 is the real bank port with its collars and macro models
    parameter bit REAL_BANK = 1'b0
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_ERRORS = 20;

  // Clock, cycle count and watchdog
  logic clk;
  longint unsigned cyc;
  int unsigned errors;
  string case_name;
  string test_name;
  bit registers_checked = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cyc);
      $error("watchdog");
      $finish;
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR: [%0d] %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL %s: too many errors", test_name);
      $finish;
    end
  endtask

  // DUT
  logic rst_n;
  logic func_en;
  logic not_nominal;
  logic port_en;
  logic poweron_done;
  logic fuse_busy;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  onl_cmd_t cmd;
  onl_rsp_t [NUM_BANKS-1:0] port_rsp;
  lock_req_t [NUM_BANKS-1:0] lock_req;
  logic [NUM_BANKS-1:0] lock_gnt;
  entry_load_t entry_load;
  img_req_t img_req;
  img_rsp_t img_rsp;
  logic irq_repair;
  logic irq_error;
  logic onl_stop;
  logic onl_hold;
  logic onl_reload;
  logic onl_idle;

  dat_req_t [NUM_BANKS-1:0] dat_req;
  logic [NUM_BANKS-1:0] dat_ready;
  dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
  dat_req_t [NUM_BANKS-1:0] bp_req;
  logic [NUM_BANKS-1:0] bp_spare;
  logic [NUM_BANKS-1:0] bp_ready;
  logic [NUM_BANKS-1:0] bp_test_mode;
  spare_map_t [NUM_SPARE_ARRAYS-1:0] spare_map;
  spare_entry_t [NUM_SPARE_ARRAYS-1:0][NUM_SPARE_ROWS-1:0] spare_entries;
  logic [NUM_SPARE_ARRAYS-1:0] spare_usable;

  // The engine sees the maps and spare entries the spare collars hold
  always_comb begin
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      spare_map[p] = tb_online_pkg::spare_map[p];
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        spare_entries[p][i] = '{valid: tb_online_pkg::spare_row_valid[p][i], retired: 1'b0,
                                row: tb_online_pkg::spare_row_of[p][i]};
      end
    end
  end
  dat_rdata_t [NUM_BANKS-1:0] bp_rdata;

  // The scheduler drops the ports' enable while the supply is not nominal
  assign port_en = func_en && !not_nominal;

  cnm_online #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_func_en     (func_en),
      .i_poweron_done(poweron_done),
      .i_fuse_busy   (fuse_busy),
      .i_not_nominal (not_nominal),
      .i_stop        (onl_stop),
      .i_hold        (onl_hold),
      .i_reload      (onl_reload),
      .o_idle        (onl_idle),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .o_cmd         (cmd),
      .i_rsp         (port_rsp),
      .o_lock_req    (lock_req),
      .i_lock_gnt    (lock_gnt),
      .i_spare_map   (spare_map),
      .i_spare_entries(spare_entries),
      .i_spare_usable(spare_usable),
      .o_entry_load  (entry_load),
      .o_img_req     (img_req),
      .i_img_rsp     (img_rsp),
      .o_irq_repair  (irq_repair),
      .o_irq_error   (irq_error)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    cnm_online_port #(
        .BANK (b),
        .DEPTH(DEPTH)
    ) u_port (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_dat_req  (dat_req[b]),
        .o_dat_ready(dat_ready[b]),
        .o_dat_rdata(dat_rdata[b]),
        .o_bp_req   (bp_req[b]),
        .o_bp_spare (bp_spare[b]),
        .i_bp_ready (bp_ready[b]),
        .i_bp_test_mode(bp_test_mode[b]),
        .i_bp_rdata (bp_rdata[b]),
        .i_cmd      (cmd),
        .o_rsp      (port_rsp[b])
    );

    logic model_ready;
    logic model_test_mode;
    dat_rdata_t model_rdata;

    tb_online_bank #(
        .BANK(b)
    ) u_mem (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_func_en   (port_en),
        .i_func_mode (func_en),
        .i_not_nominal(not_nominal),
        .i_req       (REAL_BANK && b == 0 ? '0 : bp_req[b]),
        .i_spare     (bp_spare[b]),
        .o_ready     (model_ready),
        .o_test_mode (model_test_mode),
        .o_rdata     (model_rdata),
        .i_entry_load(entry_load)
    );

    if (REAL_BANK && b == 0) begin : g_real
      logic tag_ready;
      tag_rdata_t tag_rdata;
      logic sf_ready;
      sf_rdata_t sf_rdata;
      logic port_err;
      fail_rpt_t [SLOTS_PER_BANK-1:0] rpt;
      logic chain_dat;
      logic chain_tag;
      logic chain_sf;
      // The real bank's spare array is not modelled: no migration runs on bank 0
      logic spare_func_ce;
      logic spare_func_we;
      logic [$clog2(DAT_PHYS_ROWS)-1:0] spare_row;
      logic [DAT_PHYS_BITS-1:0] spare_wdata;
      logic spare_test_ce;
      logic spare_test_we;
      logic spare_act_set;
      logic spare_load;
      logic [NUM_SPARE_ROWS-1:0] load_hit;
      logic [NUM_SPARE_ROWS-1:0] load_set;
      logic [ROW_W-1:0] load_row;

      cnm_bank_port #(
          .BANK      (0),
          .ENTRY_LOAD(1'b1)
      ) u_bank_port (
          .i_clk        (clk),
          .i_rst_n      (rst_n),
          .i_func_en    (port_en),
          .i_func_mode  (func_en),
          .i_not_nominal(not_nominal),
          .i_dat_req    (bp_req[b]),
          .o_dat_ready  (bp_ready[b]),
          .o_dat_rdata  (bp_rdata[b]),
          .i_tag_req    ('0),
          .o_tag_ready  (tag_ready),
          .o_tag_rdata  (tag_rdata),
          .i_sf_req     ('0),
          .o_sf_ready   (sf_ready),
          .o_sf_rdata   (sf_rdata),
          .o_port_err   (port_err),
          .i_type       (ARR_DAT),
          .i_act        ('0),
          .i_op         ('0),
          .o_rpt        (rpt),
          .o_ce_any     (),
          .i_chain_shift(1'b0),
          .i_chain_dat  (1'b0),
          .o_chain_dat  (chain_dat),
          .i_chain_tag  (1'b0),
          .o_chain_tag  (chain_tag),
          .i_chain_sf   (1'b0),
          .o_chain_sf   (chain_sf),
          .i_entry_load (entry_load),
          .i_dat_spare  (bp_spare[b]),
          .i_spare_map  ('0),
          .i_spare_spare('0),
          .i_spare_col  ('0),
          .i_spare_rdata('0),
          .o_spare_func_ce(spare_func_ce),
          .o_spare_func_we(spare_func_we),
          .o_spare_row  (spare_row),
          .o_spare_wdata(spare_wdata),
          .o_test_mode  (bp_test_mode[b]),
          .o_spare_test_ce(spare_test_ce),
          .o_spare_test_we(spare_test_we),
          .o_spare_act_set(spare_act_set),
          .i_spare_active(1'b0),
          .o_spare_load (spare_load),
          .o_load_hit   (load_hit),
          .o_load_set   (load_set),
          .o_load_row   (load_row)
      );
    end else begin : g_model
      assign bp_ready[b] = model_ready;
      assign bp_test_mode[b] = model_test_mode;
      assign bp_rdata[b] = model_rdata;
    end
  end

  // Backdoor to the bank models, by bank number
  function automatic logic [DAT_BITS-1:0] mem_get(int bank, int way, int prow);
    case (bank)
      0: return g_bank[0].u_mem.mem[way][prow];
      1: return g_bank[1].u_mem.mem[way][prow];
      2: return g_bank[2].u_mem.mem[way][prow];
      default: return g_bank[3].u_mem.mem[way][prow];
    endcase
  endfunction

  function automatic void mem_set(int bank, int way, int prow, logic [DAT_BITS-1:0] word);
    case (bank)
      0: g_bank[0].u_mem.mem[way][prow] = word;
      1: g_bank[1].u_mem.mem[way][prow] = word;
      2: g_bank[2].u_mem.mem[way][prow] = word;
      default: g_bank[3].u_mem.mem[way][prow] = word;
    endcase
  endfunction

  function automatic int mem_phys(int bank, int way, int row);
    case (bank)
      0: return g_bank[0].u_mem.phys_row(way, row);
      1: return g_bank[1].u_mem.phys_row(way, row);
      2: return g_bank[2].u_mem.phys_row(way, row);
      default: return g_bank[3].u_mem.phys_row(way, row);
    endcase
  endfunction

  function automatic void mem_spare(int bank, int way, int index, logic valid, int row);
    case (bank)
      0: g_bank[0].u_mem.set_spare(way, index, valid, row);
      1: g_bank[1].u_mem.set_spare(way, index, valid, row);
      2: g_bank[2].u_mem.set_spare(way, index, valid, row);
      default: g_bank[3].u_mem.set_spare(way, index, valid, row);
    endcase
  endfunction

  // Shadow of the functional writes, index {bank, way, row}
  logic [DAT_BITS-1:0] shadow[int];
  bit skip_check[int];

  function automatic int key_of(int bank, int way, int row);
    return (bank * NUM_WAYS + way) * DAT_ROWS + row;
  endfunction

  // Fill the first rows of every way of the banks in use, as the power-on
  // flow and earlier traffic would have left them
  task automatic fill_memory(int num_banks);
    logic [DAT_BITS-1:0] word;
    shadow.delete();
    for (int b = REAL_BANK ? 1 : 0; b < num_banks; b++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        for (int r = DAT_ROWS; r < DAT_ROWS + NUM_SPARE_ROWS; r++) begin
          mem_set(b, w, r, {$urandom, $urandom, $urandom, $urandom});
        end
        for (int r = 0; r < DEPTH + 2; r++) begin
          word = {$urandom, $urandom, $urandom, $urandom};
          mem_set(b, w, mem_phys(b, w, r), word);
          shadow[key_of(b, w, r)] = word;
        end
      end
    end
    // Spare arrays: unmapped, no spare row in use, old contents
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      tb_online_pkg::spare_map[p] = '0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) tb_online_pkg::spare_row_valid[p][i] = 1'b0;
      for (int r = 0; r < DAT_ROWS + NUM_SPARE_ROWS; r++) begin
        tb_online_pkg::spare_mem[p][r] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
  endtask

  // Physical row of a logical row of spare array p
  function automatic int spare_phys(int p, int row);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (tb_online_pkg::spare_row_valid[p][i] && int'(tb_online_pkg::spare_row_of[p][i]) == row) begin
        return DAT_ROWS + i;
      end
    end
    return row;
  endfunction

  // Traffic: per bank, a held request stays until taken. Writes to the way
  // under test happen only when asked for, and never to a way the
  // controller has seen a lock request for.
  // The engine walks DEPTH words, and traffic also reaches the two above
  // them, except in the migration cases, which copy the walked words only
  int unsigned last_row = DEPTH + 1;
  int unsigned pct_read = 35;
  int unsigned pct_write = 20;
  bit traffic_on[NUM_BANKS];
  int target_way[NUM_BANKS];
  int avoid_row[NUM_BANKS];
  bit target_writes = 1'b0;
  dat_req_t directed[NUM_BANKS][$];
  logic [NUM_BANKS-1:0] grant_on;
  int grant_delay = 0;
  int unsigned reads_checked;
  int unsigned reads_taken[NUM_BANKS];
  int unsigned writes_taken[NUM_BANKS];

  function automatic dat_req_t random_request(int b);
    dat_req_t req;
    int unsigned pick;
    req = '0;
    pick = $urandom_range(99);
    req.way = WAY_W'($urandom_range(NUM_WAYS - 1));
    req.addr = ROW_W'($urandom_range(last_row));
    req.wdata = {$urandom, $urandom, $urandom, $urandom};
    if (pick < pct_read) begin
      req.valid = 1'b1;
    end else if (pick < pct_read + pct_write) begin
      req.valid = 1'b1;
      req.write = 1'b1;
      if ((int'(req.way) == target_way[b] && !target_writes) ||
          (lock_req[b].req && req.way == lock_req[b].way)) begin
        req.way = WAY_W'((target_way[b] + 1 + $urandom_range(NUM_WAYS - 2)) % NUM_WAYS);
      end
    end
    if (int'(req.way) == target_way[b] && int'(req.addr) == avoid_row[b]) begin
      req.valid = 1'b0;
    end
    return req;
  endfunction

  initial begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      traffic_on[b] = 1'b0;
      target_way[b] = -1;
      avoid_row[b]  = -1;
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!(dat_req[b].valid && !dat_ready[b])) begin
        if (directed[b].size() != 0) begin
          dat_req[b] <= directed[b].pop_front();
        end else if (traffic_on[b] && rst_n) begin
          dat_req[b] <= random_request(b);
        end else begin
          dat_req[b] <= '0;
        end
      end
    end
  end

  // Functional reads against the shadow
  logic [NUM_BANKS-1:0] rd_pending;
  int rd_key[NUM_BANKS];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rd_pending[b] && rst_n) begin
        if (shadow.exists(rd_key[b]) && !skip_check.exists(rd_key[b])) begin
          reads_checked++;
          if (dat_rdata[b] !== shadow[rd_key[b]]) begin
            fail($sformatf(
                 "bank %0d read of way %0d row %0d returned %h, last write %h",
                 b,
                 (rd_key[b] / DAT_ROWS) % NUM_WAYS,
                 rd_key[b] % DAT_ROWS,
                 dat_rdata[b],
                 shadow[rd_key[b]]
                 ));
          end
        end
      end
      rd_pending[b] <= 1'b0;
      if (rst_n && dat_req[b].valid && dat_ready[b]) begin
        if (dat_req[b].write) begin
          shadow[key_of(b, int'(dat_req[b].way), int'(dat_req[b].addr))] = dat_req[b].wdata;
          writes_taken[b]++;
        end else begin
          rd_pending[b] <= 1'b1;
          rd_key[b] <= key_of(b, int'(dat_req[b].way), int'(dat_req[b].addr));
          reads_taken[b]++;
        end
      end
    end
  end

  // While the supply is not nominal no port is ready and the engine takes
  // no cycle
  int unsigned not_nominal_offers;

  always @(posedge clk) begin
    if (rst_n && not_nominal) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (dat_ready[b] || bp_ready[b]) fail($sformatf("bank %0d ready while not nominal", b));
        if (port_rsp[b].done) fail($sformatf("bank %0d engine operation while not nominal", b));
        if (dat_req[b].valid || (cmd.op_valid && cmd.bank == BANK_W'(b))) not_nominal_offers++;
      end
    end
  end

  // Cache controller side of the way lock: no new write to the way once it
  // has seen the request, grant once no write to the way is held
  int lock_wait[NUM_BANKS];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n || !lock_req[b].req) begin
        lock_gnt[b]  <= 1'b0;
        lock_wait[b] <= 0;
      end else if (!lock_gnt[b] && grant_on[b]) begin
        if (!(dat_req[b].valid && dat_req[b].write && dat_req[b].way == lock_req[b].way)) begin
          if (lock_wait[b] >= grant_delay) begin
            lock_gnt[b] <= 1'b1;
          end
          lock_wait[b] <= lock_wait[b] + 1;
        end
      end
    end
  end

  // Repair image, with a random grant delay and the two-cycle read latency
  img_entry_t image[NUM_IMG_WORDS];
  longint unsigned map_write_cycle;
  int unsigned img_writes;
  logic [IMG_RD_LATENCY-1:0] img_rd_pipe;
  logic [IMG_W-1:0] img_rd_data[IMG_RD_LATENCY];

  always @(posedge clk) begin
    img_rsp.gnt <= 1'b0;
    img_rd_pipe <= {img_rd_pipe[IMG_RD_LATENCY-2:0], 1'b0};
    for (int i = IMG_RD_LATENCY - 1; i > 0; i--) img_rd_data[i] <= img_rd_data[i-1];
    if (!rst_n) begin
      img_rd_pipe <= '0;
    end else begin
      // A read waits while fuse programming is busy
      if (img_req.valid && !img_rsp.gnt && !(fuse_busy && !img_req.write) &&
          $urandom_range(2) == 0) begin
        img_rsp.gnt <= 1'b1;
      end
      // The registered grant shows in the cycle the request is taken
      if (img_req.valid && img_rsp.gnt) begin
        if (img_req.write) begin
          image[img_req.id] = img_entry_t'(img_req.wdata);
          img_writes++;
          if (int'(img_req.id) >= IMG_MAP_BASE) map_write_cycle = cyc;
        end else begin
          img_rd_pipe[0] <= 1'b1;
          img_rd_data[0] <= image[img_req.id];
        end
      end
    end
  end

  always_comb begin
    img_rsp.rvalid = img_rd_pipe[IMG_RD_LATENCY-1];
    img_rsp.rdata  = img_rd_data[IMG_RD_LATENCY-1];
  end

  // Event counts
  int unsigned engine_ops;
  int unsigned lock_requests;
  int unsigned repair_irqs;
  int unsigned error_irqs;
  entry_load_t loads[$];
  logic [NUM_BANKS-1:0] lock_prev;
  longint unsigned last_load_cycle;
  longint unsigned error_irq_cycle;
  longint unsigned repair_irq_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (port_rsp[b]) if (port_rsp[b].done) engine_ops++;
      foreach (lock_req[b]) if (lock_req[b].req && !lock_prev[b]) lock_requests++;
      if (irq_repair) begin
        repair_irqs++;
        repair_irq_cycle = cyc;
      end
      if (irq_error) begin
        error_irqs++;
        error_irq_cycle = cyc;
      end
      if (entry_load.valid) begin
        loads.push_back(entry_load);
        last_load_cycle = cyc;
      end
    end
    foreach (lock_req[b]) lock_prev[b] <= rst_n && lock_req[b].req;
  end

  // Migration timing: the lock's fall, and the first spare operation after
  // each map load
  longint unsigned lock_fall_cycle;
  longint unsigned map_load_cycle;
  longint unsigned spare_op_gaps[$];
  bit spare_op_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (lock_req[b]) if (lock_prev[b] && !lock_req[b].req) lock_fall_cycle = cyc;
      if (entry_load.valid && entry_load.map_load) begin
        map_load_cycle = cyc;
        spare_op_seen  = 1'b0;
      end
      foreach (port_rsp[b]) begin
        if (port_rsp[b].done && cmd.op_spare && !spare_op_seen) begin
          spare_op_gaps.push_back(cyc - map_load_cycle);
          spare_op_seen = 1'b1;
        end
      end
    end
  end

  // Expected log, filled by each scenario from the specification
  typedef struct {
    log_kind_e kind;
    int id;
    int addr;
  } expect_t;

  expect_t expected_log[$];

  function automatic void expect_log(log_kind_e kind, int id, int addr);
    expect_t e;
    e.kind = kind;
    e.id   = id;
    e.addr = addr;
    expected_log.push_back(e);
  endfunction

  // Observation of one word of the array under test on the port side. After
  // every engine operation on the word in a test pass a read of the word can
  // be queued, and after the operation numbered hit_at (counted from the
  // start of the attempt's test pass) a write of it too.
  int mon_bank = -1;
  int mon_way = 0;
  int mon_word = 0;
  bit snoop_after_op = 1'b0;
  int hit_at = -1;
  int hit_step = 0;
  bit hit_other = 1'b0;
  bit in_test;
  bit in_restore;
  int unsigned attempt;
  int unsigned word_ops;
  int unsigned restores;
  int unsigned mid_rmw;
  int unsigned mid_readback;
  bit read_since_engine_read;
  bit read_since_engine_write;
  localparam int RESTORE_HIT_ALL = -2;
  int restore_hit_word = -1;
  int unsigned restore_hits;
  bit restore_hit_done;
  bit hit_pending = 1'b0;
  bit write_pending;
  int unsigned word_writes;
  int unsigned blocked_writes;

  // Sampled at the falling edge, so that queued requests go out at the next
  // rising edge whatever order the simulator runs the processes in
  always @(negedge clk) begin
    dat_req_t req;
    if (rst_n && mon_bank >= 0) begin
      if (cmd.bank == BANK_W'(mon_bank)) begin
        case (cmd.cmd)
          PCMD_BEGIN: begin
            in_test = 1'b0;
            in_restore = 1'b0;
            word_ops = 0;
            word_writes = 0;
          end
          PCMD_ELEM: in_test = 1'b1;
          PCMD_RESTORE: begin
            if (in_test) begin
              restores++;
              attempt++;
            end
            in_test = 1'b0;
            in_restore = 1'b1;
          end
          PCMD_END: begin
            in_test = 1'b0;
            in_restore = 1'b0;
          end
          default:   ;
        endcase
      end

      // Functional reads of the word between engine operations
      if (dat_req[mon_bank].valid && dat_ready[mon_bank] && !dat_req[mon_bank].write &&
          int'(dat_req[mon_bank].way) == mon_way && int'(dat_req[mon_bank].addr) == mon_word) begin
        read_since_engine_read  = 1'b1;
        read_since_engine_write = 1'b1;
      end

      // A write hit while the engine's own write to the word waits: a burst
      // of reads of another way keeps the port busy after each engine read,
      // and the hit replaces the rest of the burst, so the cycle after it is
      // free for the engine's write, which the port must then block
      if (hit_pending && in_test && cmd.op_valid && cmd.op_write &&
          int'(cmd.op_addr) == mon_word && !write_pending) begin
        write_pending = 1'b1;
        if (int'(word_writes) == hit_at + int'(attempt) && !lock_req[mon_bank].req) begin
          req = '0;
          req.valid = 1'b1;
          req.write = 1'b1;
          req.way = WAY_W'(mon_way);
          req.addr = ROW_W'(mon_word);
          req.wdata = {$urandom, $urandom, $urandom, $urandom};
          directed[mon_bank].delete();
          directed[mon_bank].push_back(req);
        end
        word_writes++;
      end
      if (port_rsp[mon_bank].dropped) blocked_writes++;

      if (port_rsp[mon_bank].done && int'(cmd.op_addr) == mon_word && in_test) begin
        write_pending = 1'b0;
        if (hit_pending && !cmd.op_write) begin
          req = '0;
          req.valid = 1'b1;
          req.way = WAY_W'((mon_way + 1) % NUM_WAYS);
          repeat (8) directed[mon_bank].push_back(req);
        end
        if (cmd.op_write) begin
          if (read_since_engine_read) mid_rmw++;
          read_since_engine_write = 1'b0;
        end else begin
          if (read_since_engine_write) mid_readback++;
          read_since_engine_read = 1'b0;
        end
        req = '0;
        req.valid = 1'b1;
        req.way = WAY_W'(mon_way);
        req.addr = ROW_W'(mon_word);
        if (snoop_after_op) directed[mon_bank].push_back(req);
        if (!hit_pending && hit_at >= 0 && int'(word_ops) == hit_at + hit_step * int'(attempt) &&
            !lock_req[mon_bank].req) begin
          if (hit_other) req.addr = ROW_W'((mon_word + 1) % DEPTH);
          req.write = 1'b1;
          req.wdata = {$urandom, $urandom, $urandom, $urandom};
          directed[mon_bank].push_back(req);
        end
        word_ops++;
      end

      // A write to the word the restore has just read, before its write-back
      if (in_restore && !restore_hit_done && port_rsp[mon_bank].done && !cmd.op_write &&
          (int'(cmd.op_addr) == restore_hit_word || restore_hit_word == RESTORE_HIT_ALL)) begin
        req = '0;
        req.valid = 1'b1;
        req.write = 1'b1;
        req.way = WAY_W'(mon_way);
        req.addr = cmd.op_addr;
        req.wdata = {$urandom, $urandom, $urandom, $urandom};
        directed[mon_bank].push_back(req);
        restore_hit_done = (restore_hit_word != RESTORE_HIT_ALL);
        restore_hits++;
      end
    end
  end

  // Pointer position of the first element, for a write hit after half the way
  int half_hit_word = -1;
  bit half_hit_done;
  int unsigned elements;

  always @(negedge clk) begin
    dat_req_t req;
    if (rst_n && mon_bank >= 0 && half_hit_word >= 0 && cmd.bank == BANK_W'(mon_bank)) begin
      if (cmd.cmd == PCMD_BEGIN) elements = 0;
      if (cmd.cmd == PCMD_ELEM) elements++;
      if (cmd.cmd == PCMD_STEP && elements == 1 && int'(cmd.ptr) == DEPTH / 2 && !half_hit_done) begin
        req = '0;
        req.valid = 1'b1;
        req.write = 1'b1;
        req.way = WAY_W'(mon_way);
        req.addr = ROW_W'(half_hit_word);
        req.wdata = {$urandom, $urandom, $urandom, $urandom};
        directed[mon_bank].push_back(req);
        half_hit_done = 1'b1;
      end
    end
  end

  // Reads of the word between an engine write of it and that write's
  // read-back, in a test pass or a restore. With snoop_in_restore a read of
  // the word follows every engine write of it in a restore as well.
  bit snoop_in_restore = 1'b0;
  bit write_open;
  int unsigned window_reads;

  always @(negedge clk) begin
    dat_req_t req;
    if (!rst_n || mon_bank < 0) begin
      write_open = 1'b0;
    end else begin
      if (write_open && dat_req[mon_bank].valid && dat_ready[mon_bank] &&
          !dat_req[mon_bank].write && int'(dat_req[mon_bank].way) == mon_way &&
          int'(dat_req[mon_bank].addr) == mon_word) begin
        window_reads++;
      end
      if (cmd.bank == BANK_W'(mon_bank) && port_rsp[mon_bank].done && !cmd.op_spare &&
          int'(cmd.op_addr) == mon_word && (in_test || in_restore)) begin
        write_open = cmd.op_write && !port_rsp[mon_bank].dropped;
        if (cmd.op_write && in_restore && snoop_in_restore) begin
          req = '0;
          req.valid = 1'b1;
          req.way = WAY_W'(mon_way);
          req.addr = ROW_W'(mon_word);
          directed[mon_bank].push_back(req);
        end
      end
      if (cmd.bank == BANK_W'(mon_bank) && (cmd.cmd == PCMD_BEGIN || cmd.cmd == PCMD_END)) begin
        write_open = 1'b0;
      end
    end
  end

  // Write hits by element: attempt k of the slice takes a write hit in
  // element k of its test pass, once the pointer is in the middle of the
  // way. The hit goes to a word the element has already passed.
  bit elem_hits = 1'b0;
  int elem_count;
  bit elem_down[MAX_ELEMS];
  int elem_now = -1;
  bit elem_hit_sent;
  int hit_elements[$];
  int hit_pointers[$];
  int attempt_reads[$];
  int unsigned reads_since_write;
  int unsigned restore_checks;
  int unsigned locked_ops;
  bit lock_seen;

  // Every word of the way in true polarity, through the backdoor
  function automatic bit way_true(int bank, int way);
    for (int r = 0; r < DEPTH; r++) begin
      if (mem_get(bank, way, mem_phys(bank, way, r)) !== shadow[key_of(bank, way, r)]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    dat_req_t req;
    if (rst_n && elem_hits && mon_bank >= 0) begin
      // Hit taken by the port
      if (dat_req[mon_bank].valid && dat_ready[mon_bank] && dat_req[mon_bank].write &&
          int'(dat_req[mon_bank].way) == mon_way) begin
        hit_elements.push_back(elem_now);
      end

      // Prediction reads: reads since the last engine write
      if (port_rsp[mon_bank].done) begin
        if (cmd.op_write) reads_since_write = 0;
        else reads_since_write++;
      end
      if (lock_seen && port_rsp[mon_bank].done) locked_ops++;

      // The restore of the last attempt has ended before the lock request
      if (lock_req[mon_bank].req && !lock_seen) begin
        lock_seen = 1'b1;
        restore_checks++;
        if (!way_true(mon_bank, mon_way)) fail("way not restored when the lock is requested");
      end

      if (cmd.bank == BANK_W'(mon_bank)) begin
        case (cmd.cmd)
          PCMD_BEGIN: begin
            elem_now = -1;
            reads_since_write = 0;
          end
          PCMD_ELEM: begin
            // First element of an attempt: the prediction pass has run and
            // the restore before it left every word true
            if (elem_now < 0) begin
              attempt_reads.push_back(reads_since_write);
              restore_checks++;
              if (!way_true(mon_bank, mon_way)) begin
                fail($sformatf("attempt %0d starts with inverted words", attempt_reads.size() - 1));
              end
              if (int'(cmd.ptr) != (elem_down[0] ? DEPTH - 1 : 0)) begin
                fail($sformatf("attempt starts at word %0d", cmd.ptr));
              end
              elem_hit_sent = 1'b0;
            end
            elem_now++;
          end
          PCMD_STEP: begin
            if (!elem_hit_sent && elem_now == hit_elements.size() && elem_now < elem_count &&
                int'(cmd.ptr) == DEPTH / 2 && !lock_req[mon_bank].req) begin
              req = '0;
              req.valid = 1'b1;
              req.write = 1'b1;
              req.way = WAY_W'(mon_way);
              req.addr = ROW_W'(elem_down[elem_now] ? DEPTH / 2 + 3 : DEPTH / 2 - 3);
              req.wdata = {$urandom, $urandom, $urandom, $urandom};
              directed[mon_bank].push_back(req);
              hit_pointers.push_back(int'(cmd.ptr));
              elem_hit_sent = 1'b1;
            end
          end
          PCMD_RESTORE, PCMD_END: elem_now = -1;
          default: ;
        endcase
      end
    end
  end

  // Reads and writes per word of the transparent algorithms: the initial
  // write element is dropped from MATS+ (5n), March X (6n), March C- (10n)
  // and March B (17n)
  function automatic int reads_per_word(int alg);
    case (alg)
      0: return 2;
      1: return 3;
      2: return 5;
      default: return 6;
    endcase
  endfunction

  function automatic int writes_per_word(int alg);
    case (alg)
      0: return 2;
      1: return 2;
      2: return 4;
      default: return 10;
    endcase
  endfunction

  // Every free spare fails its test. The collar must end as the image says,
  // before the UNREPAIRABLE entry. With on_spare the row starts on spare 0,
  // whose cell has gone bad, and spare 0 is loaded back at the end.
  function automatic bit collar_valid(int bank, int way, int index);
    if (REAL_BANK && bank == 0) return real_spare[way][index].valid;
    case (bank)
      1: return g_bank[1].u_mem.spare_valid[way][index];
      2: return g_bank[2].u_mem.spare_valid[way][index];
      default: return g_bank[3].u_mem.spare_valid[way][index];
    endcase
  endfunction

  function automatic int collar_row(int bank, int way, int index);
    if (REAL_BANK && bank == 0) return int'(real_spare[way][index].row);
    case (bank)
      1: return int'(g_bank[1].u_mem.spare_row[way][index]);
      2: return int'(g_bank[2].u_mem.spare_row[way][index]);
      default: return int'(g_bank[3].u_mem.spare_row[way][index]);
    endcase
  endfunction

  // Lock timeouts: no grant, then a grant in the cycle the request falls,
  // then a grant in time
  int unsigned req_cycles[$];
  int unsigned req_len;
  int unsigned gnt_crossed;
  bit granted;

  always @(posedge clk) begin
    if (lock_req[2].req) begin
      req_len++;
      granted = granted || lock_gnt[2];
    end else if (req_len != 0) begin
      req_cycles.push_back(req_len);
      req_len = 0;
      if (lock_gnt[2] && !granted) gnt_crossed++;
      granted = 1'b0;
    end
  end

  typedef enum int {
    OFF_PRED,
    OFF_TEST,
    OFF_RESTORE,
    OFF_RETEST,
    OFF_REPAIR,
    OFF_LOCK
  } offline_point_e;

  typedef enum int {
    WINDOW_TEST,
    WINDOW_ABORT,
    WINDOW_RESTORE
  } pin_window_e;

  // The simulator's two-state start refuses a queue or table of this module
  // written from the class below when the module is not the top, so the test
  // steps write them through these functions.
  function automatic void push_request(int bank, dat_req_t req);
    directed[bank].push_back(req);
  endfunction

  function automatic void shadow_write(int bank, int way, int row, logic [DAT_BITS-1:0] word);
    shadow[key_of(bank, way, row)] = word;
  endfunction

  function automatic void skip_word(int bank, int way, int row);
    skip_check[key_of(bank, way, row)] = 1'b1;
  endfunction

  // Aborts, engine operations of bank 2, and the lock request of bank 1
  // while a stop is asserted, for the cases of limits written during a slice
  int unsigned abort_count;
  longint unsigned op_start;
  longint unsigned op_starts[$];
  longint unsigned op_ends[$];
  bit op_active;
  int unsigned req_under_stop;

  always @(posedge clk) begin
    if (rst_n && u_dut.abort_pulse_r) abort_count++;
  end

  always @(posedge clk) begin
    if (rst_n && cmd.op_valid && cmd.bank == 2) begin
      if (!op_active) op_start = cyc;
      op_active = 1'b1;
      if (port_rsp[2].done) begin
        op_starts.push_back(op_start);
        op_ends.push_back(cyc);
        op_active = 1'b0;
      end
    end else begin
      op_active = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && onl_stop && lock_req[1].req) req_under_stop++;
  end

  // Test steps are static tasks of a class, so that Verilator compiles each
  // body once rather than inlining it into every caller
  class online_steps;

    // Register access
    static task reg_access(input logic write, input logic [UNIT_REG_W-1:0] offset,
                           input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
      @(posedge clk);
      reg_req <= '{
          valid: 1'b1,
          write: write,
          addr: REG_ONL_BASE | REG_ADDR_W'(offset),
          wdata: wdata
      };
      do @(posedge clk); while (!reg_rsp.ack);
      rdata = reg_rsp.rdata;
      err   = reg_rsp.err;
      reg_req <= '0;
    endtask

    static task reg_write(input logic [UNIT_REG_W-1:0] offset, input logic [31:0] wdata);
      logic [31:0] rdata;
      logic err;
      reg_access(1'b1, offset, wdata, rdata, err);
      if (err) fail($sformatf("write of offset %0h refused", offset));
    endtask

    static task reg_read(input logic [UNIT_REG_W-1:0] offset, output logic [31:0] rdata);
      logic err;
      reg_access(1'b0, offset, '0, rdata, err);
      if (err) fail($sformatf("read of offset %0h refused", offset));
    endtask

    static task check_log();
      logic [31:0] word;
      int index;
      index = 0;
      forever begin
        reg_read(ONL_LOG, word);
        if (!word[31]) break;
        if (index >= expected_log.size()) begin
          fail($sformatf(
               "unexpected log entry kind %0d id %0d addr %0d", word[27:24], word[22:16], word[8:0]));
        end else if (word[31] != 1'b1 ||
                     word[27:24] != 4'(expected_log[index].kind) ||
                     int'(word[22:16]) != expected_log[index].id ||
                     int'(word[8:0]) != expected_log[index].addr) begin
          fail($sformatf(
               "log entry %0d: kind %0d id %0d addr %0d, expected %0d %0d %0d",
               index,
               word[27:24],
               word[22:16],
               word[8:0],
               expected_log[index].kind,
               expected_log[index].id,
               expected_log[index].addr
               ));
        end
        index++;
      end
      if (index < expected_log.size()) begin
        fail($sformatf("log held %0d entries, expected %0d", index, expected_log.size()));
      end
    endtask

    // Configuration and run control
    static task start_engine(int ids[$], int alg, int retry, int starve, int interval,
                             int timeout);
      logic [NUM_DAT_ARRAYS-1:0] mask;
      mask = '0;
      foreach (ids[i]) mask[ids[i]] = 1'b1;
      for (int w = 0; w < 4; w++) reg_write(ONL_MASK0 + 5'(w), mask[32*w+:32]);
      reg_write(ONL_INTERVAL, interval);
      reg_write(ONL_STARVE, starve);
      reg_write(ONL_RETRY, retry);
      reg_write(ONL_TIMEOUT, timeout);
      reg_write(ONL_CTRL, {29'd0, 2'(alg), 1'b1});
    endtask

    static task wait_slices(int count, int limit = 2_000_000);
      logic [31:0] word;
      longint unsigned start;
      start = cyc;
      do begin
        repeat (50) @(posedge clk);
        reg_read(ONL_SLICES, word);
      end while (int'(word[15:0]) < count && cyc - start < limit);
      if (int'(word[15:0]) < count)
        fail($sformatf("only %0d of %0d slices ended", word[15:0], count));
    endtask

    static task stop_engine();
      logic [31:0] word;
      reg_write(ONL_CTRL, 32'd0);
      do reg_read(ONL_STATUS, word); while (word[11]);
    endtask

    // Every word of the tested ways must hold its last functional write in
    // true polarity once the engine has stopped
    static task check_memory(int ids[$]);
      int bank;
      int way;
      int key;
      logic [DAT_BITS-1:0] word;
      foreach (ids[i]) begin
        bank = ids[i] / NUM_WAYS;
        way  = ids[i] % NUM_WAYS;
        if (REAL_BANK && bank == 0) begin
          check_front(bank, way);
          continue;
        end
        for (int r = 0; r < DEPTH; r++) begin
          key = key_of(bank, way, r);
          if (skip_check.exists(key) || !shadow.exists(key)) continue;
          word = mem_get(bank, way, mem_phys(bank, way, r));
          if (word !== shadow[key]) begin
            fail($sformatf("array %0d row %0d holds %h, last write %h", ids[i], r, word, shadow[key]
                 ));
          end
        end
      end
    endtask

    // The real bank port is filled and checked through its data port
    static task drain(int bank);
      while (directed[bank].size() != 0 || dat_req[bank].valid) @(posedge clk);
      repeat (2) @(posedge clk);
    endtask

    static task fill_front(int bank);
      dat_req_t req;
      for (int w = 0; w < NUM_WAYS; w++) begin
        for (int r = 0; r < DEPTH + 2; r++) begin
          req = '{
              valid: 1'b1,
              write: 1'b1,
              way: WAY_W'(w),
              addr: ROW_W'(r),
              wdata: {$urandom, $urandom, $urandom, $urandom}
          };
          push_request(bank, req);
        end
      end
      drain(bank);
    endtask

    static task check_front(int bank, int way);
      for (int r = 0; r < DEPTH; r++) begin
        push_request(bank, '{valid: 1'b1, write: 1'b0, way: WAY_W'(way), addr: ROW_W'(r),
                             wdata: '0});
      end
      drain(bank);
    endtask

    static task reset_all(int num_banks);
      rst_n <= 1'b0;
      func_en <= 1'b0;
      poweron_done <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
      fill_memory(num_banks);
      func_en <= 1'b1;
      poweron_done <= 1'b1;
      repeat (2) @(posedge clk);
      if (REAL_BANK) fill_front(0);
    endtask

    // Scenarios
    // A clean slice takes the prediction reads, the test reads and writes, and
    // one read-back per write, for every word
    static task run_clean(int alg);
      int ids[$] = '{3, 16 + 10, 32};
      int per_slice;
      logic [31:0] word;
      foreach (ids[i]) begin
        traffic_on[ids[i]/NUM_WAYS] = 1'b1;
        target_way[ids[i]/NUM_WAYS] = ids[i] % NUM_WAYS;
      end
      start_engine(ids, alg, 3, 2, 16, 1000);
      wait_slices(6);
      stop_engine();
      check_log();
      check_memory(ids);
      reg_read(ONL_SLICES, word);
      per_slice = DEPTH * (2 * reads_per_word(alg) + 2 * writes_per_word(alg));
      if (engine_ops != int'(word[15:0]) * per_slice || word[31:16] != 0) begin
        fail($sformatf(
             "%0d engine operations in %0d slices with %0d aborts, expected %0d a slice",
             engine_ops,
             word[15:0],
             word[31:16],
             per_slice
             ));
      end
      if (lock_requests != 0) fail("lock requested in a clean run");
    endtask

    static task hard_fault_case(int id, int row, fault_e kind, int bit_idx, log_kind_e outcome,
                                int spare);
      int bank = id / NUM_WAYS;
      int way = id % NUM_WAYS;
      int ids[$] = '{id};
      logic [DAT_BITS-1:0] word;
      word = shadow[key_of(bank, way, row)];
      // The fault agrees with the word now, so only the inverted word shows it
      if (REAL_BANK && bank == 0) begin
        if (kind == F_STUCK) void'(cnm_fault_pkg::add_stuck_at(id, row, bit_idx, word[bit_idx]));
        else void'(cnm_fault_pkg::add_transition(id, row, bit_idx, !word[bit_idx]));
      end else if (kind == F_STUCK) begin
        add_fault(F_STUCK, bank, way, row, bit_idx, word[bit_idx]);
      end else begin
        add_fault(F_TRANSITION, bank, way, row, bit_idx, !word[bit_idx]);
      end
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(outcome, id, row);
      check_log();
      if (outcome == LOG_REPAIRED) begin
        if (!image[id].spare[spare].valid || int'(image[id].spare[spare].row) != row ||
            !image[id].spare[spare].cand || image[id].spare[spare].fused) begin
          fail($sformatf("image spare %0d is %p", spare, image[id].spare[spare]));
        end
        if (repair_irqs != 1) fail($sformatf("%0d repair interrupts", repair_irqs));
        if (loads.size() != 1 || int'(loads[0].spare) != spare || loads[0].clear ||
            int'(loads[0].row) != row) begin
          fail($sformatf("entry loads %p", loads));
        end
        if (!(REAL_BANK && bank == 0) && mem_phys(bank, way, row) != DAT_ROWS + spare) begin
          fail("row not remapped to the spare");
        end
      end
      check_memory(ids);
    endtask

    static task check_aborts(int expected);
      logic [31:0] word;
      reg_read(ONL_SLICES, word);
      if (int'(word[31:16]) != expected)
        fail($sformatf("%0d aborts, expected %0d", word[31:16], expected));
    endtask

    // A fault that damages another word than the one the engine holds: the
    // hash locates the victim, and two equal retests make it hard
    static task victim_case(int id, int victim, int aggressor, fault_e kind);
      int bank = id / NUM_WAYS;
      int way = id % NUM_WAYS;
      int ids[$] = '{id};
      logic [DAT_BITS-1:0] word;
      if (kind == F_COUPLING) begin
        // Aggressor bit 0 rises on the first inverting write
        word = shadow[key_of(bank, way, aggressor)];
        word[0] = 1'b0;
        add_fault(F_COUPLING, bank, way, victim, 5, 0, aggressor);
      end else begin
        // The victim holds the aggressor's word, so the alias writes it inverted
        word = shadow[key_of(bank, way, aggressor)];
        shadow_write(bank, way, victim, word);
        mem_set(bank, way, victim, word);
        add_fault(F_ALIAS, bank, way, victim, 0, 0, aggressor);
      end
      shadow_write(bank, way, aggressor, word);
      mem_set(bank, way, aggressor, word);
      skip_word(bank, way, victim);
      avoid_row[bank] = victim;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_REPAIRED, id, victim);
      check_log();
      if (mem_phys(bank, way, victim) != DAT_ROWS) fail("victim row not on spare 0");
      check_memory(ids);
    endtask

    // A read that returns one bit inverted once, in the closing read element
    // of March C- (read 14 of the word: 5 prediction reads, then r, read-back
    // four times, then the last read)
    static task transient_case();
      int id = 16 + 14;
      int ids[$] = '{id};
      add_fault(F_TRANSIENT, 1, 14, 6, 77, 0, 0, 14);
      avoid_row[1]  = 6;
      traffic_on[1] = 1'b1;
      target_way[1] = 14;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_TRANSIENT, id, 6);
      check_log();
      if (loads.size() != 0 || repair_irqs != 0) fail("a transient was repaired");
      check_memory(ids);
    endtask

    // Snoops of one word right after each engine operation on it, so that
    // some land inside a read-invert-write and before a read-back
    static task snoop_case();
      int ids[$] = '{2};
      mon_bank = 0;
      mon_way = 2;
      mon_word = 5;
      snoop_after_op = 1'b1;
      traffic_on[0] = 1'b1;
      target_way[0] = 2;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(2);
      stop_engine();
      check_log();
      check_aborts(0);
      if (mid_rmw < 8 || mid_readback < 8) begin
        fail($sformatf(
             "only %0d reads inside a read-invert-write and %0d before a read-back",
             mid_rmw,
             mid_readback
             ));
      end
      check_memory(ids);
    endtask

    // A write hit when the first element has inverted half the way, and in
    // the restore a write to the word just read for its write-back: once, or
    // to every inverted word the restore reads (R16)
    static task write_half_case(bit storm);
      int ids[$] = '{16};
      mon_bank = 1;
      mon_way = 0;
      half_hit_word = 3;
      restore_hit_word = storm ? RESTORE_HIT_ALL : 5;
      traffic_on[1] = 1'b1;
      target_way[1] = 0;
      start_engine(ids, 2, 2, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      check_log();
      check_aborts(1);
      if (!half_hit_done || restore_hits == 0) fail("a directed write was not issued");
      if (storm && restore_hits < DEPTH / 2)
        fail($sformatf("%0d writes into the restore", restore_hits));
      if (restores != 1) fail($sformatf("%0d restores, expected 1", restores));
      check_memory(ids);
    endtask

    // March B with a snoop after every engine operation on one word and a
    // write hit after operation offset + attempt. The test pass holds 26
    // operations on a word (6 reads, 10 writes, 10 read-backs), so attempts
    // abort until that count or the retry limit of 15 is reached.
    static task marchb_case(int offset);
      int ids[$] = '{32 + 6};
      int aborts;
      mon_bank = 2;
      mon_way = 6;
      mon_word = 4;
      snoop_after_op = 1'b1;
      hit_at = offset;
      hit_step = 1;
      traffic_on[2] = 1'b1;
      target_way[2] = 6;
      start_engine(ids, 3, 15, 2, 16, 100000);
      wait_slices(1);
      stop_engine();
      aborts = (26 - offset < 15) ? 26 - offset : 15;
      check_log();
      check_aborts(aborts);
      if (lock_requests != ((aborts == 15) ? 1 : 0))
        fail($sformatf("%0d lock requests", lock_requests));
      check_memory(ids);
    endtask

    // A hard fault in the monitored word with a read of it after every engine
    // operation, so that reads land between the engine's write over the bad
    // cell and the read-back that finds it. The window opens in the test pass
    // (stuck bit), in the test pass with a write hit to the next word before
    // the read-back, or in the restore that follows a write hit elsewhere
    // (a bit that cannot go back to its true value).
    static task pin_window_case(pin_window_e where);
      int bank = 1;
      int way = 5;
      int row = 7;
      int bit_idx = 17;
      int id = bank * NUM_WAYS + way;
      int ids[$] = '{id};
      logic [DAT_BITS-1:0] word;
      word = shadow[key_of(bank, way, row)];
      if (where == WINDOW_RESTORE) begin
        add_fault(F_TRANSITION, bank, way, row, bit_idx, word[bit_idx]);
      end else begin
        add_fault(F_STUCK, bank, way, row, bit_idx, word[bit_idx]);
      end
      mon_bank = bank;
      mon_way = way;
      mon_word = row;
      snoop_after_op = 1'b1;
      snoop_in_restore = 1'b1;
      if (where != WINDOW_TEST) begin
        // Only the first attempt takes the hit: after the inverting write
        // (operation 1) or after its read-back (operation 2)
        hit_other = 1'b1;
        hit_at = (where == WINDOW_ABORT) ? 1 : 2;
        hit_step = 1000;
      end
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine(ids, 2, 3, 8, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_REPAIRED, id, row);
      check_log();
      check_aborts((where == WINDOW_TEST) ? 0 : 1);
      if (window_reads == 0) fail("no read landed between an engine write and its read-back");
      if (mem_phys(bank, way, row) != DAT_ROWS) fail("row not remapped to spare 0");
      check_memory(ids);
    endtask

    // A write hit while the engine's write to the word is waiting for the
    // port, at each of the ten writes of March B in turn
    static task pending_hit_case();
      int ids[$] = '{32 + 6};
      mon_bank = 2;
      mon_way = 6;
      mon_word = 4;
      hit_pending = 1'b1;
      hit_at = 0;
      target_way[2] = 6;
      start_engine(ids, 3, 15, 2, 16, 100000);
      wait_slices(1);
      stop_engine();
      check_log();
      check_aborts(10);
      if (blocked_writes < 10) fail($sformatf("only %0d engine writes blocked", blocked_writes));
      check_memory(ids);
    endtask

    // A write hit in every element of the test pass in turn, one per attempt.
    // ONL_RETRY equals the element count, so the attempt after the last hit
    // waits for the lock and then runs clean under it.
    static task element_hits_case(int alg);
      int id = 48 + 11;
      int ids[$] = '{id};
      cnm_ref_online_pkg::slice_elem_t elems[MAX_ELEMS];
      int reads;
      int writes;
      int expected[$];
      logic [31:0] word;

      elem_count = cnm_ref_online_pkg::slice_elements(alg, elems);
      for (int e = 0; e < elem_count; e++) elem_down[e] = elems[e].down;
      cnm_ref_online_pkg::slice_op_counts(alg, reads, writes);
      reads = reads / DAT_ROWS;
      writes = writes / DAT_ROWS;

      mon_bank = id / NUM_WAYS;
      mon_way = id % NUM_WAYS;
      elem_hits = 1'b1;
      traffic_on[mon_bank] = 1'b1;
      target_way[mon_bank] = mon_way;
      start_engine(ids, alg, elem_count, 2, 16, 100000);
      wait_slices(1);
      stop_engine();

      $display("hits in elements %p at pointers %p", hit_elements, hit_pointers);
      $display("prediction reads by attempt %p, %0d operations under the lock", attempt_reads,
               locked_ops);

      // Nothing logged, and the slice ended once with every hit counted
      check_log();
      check_aborts(elem_count);
      reg_read(ONL_SLICES, word);
      if (word[15:0] != 16'd1) fail($sformatf("%0d slices ended", word[15:0]));
      reg_read(ONL_COUNTS, word);
      if (word != 0) fail($sformatf("COUNTS %h after a clean slice", word));

      // One hit in each element, in order
      for (int e = 0; e < elem_count; e++) expected.push_back(e);
      if (hit_elements != expected) begin
        fail($sformatf("hits taken in elements %p, expected %p", hit_elements, expected));
      end
      if (restores != elem_count) fail($sformatf("%0d restores, expected %0d", restores, elem_count));

      // Every attempt starts with a full prediction pass
      if (attempt_reads.size() != elem_count + 1) begin
        fail($sformatf("%0d attempts, expected %0d", attempt_reads.size(), elem_count + 1));
      end
      foreach (attempt_reads[i]) begin
        if (attempt_reads[i] != DEPTH * reads) begin
          fail($sformatf("attempt %0d: %0d prediction reads", i, attempt_reads[i]));
        end
      end

      // The locked attempt is a whole clean run
      if (lock_requests != 1) fail($sformatf("%0d lock requests", lock_requests));
      if (locked_ops != DEPTH * (2 * reads + 2 * writes)) begin
        fail($sformatf("%0d engine operations under the lock", locked_ops));
      end
      if (restore_checks != elem_count + 2) fail($sformatf("%0d restore checks", restore_checks));
      check_memory(ids);
    endtask

    // Random write hits on the way under test, several slices
    static task random_hits_case();
      int ids[$] = '{5, 16 + 5};
      logic [31:0] word;
      traffic_on[0] = 1'b1;
      traffic_on[1] = 1'b1;
      target_way[0] = 5;
      target_way[1] = 5;
      target_writes = 1'b1;
      pct_write = 10;
      start_engine(ids, 2, 4, 3, 16, 100000);
      wait_slices(6);
      stop_engine();
      check_log();
      reg_read(ONL_SLICES, word);
      if (word[31:16] == 0 || lock_requests == 0) begin
        fail($sformatf("%0d aborts and %0d lock requests", word[31:16], lock_requests));
      end
      check_memory(ids);
    endtask

    // Soft repair where the first free spare fails its test
    static task spare_fault_case();
      int bank = REAL_BANK ? 0 : 3;
      int id = bank * NUM_WAYS + 3;
      int ids[$] = '{id};
      logic [DAT_BITS-1:0] word;
      word = shadow[key_of(bank, 3, 7)];
      if (REAL_BANK) begin
        void'(cnm_fault_pkg::add_stuck_at(id, 7, 17, word[17]));
        void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS, 40, 1'b0));
      end else begin
        add_fault(F_STUCK, bank, 3, 7, 17, word[17]);
        add_fault(F_STUCK, bank, 3, DAT_ROWS, 40, 0);
      end
      traffic_on[bank] = 1'b1;
      target_way[bank] = 3;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_REPAIRED, id, 7);
      check_log();
      if (image[id].spare[0].valid || !image[id].retired[0] || !image[id].spare[0].cand) begin
        fail($sformatf("failed spare not retired: %p", image[id]));
      end
      if (image[id].spare[1] != '{valid: 1'b1, row: 9'd7, fused: 1'b0, cand: 1'b1}) begin
        fail($sformatf("spare 1 is %p", image[id].spare[1]));
      end
      if (loads.size() != 2 || loads[0].spare != 0 || loads[0].clear || loads[1].spare != 1 ||
          !loads[1].clear || loads[1].clear_spare != 0) begin
        fail($sformatf("%0d entry loads, %p", loads.size(), loads));
      end
      if (!REAL_BANK && mem_phys(bank, 3, 7) != DAT_ROWS + 1) fail("row 7 not on spare 1");
      check_memory(ids);
    endtask

    // A fused row whose spare fails in the field moves to another spare
    static task respare_case();
      int id = 32 + 12;
      int ids[$] = '{id};
      logic [DAT_BITS-1:0] word;
      image[id].spare[0] = '{valid: 1'b1, row: 9'd7, fused: 1'b1, cand: 1'b0};
      mem_spare(2, 12, 0, 1'b1, 7);
      word = shadow[key_of(2, 12, 7)];
      mem_set(2, 12, DAT_ROWS, word);
      add_fault(F_STUCK, 2, 12, DAT_ROWS, 9, word[9]);
      traffic_on[2] = 1'b1;
      target_way[2] = 12;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_REPAIRED, id, 7);
      check_log();
      if (!image[id].retired[0] || !image[id].spare[0].cand || !image[id].spare[0].fused) begin
        fail($sformatf("old spare not retired: %p", image[id]));
      end
      if (image[id].spare[1] != '{valid: 1'b1, row: 9'd7, fused: 1'b0, cand: 1'b1}) begin
        fail($sformatf("spare 1 is %p", image[id].spare[1]));
      end
      if (loads.size() != 1 || loads[0].spare != 1 || !loads[0].clear || loads[0].clear_spare != 0) begin
        fail($sformatf("%0d entry loads, %p", loads.size(), loads));
      end
      if (mem_phys(2, 12, 7) != DAT_ROWS + 1) fail("row 7 not on spare 1");
      check_memory(ids);
    endtask

    // Every spare already holds another row
    static task no_spare_case();
      int id = 16 + 7;
      int ids[$] = '{id};
      img_entry_t original;
      logic [DAT_BITS-1:0] word;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        image[id].spare[i] = '{valid: 1'b1, row: 9'(100 + i), fused: 1'b1, cand: 1'b0};
        mem_spare(1, 7, i, 1'b1, 100 + i);
      end
      original = image[id];
      word = shadow[key_of(1, 7, 7)];
      add_fault(F_STUCK, 1, 7, 7, 3, word[3]);
      traffic_on[1] = 1'b1;
      target_way[1] = 7;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_UNREPAIRABLE, id, 7);
      check_log();
      if (loads.size() != 0 || image[id] != original || repair_irqs != 0)
        fail("repair without a spare");
      if (error_irqs != 1) fail($sformatf("%0d error interrupts", error_irqs));
      check_memory(ids);
    endtask

    static task all_spares_fail_case(bit on_spare);
      int bank = REAL_BANK ? 0 : 2;
      int way = 9;
      int id = bank * NUM_WAYS + way;
      int row = 7;
      int ids[$] = '{id};
      int tried[$];
      int last;
      img_entry_t original;
      img_entry_t expected;
      entry_load_t want;
      logic [DAT_BITS-1:0] word;
      word = shadow[key_of(bank, way, row)];
      if (REAL_BANK) begin
        void'(cnm_fault_pkg::add_stuck_at(id, row, 17, word[17]));
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          void'(cnm_fault_pkg::add_stuck_at(id, DAT_ROWS + i, 40, 1'b0));
          tried.push_back(i);
        end
      end else if (on_spare) begin
        image[id].spare[0] = '{valid: 1'b1, row: 9'(row), fused: 1'b1, cand: 1'b0};
        mem_spare(bank, way, 0, 1'b1, row);
        mem_set(bank, way, DAT_ROWS, word);
        add_fault(F_STUCK, bank, way, DAT_ROWS, 9, word[9]);
        for (int i = 1; i < NUM_SPARE_ROWS; i++) begin
          add_fault(F_STUCK, bank, way, DAT_ROWS + i, 40, 0);
          tried.push_back(i);
        end
      end else begin
        for (int i = 0; i < NUM_SPARE_ROWS; i += 2) begin
          image[id].spare[i] = '{valid: 1'b1, row: 9'(100 + i), fused: 1'b1, cand: 1'b0};
          mem_spare(bank, way, i, 1'b1, 100 + i);
        end
        add_fault(F_STUCK, bank, way, row, 17, word[17]);
        for (int i = 1; i < NUM_SPARE_ROWS; i += 2) begin
          add_fault(F_STUCK, bank, way, DAT_ROWS + i, 40, 0);
          tried.push_back(i);
        end
      end
      original = image[id];
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine(ids, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_UNREPAIRABLE, id, row);
      check_log();

      // Loads: each spare tried in turn, then the collar put back
      last = tried[tried.size()-1];
      if (loads.size() != tried.size() + 1) begin
        fail($sformatf("%0d entry loads, expected %0d: %p", loads.size(), tried.size() + 1, loads));
      end else begin
        foreach (tried[k]) begin
          want = '{valid: 1'b1, bank: 3'(bank), way: 4'(way), spare: 2'(tried[k]), row: 9'(row),
                   clear: (k > 0) || on_spare, clear_spare: (k > 0) ? 2'(tried[k-1]) : 2'd0,
                   to_spare: 1'b0, map_load: 1'b0, map: '0};
          if (loads[k] != want) fail($sformatf("load %0d is %p, expected %p", k, loads[k], want));
        end
        want = '{valid: 1'b1, bank: 3'(bank), way: 4'(way), spare: on_spare ? 2'd0 : 2'(last),
                 row: 9'(row), clear: 1'b1, clear_spare: 2'(last), to_spare: 1'b0, map_load: 1'b0,
                 map: '0};
        if (!on_spare) want.row = loads[tried.size()].row;
        if (loads[tried.size()] != want) begin
          fail($sformatf("closing load is %p, expected %p", loads[tried.size()], want));
        end
      end

      // Image: the spares tried are retired candidates, the rest unchanged
      expected = original;
      foreach (tried[k]) begin
        expected.retired[tried[k]] = 1'b1;
        expected.spare[tried[k]].cand = 1'b1;
      end
      if (image[id] != expected) fail($sformatf("image %p, expected %p", image[id], expected));

      // The collar's remap matches the image
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        bit want_valid;
        want_valid = image[id].spare[i].valid && !image[id].retired[i];
        if (collar_valid(bank, way, i) !== want_valid ||
            (want_valid && collar_row(bank, way, i) != int'(image[id].spare[i].row))) begin
          fail($sformatf("collar entry %0d valid %0d row %0d, image %p", i, collar_valid(bank, way, i),
                         collar_row(bank, way, i), image[id]));
        end
      end
      if (!(REAL_BANK && bank == 0) && mem_phys(bank, way, row) != (on_spare ? DAT_ROWS : row)) begin
        fail($sformatf("row %0d reads physical row %0d", row, mem_phys(bank, way, row)));
      end

      // The log entry comes once the ports use the final entries
      if (error_irq_cycle < last_load_cycle + 2) begin
        fail($sformatf("error event in cycle %0d, closing load in %0d", error_irq_cycle, last_load_cycle));
      end
      if (repair_irqs != 0 || error_irqs != 1) begin
        fail($sformatf("%0d repair and %0d error interrupts", repair_irqs, error_irqs));
      end
      check_memory(ids);
    endtask

    // The way lock never comes for a repair: the engine logs the timeout with
    // the address, and the repair writes the image entry back as it read it,
    // which releases the image for fuse programming
    static task repair_lock_timeout_case();
      int id = 48 + 4;
      int ids[$] = '{id};
      img_entry_t original;
      logic [DAT_BITS-1:0] word;
      image[id].spare[2] = '{valid: 1'b1, row: 9'd3, fused: 1'b1, cand: 1'b0};
      mem_spare(3, 4, 2, 1'b1, 3);
      mem_set(3, 4, DAT_ROWS + 2, shadow[key_of(3, 4, 3)]);
      original = image[id];
      word = shadow[key_of(3, 4, 7)];
      add_fault(F_STUCK, 3, 4, 7, 3, word[3]);
      traffic_on[3] = 1'b1;
      target_way[3] = 4;
      grant_on[3] = 1'b0;
      start_engine(ids, 2, 15, 2, 16, 60);
      wait_slices(1);
      stop_engine();
      expect_log(LOG_LOCK_TIMEOUT, id, 7);
      check_log();
      if (image[id] != original) fail($sformatf("image %p, expected %p", image[id], original));
      if (img_writes != 1) fail($sformatf("%0d image writes, expected the one release", img_writes));
      if (loads.size() != 0 || repair_irqs != 0) fail("a load or repair without the lock");
      if (lock_requests != 1) fail($sformatf("%0d lock requests", lock_requests));
      check_memory(ids);
    endtask

    // A hard fault found under the lock while fuse programming is busy. The
    // lock is given back while the image read waits, and the repair takes it
    // again once programming ends.
    static task repair_fuse_wait_case();
      int id = 32 + 7;
      int ids[$] = '{id};
      longint unsigned start;
      logic [DAT_BITS-1:0] word;
      word = shadow[key_of(2, 7, 7)];
      add_fault(F_STUCK, 2, 7, 7, 3, word[3]);
      traffic_on[2] = 1'b1;
      target_way[2] = 7;
      fuse_busy = 1'b1;
      start_engine(ids, 2, 0, 2, 16, 1000);
      start = cyc;
      while (u_dut.state_r != ONL_REPAIR && cyc - start < 2_000_000) @(posedge clk);
      if (u_dut.state_r != ONL_REPAIR) fail("no soft repair started");
      repeat (400) @(posedge clk);
      if (u_dut.state_r != ONL_REPAIR) fail("repair went on while fuse programming was busy");
      if (lock_req[2].req || lock_gnt[2]) fail("way lock held while the repair waits for programming");
      if (lock_requests != 1) fail($sformatf("%0d lock requests before programming ended", lock_requests));
      @(negedge clk);
      fuse_busy = 1'b0;
      wait_slices(1);
      stop_engine();
      expect_log(LOG_REPAIRED, id, 7);
      check_log();
      if (lock_requests != 2) fail($sformatf("%0d lock requests, expected 2", lock_requests));
      if (repair_irqs != 1) fail($sformatf("%0d repair interrupts", repair_irqs));
      if (loads.size() != 1 || loads[0].spare != 0 || loads[0].clear || int'(loads[0].row) != 7) begin
        fail($sformatf("entry loads %p", loads));
      end
      if (!image[id].spare[0].valid || int'(image[id].spare[0].row) != 7 || !image[id].spare[0].cand) begin
        fail($sformatf("image spare 0 is %p", image[id].spare[0]));
      end
      if (mem_phys(2, 7, 7) != DAT_ROWS) fail("row 7 not remapped to spare 0");
      check_memory(ids);
    endtask

    // Reset, or an offline operation, in the middle of a test pass
    static task interrupt_case(bit offline);
      int id = offline ? 16 + 1 : 9;
      int bank = id / NUM_WAYS;
      int ids[$] = '{id};
      logic [31:0] word;
      mon_bank = bank;
      mon_way = id % NUM_WAYS;
      mon_word = 0;
      traffic_on[bank] = 1'b1;
      target_way[bank] = id % NUM_WAYS;
      start_engine(ids, 2, 3, 2, offline ? 3000 : 16, 1000);
      wait (in_test);
      repeat (40) @(posedge clk);
      if (offline) begin
        func_en <= 1'b0;
      end else begin
        rst_n <= 1'b0;
        func_en <= 1'b0;
        poweron_done <= 1'b0;
      end
      repeat (6) begin
        @(posedge clk);
        if (dat_ready[bank] || lock_req[bank].req) fail("port ready or lock held while taken over");
      end
      // A request in the first cycle after the reset must wait for the flow
      push_request(bank, '{valid: 1'b1, write: 1'b0, way: 4'(id % NUM_WAYS), addr: '0,
                           wdata: '0});
      rst_n <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      if (dat_ready[bank]) fail("port ready in the first cycle after the takeover");
      repeat (10) @(posedge clk);
      fill_memory(4);
      func_en <= 1'b1;
      poweron_done <= 1'b1;
      repeat (3) @(posedge clk);
      if (offline) begin
        // The offline operation cleared the initialized vector
        do begin
          repeat (20) @(posedge clk);
          reg_read(ONL_LOG_STATUS, word);
        end while (word[3:0] == 0);
        expect_log(LOG_NOT_INIT, id, 0);
        reg_write(ONL_INIT0, 32'(1) << id);
        wait_slices(2);
      end else begin
        start_engine(ids, 2, 3, 2, 16, 1000);
        wait_slices(1);
      end
      stop_engine();
      check_log();
      check_memory(ids);
    endtask

    static task lock_timeout_case();
      int id = 32 + 2;
      int ids[$] = '{id};
      traffic_on[2] = 1'b1;
      target_way[2] = 2;
      grant_on[2]   = 1'b0;
      start_engine(ids, 2, 0, 2, 100, 40);
      wait_slices(1);
      grant_on[2] = 1'b1;
      grant_delay = 39;
      wait_slices(2);
      grant_delay = 5;
      wait_slices(3);
      stop_engine();
      expect_log(LOG_LOCK_TIMEOUT, id, 0);
      expect_log(LOG_LOCK_TIMEOUT, id, 0);
      check_log();
      if (req_cycles.size() < 3 || req_cycles[0] != 40 || req_cycles[1] != 40 ||
          req_cycles[2] <= 40) begin
        fail($sformatf("lock request lengths %p", req_cycles));
      end
      if (gnt_crossed != 1) fail($sformatf("%0d grants crossed a release", gnt_crossed));
      check_memory(ids);
    endtask

    // Offline command while a slice runs. The testbench plays the scheduler:
    // it holds the stop until the engine leaves its slice and takes the ports
    // in the next cycle. The ports must keep serving traffic meanwhile.
    static task offline_command(bit reload, int bank, output int unsigned stop_cycles);
      int unsigned reads_before;
      bit ready_before;
      reads_before = reads_taken[bank];
      stop_cycles  = 0;
      ready_before = 1'b1;
      @(posedge clk);
      onl_reload <= reload;
      onl_stop   <= 1'b1;
      do begin
        @(negedge clk);
        stop_cycles++;
        if (!dat_ready[bank] && !ready_before) begin
          fail("data port not ready two cycles in a row while the slice is ended");
        end
        ready_before = dat_ready[bank];
        if (stop_cycles > 20_000) begin
          fail("engine did not end its slice");
          break;
        end
      end while (!onl_idle);
      @(posedge clk);
      func_en  <= 1'b0;
      onl_stop <= 1'b0;
      if (stop_cycles > 20 && reads_taken[bank] == reads_before) begin
        fail("no functional read taken while the slice was ended");
      end
      repeat (4) @(posedge clk);
      if (lock_req[bank].req) fail("lock request held after the slice ended");
    endtask

    // Each point of the slice in turn: prediction pass (RUN), test pass,
    // restore after a write hit, retest of a hard fault (RELOAD), soft repair
    // (RUN) and the wait for the lock (RELOAD). Afterwards every word of the
    // way must hold its last functional write, and a RELOAD must leave the
    // initialized vector as it was.
    static task offline_case(offline_point_e point);
      int id;
      int bank;
      int way;
      int ids[$];
      bit reload;
      int unsigned stop_cycles;
      logic [31:0] slices_before;
      logic [31:0] word;
      logic [DAT_BITS-1:0] data;

      id = (point == OFF_REPAIR || point == OFF_RETEST) ? 16 + 5 : 32 + 9;
      bank = id / NUM_WAYS;
      way = id % NUM_WAYS;
      ids = '{id};
      reload = (point != OFF_PRED && point != OFF_REPAIR);
      mon_bank = bank;
      mon_way = way;
      mon_word = 0;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;

      if (point == OFF_REPAIR || point == OFF_RETEST) begin
        data = shadow[key_of(bank, way, 7)];
        add_fault(F_STUCK, bank, way, 7, 17, data[17]);
      end
      if (point == OFF_RESTORE) begin
        half_hit_word = 3;
      end
      if (point == OFF_LOCK) begin
        grant_on[bank] = 1'b0;
      end

      start_engine(ids, 2, (point == OFF_LOCK) ? 0 : 3, 2, 3000, 100000);
      case (point)
        OFF_PRED: wait (u_dut.state_r == ONL_PRED);
        OFF_TEST: wait (in_test);
        OFF_RESTORE: wait (u_dut.state_r == ONL_RESTORE);
        OFF_RETEST: wait (u_dut.run_r == 2'd2 && u_dut.state_r == ONL_TEST);
        OFF_REPAIR: wait (u_dut.state_r == ONL_REPAIR);
        default: wait (lock_req[bank].req);
      endcase
      case (point)
        OFF_PRED: repeat (60) @(posedge clk);
        OFF_TEST, OFF_RETEST: repeat (300) @(posedge clk);
        OFF_RESTORE: repeat (12) @(posedge clk);
        OFF_REPAIR: repeat (3) @(posedge clk);
        default: repeat (20) @(posedge clk);
      endcase
      reg_read(ONL_SLICES, slices_before);
      offline_command(reload, bank, stop_cycles);
      $display("slice ended %0d cycles after the command", stop_cycles);

      // The slice ended on its own terms
      if (point == OFF_REPAIR) expect_log(LOG_REPAIRED, id, 7);
      check_log();
      reg_read(ONL_SLICES, word);
      if (word[15:0] != slices_before[15:0] + 16'd1) begin
        fail($sformatf("%0d slices ended, expected %0d", word[15:0], slices_before[15:0] + 1));
      end
      check_aborts((point == OFF_RESTORE) ? 1 : 0);
      if (point == OFF_TEST && restores != 1) fail($sformatf("%0d restores, expected 1", restores));
      if (point == OFF_REPAIR && mem_phys(bank, way, 7) != DAT_ROWS) fail("row 7 not on spare 0");
      if (point != OFF_REPAIR && loads.size() != 0) fail("a stopped slice loaded a spare");
      check_memory(ids);

      // The initialized vector after the command
      reg_read(ONL_INIT0 + 5'(id / 32), word);
      if (word[id%32] != reload) begin
        fail($sformatf(
             "initialized bit of array %0d is %0d after a %s",
             id,
             word[id%32],
             reload ? "RELOAD" : "RUN"
             ));
      end

      // Ports back. A RELOAD kept the contents, a RUN rewrote them.
      traffic_on[bank] = 1'b0;
      grant_on[bank]   = 1'b1;
      if (!reload) fill_memory(4);
      repeat (4) @(posedge clk);
      func_en <= 1'b1;
      repeat (4) @(posedge clk);
      stop_engine();
      if (reload) check_memory(ids);
    endtask

    // A command accepted in the very cycle the interval ends. The engine is
    // idle in that cycle, so the command takes the ports in the next one, and
    // the engine must not take the array.
    static task offline_accept_case();
      int id = 16 + 9;
      int ids[$] = '{id};
      logic [31:0] slices_before;
      logic [31:0] word;
      bit taken;
      traffic_on[id / NUM_WAYS] = 1'b1;
      target_way[id / NUM_WAYS] = id % NUM_WAYS;
      start_engine(ids, 2, 3, 2, 2000, 100000);
      wait_slices(1);
      reg_read(ONL_SLICES, slices_before);
      do @(negedge clk);
      while (!(u_dut.state_r == ONL_WAIT && u_dut.cfg.mask[u_dut.cand_r] &&
               u_dut.interval_cnt_r >= u_dut.cfg.interval));
      if (!onl_idle) fail("engine in a slice at the end of the interval");
      onl_hold = 1'b1;
      onl_reload = 1'b1;
      @(posedge clk);
      func_en <= 1'b0;
      @(negedge clk);
      onl_hold = 1'b0;
      taken = !onl_idle || u_dut.log_valid_r;
      if (taken) fail("array taken in the cycle the command was accepted");
      repeat (20) @(negedge clk);
      if (!onl_idle || lock_req[id / NUM_WAYS].req) fail("engine active while the command runs");
      traffic_on[id / NUM_WAYS] = 1'b0;
      repeat (4) @(posedge clk);
      func_en <= 1'b1;
      onl_reload <= 1'b0;
      repeat (4) @(posedge clk);
      stop_engine();
      check_log();
      reg_read(ONL_SLICES, word);
      if (word[15:0] != slices_before[15:0]) begin
        fail($sformatf("%0d slices ended, expected %0d", word[15:0], slices_before[15:0]));
      end
      check_memory(ids);
    endtask

    // Register block: reset values, a bad offset, stored limits, the log
    // FIFO with its loss count, counters and the initialized vector
    static task regs_case();
      logic [31:0] word;
      logic err;
      int ids[$];
      reg_read(ONL_CTRL, word);
      if (word != 32'h4) fail($sformatf("CTRL reset %h", word));
      reg_read(ONL_MASK0 + 5'd2, word);
      if (word != '1) fail($sformatf("MASK2 reset %h", word));
      reg_read(ONL_INTERVAL, word);
      if (word != 4096) fail($sformatf("INTERVAL reset %0d", word));
      reg_read(ONL_STARVE, word);
      if (word != 4) fail($sformatf("STARVE reset %0d", word));
      reg_read(ONL_RETRY, word);
      if (word != 3) fail($sformatf("RETRY reset %0d", word));
      reg_read(ONL_TIMEOUT, word);
      if (word != 32'h10_0000) fail($sformatf("TIMEOUT reset %h", word));
      reg_read(ONL_INIT0 + 5'd3, word);
      if (word != '1) fail($sformatf("INIT3 after the power-on flow %h", word));
      reg_access(1'b0, 5'h0F, '0, word, err);
      if (!err) fail("offset 0x0F answered");
      reg_access(1'b1, 5'h1F, 32'h1, word, err);
      if (!err) fail("write of offset 0x1F answered");
      reg_write(ONL_STARVE, 0);
      reg_read(ONL_STARVE, word);
      if (word != 1) fail($sformatf("STARVE 0 reads %0d", word));
      reg_write(ONL_STATUS, '1);
      reg_read(ONL_STATUS, word);
      if (word != 0) fail($sformatf("STATUS after a write %h", word));

      // Ten arrays not initialized: the first eight entries stay in the log
      for (int i = 0; i < 4; i++) reg_write(ONL_INIT0 + 5'(i), 0);
      for (int i = 0; i < 10; i++) ids.push_back(i);
      start_engine(ids, 2, 3, 2, 4, 1000);
      repeat (400) @(posedge clk);
      stop_engine();
      for (int i = 0; i < 8; i++) expect_log(LOG_NOT_INIT, i, 0);
      reg_read(ONL_LOG_STATUS, word);
      if (word[3:0] != 8 || word[15:8] < 2) fail($sformatf("LOG_STATUS %h", word));
      reg_read(ONL_COUNTS, word);
      if (word[31:24] < 10 || int'(word[31:24]) != error_irqs) begin
        fail($sformatf("COUNTS %h with %0d error interrupts", word, error_irqs));
      end
      check_log();
      reg_write(ONL_COUNTS, 0);
      reg_write(ONL_LOG_STATUS, 0);
      reg_read(ONL_COUNTS, word);
      if (word != 0) fail($sformatf("COUNTS after clearing %h", word));
      reg_read(ONL_LOG_STATUS, word);
      if (word != 0) fail($sformatf("LOG_STATUS after clearing %h", word));
      registers_checked = 1'b1;
    endtask

    // Limits written during a slice, and a stop while the engine waits for
    // the lock with a pinned word

    static task wait_pass();
      wait (u_dut.state_r == ONL_PRED || u_dut.state_r == ONL_TEST);
      repeat (8) @(posedge clk);
    endtask

    // One directed write hit on the way under test during a pass
    static task hit_pass(int bank, int way);
      int unsigned aborts_before;
      dat_req_t req;
      aborts_before = abort_count;
      wait_pass();
      req = '{
          valid: 1'b1,
          write: 1'b1,
          way: WAY_W'(way),
          addr: ROW_W'($urandom_range(DEPTH - 1)),
          wdata: {$urandom, $urandom, $urandom, $urandom}
      };
      push_request(bank, req);
      wait (abort_count != aborts_before);
    endtask

    static task check_lock_requests(int expected, string when);
      if (lock_requests != expected) begin
        fail($sformatf("%0d lock requests %s, expected %0d", lock_requests, when, expected));
      end
    endtask

    // ONL_RETRY lowered below the aborts already counted, then raised. The
    // attempt after the next abort waits for the lock in the first slice, and
    // in the second the lock waits for the raised count.
    static task mid_retry_case();
      int id = 32 + 3;
      int ids[$] = '{id};
      int bank = id / NUM_WAYS;
      int way = id % NUM_WAYS;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine(ids, 2, 4, 4, 200, 100000);

      hit_pass(bank, way);
      hit_pass(bank, way);
      wait_pass();
      reg_write(ONL_RETRY, 1);
      check_lock_requests(0, "after the retry limit was lowered");
      hit_pass(bank, way);
      wait (lock_req[bank].req);
      if (abort_count != 3)
        fail($sformatf("lock requested after %0d aborts, expected 3", abort_count));
      wait_slices(1);
      check_aborts(3);
      check_lock_requests(1, "in the first slice");

      wait_pass();
      reg_write(ONL_RETRY, 3);
      hit_pass(bank, way);
      hit_pass(bank, way);
      wait_pass();
      check_lock_requests(1, "after two aborts under the raised limit");
      hit_pass(bank, way);
      wait (lock_req[bank].req);
      if (abort_count != 6)
        fail($sformatf("lock requested after %0d aborts, expected 6", abort_count));
      wait_slices(2);
      check_aborts(6);
      check_lock_requests(2, "in the second slice");
      stop_engine();
      check_log();
      check_memory(ids);
    endtask

    // ONL_TIMEOUT written while the engine waits for the lock: lowered below
    // the time already waited, raised, and lowered to a value still ahead
    static task mid_timeout_case();
      int id = 32 + 6;
      int ids[$] = '{id};
      longint unsigned rise;
      longint unsigned ack;
      traffic_on[2] = 1'b1;
      target_way[2] = 6;
      grant_on[2]   = 1'b0;
      start_engine(ids, 2, 0, 4, 2000, 1000);

      wait (lock_req[2].req);
      rise = cyc;
      repeat (200) @(posedge clk);
      reg_write(ONL_TIMEOUT, 50);
      ack = cyc;
      wait (!lock_req[2].req);
      if (cyc - ack > 3) begin
        fail($sformatf("request dropped %0d cycles after the timeout was lowered", cyc - ack));
      end
      if (cyc - rise > 260) fail($sformatf("request held %0d cycles", cyc - rise));
      wait_slices(1);

      wait (lock_req[2].req);
      repeat (10) @(posedge clk);
      reg_write(ONL_TIMEOUT, 300);
      wait_slices(2);

      wait (lock_req[2].req);
      repeat (20) @(posedge clk);
      reg_write(ONL_TIMEOUT, 120);
      wait_slices(3);

      if (req_cycles.size() != 3 || req_cycles[1] != 300 || req_cycles[2] != 120) begin
        fail($sformatf("lock request lengths %p, expected 300 and 120", req_cycles));
      end
      grant_on[2] = 1'b1;
      stop_engine();
      repeat (3) expect_log(LOG_LOCK_TIMEOUT, id, 0);
      check_log();
      check_memory(ids);
    endtask

    // ONL_STARVE lowered and raised in mid-slice under reads in every cycle,
    // so the engine gets only stolen cycles. Each operation must wait the
    // interval in force while it waits.
    static task check_op_waits(string phase, longint unsigned from, longint unsigned upto, int low,
                               int high);
      int count;
      longint unsigned wait_cycles;
      count = 0;
      foreach (op_starts[i]) begin
        if (op_starts[i] < from || op_starts[i] > upto) continue;
        wait_cycles = op_ends[i] - op_starts[i];
        count++;
        if (wait_cycles < low || wait_cycles > high) begin
          fail($sformatf(
               "%s: operation at %0d took %0d cycles, expected %0d to %0d",
               phase,
               op_starts[i],
               wait_cycles,
               low,
               high
               ));
        end
      end
      if (count < 10) fail($sformatf("%s: only %0d operations", phase, count));
    endtask

    static task mid_starve_case();
      int id = 32 + 4;
      int ids[$] = '{id};
      longint unsigned lowered;
      longint unsigned raised;
      longint unsigned last_start;
      longint unsigned last_end;
      pct_read = 100;
      traffic_on[2] = 1'b1;
      target_way[2] = 4;
      start_engine(ids, 2, 3, 40, 100000, 1000);

      wait (op_ends.size() == 20);
      repeat (15) @(posedge clk);
      reg_write(ONL_STARVE, 4);
      lowered = cyc;
      wait (op_ends.size() == 80);
      reg_write(ONL_STARVE, 30);
      raised = cyc;
      wait (op_ends.size() == 110);
      stop_engine();
      traffic_on[2] = 1'b0;

      check_op_waits("interval 40", 0, lowered - 50, 40, 43);
      check_op_waits("lowered to 4", lowered + 2, raised - 10, 4, 7);
      check_op_waits("raised to 30", raised + 2, op_starts[op_starts.size()-1], 30, 33);

      // The operation waiting when the interval was lowered goes at once
      foreach (op_starts[i]) begin
        if (op_starts[i] < lowered && op_ends[i] >= lowered && op_ends[i] > lowered + 3) begin
          fail($sformatf(
               "operation waiting since %0d ended %0d cycles after the interval was lowered",
               op_starts[i],
               op_ends[i] - lowered
               ));
        end
      end
      check_log();
      check_memory(ids);
    endtask

    // RELOAD accepted while the engine waits for the lock with a pinned word.
    // The request must fall at once, not after the write-back of the word.
    // The request is sampled with the stop, so one cycle of overlap is the
    // register delay of the engine.
    static task offline_lock_pin_case();
      int id = 16 + 5;
      int ids[$] = '{id};
      int bank = 1;
      int way = 5;
      int unsigned stop_cycles;
      logic [31:0] word;
      logic [DAT_BITS-1:0] data;
      data = shadow[key_of(bank, way, 7)];
      add_fault(F_STUCK, bank, way, 7, 17, data[17]);
      grant_on[bank]   = 1'b0;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine(ids, 2, 1, 255, 3000, 60);

      wait (u_dut.pin_valid_r && u_dut.run_r != 2'd0 && u_dut.run_r != 2'd1);
      hit_pass(bank, way);
      wait (lock_req[bank].req);
      if (!u_dut.pin_valid_r) fail("no pinned word while the engine waits for the lock");
      repeat (20) @(posedge clk);

      // Reads in every cycle stretch the write-back of the pinned word to the
      // starvation interval, well past the lock timeout
      pct_read = 100;
      offline_command(1'b1, bank, stop_cycles);
      pct_read = 35;
      $display("slice ended %0d cycles after the command", stop_cycles);
      if (req_under_stop > 1) begin
        fail($sformatf("lock request high for %0d cycles of the stop", req_under_stop));
      end
      check_log();
      reg_read(ONL_SLICES, word);
      if (word[15:0] != 1) fail($sformatf("%0d slices ended, expected 1", word[15:0]));
      check_aborts(1);
      check_memory(ids);

      traffic_on[bank] = 1'b0;
      grant_on[bank]   = 1'b1;
      repeat (4) @(posedge clk);
      func_en <= 1'b1;
      repeat (4) @(posedge clk);
      stop_engine();
      check_memory(ids);
    endtask

    // Migration. The cases use pair 1 (banks 2 and 3) and its spare array 1.
    static task migrate_command(int bank, int way);
      last_row = DEPTH - 1;
      reg_write(ONL_MIGRATE, 32'((bank << 4) | way));
    endtask

    static task wait_migration(int limit = 400_000);
      logic [31:0] word;
      longint unsigned start;
      start = cyc;
      do begin
        repeat (20) @(posedge clk);
        reg_read(ONL_MIGRATE, word);
      end while (word[0] && cyc - start < limit);
      if (word[0]) fail("migration did not end");
    endtask

    static function img_map_t map_word(int p);
      return img_map_t'(image[IMG_MAP_BASE+p]);
    endfunction

    static function void set_map_word(int p, img_map_t word);
      image[IMG_MAP_BASE+p] = img_entry_t'(IMG_W'(word));
    endfunction

    // Map loads of a migration as the specification gives them
    // Its entry part clears the lowest entry the spare does not use, or sets
    // entry 0 to its own row when all four are in use
    static function entry_load_t map_load(int bank, int way, bit valid);
      entry_load_t load;
      int p = bank / 2;
      load = '0;
      load.row = tb_online_pkg::spare_row_of[p][0];
      for (int i = NUM_SPARE_ROWS - 1; i >= 0; i--) begin
        if (!tb_online_pkg::spare_row_valid[p][i]) begin
          load.spare = 2'(i);
          load.clear_spare = 2'(i);
          load.clear = 1'b1;
          load.row = '0;
        end
      end
      load.valid = 1'b1;
      load.bank = 3'(bank);
      load.way = 4'(way);
      load.to_spare = 1'b1;
      load.map_load = 1'b1;
      load.map = '{valid: valid, bank: 1'(bank % 2), way: 4'(way)};
      return load;
    endfunction

    static task check_loads(entry_load_t want[$]);
      if (loads.size() != want.size()) begin
        fail($sformatf("%0d entry loads, expected %0d: %p", loads.size(), want.size(), loads));
      end else begin
        foreach (want[i]) begin
          if (loads[i] != want[i]) fail($sformatf("load %0d is %p, expected %p", i, loads[i], want[i]));
        end
      end
    endtask

    // Every word of the way reads its last functional write from the spare
    static task check_spare(int bank, int way);
      int p = bank / 2;
      int key;
      logic [DAT_BITS-1:0] word;
      for (int r = 0; r < DEPTH; r++) begin
        key = key_of(bank, way, r);
        if (!shadow.exists(key)) continue;
        word = tb_online_pkg::spare_mem[p][spare_phys(p, r)];
        if (word !== shadow[key]) begin
          fail($sformatf("spare %0d row %0d holds %h, last write %h", p, r, word, shadow[key]));
        end
      end
    endtask

    static task check_map(int p, img_map_t want, string what);
      if (map_word(p) != want) begin
        fail($sformatf("%s: map word %p, expected %p", what, map_word(p), want));
      end
    endtask

    // A migration by command under traffic, with writes to the way until
    // the lock and after the switch. The spare may have spare rows of its
    // own in use, which the map loads must leave as they are.
    static task migrate_case(int rows_used);
      int bank = 3;
      int way = 5;
      int id = bank * NUM_WAYS + way;
      img_map_t want;
      logic [31:0] word;
      entry_load_t want_loads[$];
      for (int i = 0; i < rows_used; i++) begin
        tb_online_pkg::spare_row_valid[1][i] = 1'b1;
        tb_online_pkg::spare_row_of[1][i] = ROW_W'(3 * i + 2);
      end
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      target_writes = 1'b1;
      pct_write = 10;
      reg_write(ONL_STARVE, 3);
      reg_write(ONL_TIMEOUT, 10000);
      migrate_command(bank, way);

      // Steps as ONL_MIGRATE and ONL_STATUS show them
      wait (u_dut.state_r == ONL_SPARE);
      reg_read(ONL_MIGRATE, word);
      if (word[10:0] != {3'(bank), 4'(way), 1'b0, 2'd1, 1'b1}) fail($sformatf("MIGRATE in step 1 %h", word));
      reg_read(ONL_STATUS, word);
      if (word[3:0] != 4'd12 || !word[11] || word[10:4] != 7'(id)) fail($sformatf("STATUS in step 1 %h", word));
      if (lock_req[bank].req) fail("lock requested in the spare test");
      wait (u_dut.state_r == ONL_COPY);
      reg_read(ONL_MIGRATE, word);
      if (word[2:0] != 3'b101) fail($sformatf("MIGRATE in step 2 %h", word));
      wait_migration();
      reg_read(ONL_MIGRATE, word);
      if (word[10:0] != {3'(bank), 4'(way), 1'b0, 2'd3, 1'b0}) fail($sformatf("MIGRATE after the switch %h", word));

      // Traffic goes on to the spare
      repeat (300) @(posedge clk);
      traffic_on[bank] = 1'b0;
      repeat (10) @(posedge clk);
      expect_log(LOG_MIGRATED, id, 0);
      check_log();
      want = '0;
      want.map = '{valid: 1'b1, bank: 1'b1, way: 4'(way)};
      want.cand = 1'b1;
      check_map(1, want, "after the switch");
      if (tb_online_pkg::spare_map[1] != want.map) fail("collar map not switched");
      want_loads.push_back(map_load(bank, way, 1'b0));
      want_loads.push_back(map_load(bank, way, 1'b1));
      check_loads(want_loads);
      if (repair_irqs != 1 || error_irqs != 0) begin
        fail($sformatf("%0d repair and %0d error interrupts", repair_irqs, error_irqs));
      end
      if (repair_irq_cycle != map_write_cycle + 1) begin
        fail($sformatf("repair event in cycle %0d, map word written in %0d", repair_irq_cycle,
                       map_write_cycle));
      end
      if (lock_requests != 1) fail($sformatf("%0d lock requests", lock_requests));
      if (lock_fall_cycle < map_write_cycle + 4) begin
        fail($sformatf("lock request fell in cycle %0d, map word written in %0d", lock_fall_cycle,
                       map_write_cycle));
      end
      if (spare_op_gaps.size() != 1 || spare_op_gaps[0] < 2) begin
        fail($sformatf("first spare operations %p cycles after the map loads", spare_op_gaps));
      end
      if (writes_taken[bank] == 0) fail("no functional write taken");
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (tb_online_pkg::spare_row_valid[1][i] != (i < rows_used) ||
            (i < rows_used && int'(tb_online_pkg::spare_row_of[1][i]) != 3 * i + 2)) begin
          fail($sformatf("spare entry %0d changed: valid %0d row %0d", i,
                         tb_online_pkg::spare_row_valid[1][i], tb_online_pkg::spare_row_of[1][i]));
        end
      end
      reg_read(ONL_COUNTS, word);
      if (word[7:0] != 1) fail($sformatf("COUNTS %h", word));
      reg_read(ONL_SLICES, word);
      if (word[15:0] != 1) fail($sformatf("%0d slices ended", word[15:0]));
      check_spare(bank, way);
    endtask

    // A soft repair with no spare row left gives up, and the way migrates
    // with the pinned word (R37). The pinned word takes a write in the spare
    // test, and its cell's stuck bit must not reach the spare.
    static task migrate_pin_case(bit fuse_wait);
      int bank = 2;
      int way = 9;
      int id = bank * NUM_WAYS + way;
      int row = 7;
      img_entry_t original;
      img_map_t want;
      entry_load_t want_loads[$];
      logic [DAT_BITS-1:0] word;
      dat_req_t req;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        image[id].spare[i] = '{valid: 1'b1, row: 9'(100 + i), fused: 1'b1, cand: 1'b0};
        mem_spare(bank, way, i, 1'b1, 100 + i);
      end
      original = image[id];
      word = shadow[key_of(bank, way, row)];
      add_fault(F_STUCK, bank, way, row, 17, word[17]);
      spare_usable = 4'b0010;
      last_row = DEPTH - 1;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine('{id}, 2, 3, 2, 100000, 10000);

      // Fuse programming takes the image after the repair has given up: the
      // migration waits in step 0 without the lock (R39)
      if (fuse_wait) begin
        wait (u_dut.state_r == ONL_REPAIR && u_dut.u_repair.state_r == 4'd10);
        @(negedge clk);
        fuse_busy = 1'b1;
        wait (u_dut.state_r == ONL_MAP);
        repeat (400) @(posedge clk);
        if (u_dut.state_r != ONL_MAP) fail("migration went on while fuse programming was busy");
        if (lock_req[bank].req || lock_gnt[bank]) fail("way lock held in step 0");
        @(negedge clk);
        fuse_busy = 1'b0;
      end

      // Reads of the pinned word in steps 1 and 2, and a write in step 1
      wait (u_dut.state_r == ONL_SPARE);
      if (!u_dut.pin_valid_r) fail("no pinned word in the spare test");
      req = '{valid: 1'b1, write: 1'b0, way: 4'(way), addr: 9'(row), wdata: '0};
      push_request(bank, req);
      repeat (40) @(posedge clk);
      word = {$urandom, $urandom, $urandom, $urandom};
      word[17] = !shadow[key_of(bank, way, row)][17];
      req = '{valid: 1'b1, write: 1'b1, way: 4'(way), addr: 9'(row), wdata: word};
      push_request(bank, req);
      repeat (40) @(posedge clk);
      req.write = 1'b0;
      push_request(bank, req);
      wait (u_dut.state_r == ONL_COPY);
      repeat (20) @(posedge clk);
      push_request(bank, req);
      push_request(bank, req);
      wait_slices(1);
      stop_engine();
      traffic_on[bank] = 1'b0;
      repeat (10) @(posedge clk);

      expect_log(LOG_MIGRATED, id, 0);
      check_log();
      if (image[id] != original) fail($sformatf("image entry %p, expected %p", image[id], original));
      want = '0;
      want.map = '{valid: 1'b1, bank: 1'b0, way: 4'(way)};
      want.cand = 1'b1;
      check_map(1, want, "after the switch");
      want_loads.push_back(map_load(bank, way, 1'b0));
      want_loads.push_back(map_load(bank, way, 1'b1));
      check_loads(want_loads);
      if (repair_irqs != 1 || error_irqs != 0) begin
        fail($sformatf("%0d repair and %0d error interrupts", repair_irqs, error_irqs));
      end
      if (u_dut.pin_valid_r) fail("word still pinned after the switch");
      check_spare(bank, way);
    endtask

    // Refusals at step 0 and a second command while one is pending
    static task migrate_refused_case();
      int bank = 3;
      int way = 2;
      int id = bank * NUM_WAYS + way;
      img_map_t word0;
      logic [31:0] word;
      logic err;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      // Command held while the ports are taken: pending, a second refused
      func_en <= 1'b0;
      repeat (3) @(posedge clk);
      migrate_command(bank, way);
      reg_access(1'b1, ONL_MIGRATE, 32'h31, word, err);
      if (!err) fail("second migration command accepted while one is pending");
      reg_read(ONL_MIGRATE, word);
      if (word[10:0] != {3'(bank), 4'(way), 1'b0, 2'd0, 1'b1}) fail($sformatf("MIGRATE pending %h", word));
      repeat (3) @(posedge clk);
      func_en <= 1'b1;

      // Not usable
      wait_migration();
      expect_log(LOG_MIGRATE_REFUSED, id, 3);
      // Bad
      word0 = '0;
      word0.bad = 1'b1;
      word0.fused = 1'b1;
      set_map_word(1, word0);
      spare_usable = 4'b0010;
      migrate_command(bank, way);
      wait_migration();
      expect_log(LOG_MIGRATE_REFUSED, id, 2);
      check_map(1, word0, "bad spare");
      // Mapped to another way, and bad too
      word0.map = '{valid: 1'b1, bank: 1'b0, way: 4'd9};
      set_map_word(1, word0);
      migrate_command(bank, way);
      wait_migration();
      expect_log(LOG_MIGRATE_REFUSED, id, 1);
      check_map(1, word0, "mapped spare");
      check_log();
      if (loads.size() != 0 || lock_requests != 0 || repair_irqs != 0 || error_irqs != 3) begin
        fail($sformatf("%0d loads, %0d lock requests, %0d repair and %0d error interrupts",
                       loads.size(), lock_requests, repair_irqs, error_irqs));
      end
      if (img_writes != 3) fail($sformatf("%0d image writes, expected 3", img_writes));
      reg_read(ONL_COUNTS, word);
      if (word[23:16] != 3) fail($sformatf("COUNTS %h", word));
      // Registers are untouched by a refused command
      reg_access(1'b0, ONL_MIGRATE, '0, word, err);
      if (err || word[0]) fail($sformatf("MIGRATE %h after the refusals", word));
    endtask

    // A faulty spare: found by the spare test (step 1), or only by the
    // read-back of the copy (step 2), whose data the solid March misses
    static task migrate_spare_bad_case(int step);
      int bank = 3;
      int way = 11;
      int id = bank * NUM_WAYS + way;
      int p = 1;
      img_map_t want;
      logic [DAT_BITS-1:0] word;
      entry_load_t want_loads[$];
      if (step == 1) begin
        add_fault(F_STUCK, SPARE_BANK + p, 0, 3, 40, 1);
      end else begin
        // Bit 10 of row 4 stores bit 11 of the data
        word = shadow[key_of(bank, way, 4)];
        word[10] = !word[11];
        mem_set(bank, way, mem_phys(bank, way, 4), word);
        shadow_write(bank, way, 4, word);
        add_fault(F_BRIDGE, SPARE_BANK + p, 0, 4, 10, 11);
      end
      want = '0;
      want.fused = 1'b1;
      want.map = '{valid: 1'b0, bank: 1'b0, way: 4'd3};
      set_map_word(p, want);
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      migrate_command(bank, way);
      wait_migration();
      traffic_on[bank] = 1'b0;
      repeat (10) @(posedge clk);
      expect_log(LOG_SPARE_BAD, id, step);
      check_log();
      want.bad = 1'b1;
      want.cand = 1'b1;
      check_map(p, want, "failed spare");
      want_loads.push_back(map_load(bank, way, 1'b0));
      check_loads(want_loads);
      if (tb_online_pkg::spare_map[p].valid) fail("map valid after a failed spare");
      if (lock_requests != step - 1) fail($sformatf("%0d lock requests", lock_requests));
      if (lock_req[bank].req) fail("lock held after the migration");
      if (repair_irqs != 0 || error_irqs != 1) begin
        fail($sformatf("%0d repair and %0d error interrupts", repair_irqs, error_irqs));
      end
      check_memory('{id});
    endtask

    // No grant for the copy: LOCK_TIMEOUT and the map word as it was
    static task migrate_lock_timeout_case();
      int bank = 2;
      int way = 1;
      int id = bank * NUM_WAYS + way;
      img_map_t want;
      entry_load_t want_loads[$];
      want = '0;
      want.map = '{valid: 1'b0, bank: 1'b1, way: 4'd7};
      set_map_word(1, want);
      spare_usable = 4'b0010;
      grant_on[bank] = 1'b0;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      reg_write(ONL_TIMEOUT, 60);
      migrate_command(bank, way);
      wait_migration();
      expect_log(LOG_LOCK_TIMEOUT, id, 0);
      check_log();
      check_map(1, want, "after the timeout");
      want_loads.push_back(map_load(bank, way, 1'b0));
      check_loads(want_loads);
      if (req_len != 0 || lock_requests != 1) fail($sformatf("%0d lock requests", lock_requests));
      if (lock_req[bank].req) fail("lock request held after the timeout");
      check_memory('{id});
    endtask

    // An offline command in each step. Steps 0 to 2 stop the migration with
    // the map word as it was, the switch runs to its end.
    static task migrate_stop_case(int step, bit pinned, bit reload = 1'b1);
      int bank = 2;
      int way = 9;
      int id = bank * NUM_WAYS + way;
      int unsigned stop_cycles;
      img_map_t want;
      entry_load_t want_loads[$];
      logic [31:0] word;
      logic [DAT_BITS-1:0] data;
      want = '0;
      want.map = '{valid: 1'b0, bank: 1'b1, way: 4'd7};
      set_map_word(1, want);
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      last_row = DEPTH - 1;
      if (pinned) begin
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          image[id].spare[i] = '{valid: 1'b1, row: 9'(100 + i), fused: 1'b1, cand: 1'b0};
          mem_spare(bank, way, i, 1'b1, 100 + i);
        end
        data = shadow[key_of(bank, way, 7)];
        add_fault(F_STUCK, bank, way, 7, 17, data[17]);
        start_engine('{id}, 2, 3, 2, 100000, 10000);
      end else begin
        reg_write(ONL_TIMEOUT, 10000);
        if (step == 0) fuse_busy = 1'b1;
        migrate_command(bank, way);
      end
      case (step)
        0: begin
          wait (u_dut.state_r == ONL_MAP);
          repeat (50) @(posedge clk);
        end
        1: begin
          wait (u_dut.state_r == ONL_SPARE);
          repeat (100) @(posedge clk);
        end
        2: begin
          wait (u_dut.state_r == ONL_COPY);
          repeat (10) @(posedge clk);
        end
        default: wait (u_dut.state_r == ONL_SWITCH);
      endcase
      offline_command(reload, bank, stop_cycles);
      fuse_busy = 1'b0;
      if (pinned) reg_write(ONL_CTRL, 32'd0);
      reg_read(ONL_MIGRATE, word);
      if (word[0]) fail($sformatf("MIGRATE %h after the command", word));
      if (u_dut.pin_valid_r) fail("word still pinned");
      if (step == 3) begin
        expect_log(LOG_MIGRATED, id, 0);
        want.map = '{valid: 1'b1, bank: 1'b0, way: 4'(way)};
        want.cand = 1'b1;
        want_loads.push_back(map_load(bank, way, 1'b0));
        want_loads.push_back(map_load(bank, way, 1'b1));
      end else begin
        expect_log(LOG_MIGRATE_STOPPED, id, step);
        if (step != 0) want_loads.push_back(map_load(bank, way, 1'b0));
      end
      check_log();
      check_map(1, want, "after the command");
      check_loads(want_loads);
      if (step == 0 && img_writes != 0) fail($sformatf("%0d image writes", img_writes));
      if (step == 3) check_spare(bank, way);
      else check_memory('{id});
    endtask

    // Supply not nominal for a while: every port down, no engine cycle, and
    // the engine in the state it had when the flag rose
    static task not_nominal_window(int bank, int cycles, bit stalled);
      onl_state_e state;
      @(posedge clk);
      not_nominal <= 1'b1;
      @(posedge clk);
      state = onl_state_e'(u_dut.state_r);
      repeat (cycles) begin
        @(posedge clk);
        if (stalled && u_dut.state_r != state) begin
          fail($sformatf("engine left state %0d while not nominal", state));
          stalled = 1'b0;
        end
      end
      not_nominal <= 1'b0;
    endtask

    // The scheduler's side of a hold: the slice is ended as for a RUN with
    // the ports up, the stop stays until the acknowledge, and the ports and
    // the engine stay as they are meanwhile apart from the flag
    static task hold_window(int bank, int cycles);
      int unsigned stop_cycles;
      @(posedge clk);
      onl_stop <= 1'b1;
      do begin
        @(negedge clk);
        stop_cycles++;
        if (stop_cycles > 20_000) begin
          fail("engine did not end its slice for the hold");
          break;
        end
      end while (!onl_idle);
      @(posedge clk);
      not_nominal <= 1'b1;
      onl_stop <= 1'b0;
      repeat (cycles) begin
        @(posedge clk);
        if (!onl_idle) fail("slice started during the hold");
        if (u_dut.log_valid_r) fail("log entry written during the hold");
        if (lock_req[bank].req) fail("lock requested during the hold");
      end
      not_nominal <= 1'b0;
    endtask

    // Not nominal in each state of a slice. Without a hold the slice stalls
    // and then ends as it would have, with a hold it is ended first and the
    // engine takes its next slice once the hold is released.
    static task not_nominal_case(offline_point_e point, bit hold);
      int id;
      int bank;
      int way;
      int ids[$];
      logic [31:0] slices_before;
      logic [31:0] word;
      logic [DAT_BITS-1:0] data;

      id = (point == OFF_REPAIR || point == OFF_RETEST) ? 16 + 5 : 32 + 9;
      bank = id / NUM_WAYS;
      way = id % NUM_WAYS;
      ids = '{id};
      mon_bank = bank;
      mon_way = way;
      mon_word = 0;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      traffic_on[(bank + 1) % 4] = 1'b1;

      if (point == OFF_REPAIR || point == OFF_RETEST) begin
        data = shadow[key_of(bank, way, 7)];
        add_fault(F_STUCK, bank, way, 7, 17, data[17]);
      end
      if (point == OFF_RESTORE) begin
        half_hit_word = 3;
      end
      if (point == OFF_LOCK) begin
        grant_on[bank] = 1'b0;
      end

      start_engine(ids, 2, (point == OFF_LOCK) ? 0 : 3, 2, 3000, 100000);
      case (point)
        OFF_PRED: wait (u_dut.state_r == ONL_PRED);
        OFF_TEST: wait (in_test);
        OFF_RESTORE: wait (u_dut.state_r == ONL_RESTORE);
        OFF_RETEST: wait (u_dut.run_r == 2'd2 && u_dut.state_r == ONL_TEST);
        OFF_REPAIR: wait (u_dut.state_r == ONL_REPAIR);
        default: wait (lock_req[bank].req);
      endcase
      case (point)
        OFF_PRED: repeat (60) @(posedge clk);
        OFF_TEST, OFF_RETEST: repeat (300) @(posedge clk);
        OFF_RESTORE: repeat (12) @(posedge clk);
        OFF_REPAIR: repeat (3) @(posedge clk);
        default: repeat (20) @(posedge clk);
      endcase
      reg_read(ONL_SLICES, slices_before);

      if (hold) begin
        hold_window(bank, 400);
        half_hit_word = -1;
        reg_read(ONL_SLICES, word);
        if (word[15:0] != slices_before[15:0] + 16'd1) begin
          fail($sformatf("%0d slices ended at the hold, expected %0d", word[15:0],
                         slices_before[15:0] + 1));
        end
        reg_read(ONL_INIT0 + 5'(id / 32), word);
        if (!word[id%32]) fail("initialized bit cleared by the hold");
        grant_on[bank] = 1'b1;
        wait_slices(int'(slices_before[15:0]) + 2);
      end else begin
        not_nominal_window(bank, 400, point != OFF_REPAIR);
        half_hit_word = -1;
        grant_on[bank] = 1'b1;
        wait_slices(int'(slices_before[15:0]) + 1);
      end
      stop_engine();

      // A stalled slice ends as it would have. A stuck cell is repaired.
      if (point == OFF_REPAIR || point == OFF_RETEST) expect_log(LOG_REPAIRED, id, 7);
      check_log();
      if (point == OFF_RESTORE) check_aborts(1);
      if (not_nominal_offers < 100) fail($sformatf("%0d offers while not nominal", not_nominal_offers));
      check_memory(ids);
    endtask

    // No slice starts and no array is skipped while not nominal
    static task not_nominal_wait_case();
      int ids[$] = '{9, 32 + 4};
      logic [31:0] word;
      traffic_on[0] = 1'b1;
      traffic_on[2] = 1'b1;
      target_way[0] = 9;
      target_way[2] = 4;
      reg_write(ONL_INIT0, ~(32'(1) << 9));
      @(posedge clk);
      not_nominal <= 1'b1;
      start_engine(ids, 2, 3, 2, 16, 1000);
      repeat (600) begin
        @(posedge clk);
        if (!onl_idle || u_dut.log_valid_r) fail("array taken or skipped while not nominal");
      end
      reg_read(ONL_SLICES, word);
      if (word[15:0] != 0) fail($sformatf("%0d slices while not nominal", word[15:0]));
      not_nominal <= 1'b0;
      wait_slices(2);
      stop_engine();

      // Array 9 is skipped from then on, and only with NOT_INIT entries
      reg_read(ONL_LOG_STATUS, word);
      if (word[3:0] == 0) fail("no NOT_INIT entry after the supply came back");
      for (int n = int'(word[3:0]); n > 0; n--) begin
        reg_read(ONL_LOG, word);
        if (!word[31] || word[27:24] != 4'(LOG_NOT_INIT) || word[22:16] != 7'd9) begin
          fail($sformatf("log entry %h, expected NOT_INIT of array 9", word));
        end
      end
      if (not_nominal_offers < 100) fail($sformatf("%0d offers while not nominal", not_nominal_offers));
      check_memory('{32 + 4});
    endtask

    // Not nominal during a migration's copy. Without a hold the copy stalls
    // and the migration switches, a hold stops it before the switch.
    static task not_nominal_migrate_case(bit hold);
      int bank = 2;
      int way = 9;
      int id = bank * NUM_WAYS + way;
      img_map_t want;
      entry_load_t want_loads[$];
      logic [31:0] word;
      want = '0;
      want.map = '{valid: 1'b0, bank: 1'b1, way: 4'd7};
      set_map_word(1, want);
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      last_row = DEPTH - 1;
      reg_write(ONL_TIMEOUT, 10000);
      migrate_command(bank, way);
      wait (u_dut.state_r == ONL_COPY);
      repeat (10) @(posedge clk);
      if (hold) hold_window(bank, 400);
      else not_nominal_window(bank, 400, 1'b1);
      wait_migration();
      reg_read(ONL_MIGRATE, word);
      if (word[0]) fail($sformatf("MIGRATE %h after the migration", word));
      want_loads.push_back(map_load(bank, way, 1'b0));
      if (hold) begin
        expect_log(LOG_MIGRATE_STOPPED, id, 2);
      end else begin
        expect_log(LOG_MIGRATED, id, 0);
        want.map = '{valid: 1'b1, bank: 1'b0, way: 4'(way)};
        want.cand = 1'b1;
        want_loads.push_back(map_load(bank, way, 1'b1));
      end
      check_log();
      check_map(1, want, "after the migration");
      check_loads(want_loads);
      if (not_nominal_offers < 100) fail($sformatf("%0d offers while not nominal", not_nominal_offers));
      if (hold) check_memory('{id});
      else check_spare(bank, way);
    endtask

    // Flag pulse of the given length, as a spurious acknowledge gives
    static task not_nominal_pulse(int cycles);
      @(posedge clk);
      not_nominal <= 1'b1;
      repeat (cycles) @(posedge clk);
      not_nominal <= 1'b0;
    endtask

    // Flag pulses of 1 to 12 cycles, one in each of twelve slices, in the
    // prediction pass or the test pass. Each slice goes on once the flag has
    // fallen and ends, and every read of the way returns its last write.
    static task not_nominal_pulse_case(offline_point_e point);
      int id;
      int bank;
      int way;
      int ids[$];
      int met;
      int errors_before;
      logic [31:0] slices;

      id = REAL_BANK ? 9 : 32 + 9;
      bank = id / NUM_WAYS;
      way = id % NUM_WAYS;
      ids = '{id};
      mon_bank = bank;
      mon_way = way;
      mon_word = 0;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      traffic_on[(bank + 1) % 4] = 1'b1;
      met = 0;

      start_engine(ids, 2, 3, 2, 16, 100000);
      for (int length = 1; length <= 12; length++) begin
        if (point == OFF_PRED) begin
          wait (u_dut.state_r == ONL_PRED);
          repeat ($urandom_range(4)) @(posedge clk);
          if (u_dut.state_r == ONL_PRED) met++;
        end else begin
          wait (in_test);
          repeat ($urandom_range(60)) @(posedge clk);
          if (in_test) met++;
        end
        not_nominal_pulse(length);
        reg_read(ONL_SLICES, slices);
        errors_before = int'(errors);
        wait_slices(int'(slices[15:0]) + 1, 200_000);
        if (errors != errors_before) break;
      end
      stop_engine();

      check_log();
      if (met < 8) fail($sformatf("only %0d pulses met the pass", met));
      check_memory(ids);
    endtask

    // Flag pulses of 1 to 12 cycles while a migration is in its spare test
    // (step 1) or its copy (step 2). The migration goes on and switches.
    static task not_nominal_pulse_migrate_case(int step);
      int bank = 2;
      int way = 9;
      int id = bank * NUM_WAYS + way;
      int met;
      onl_state_e state;
      img_map_t want;
      entry_load_t want_loads[$];
      logic [31:0] word;

      state = (step == 1) ? ONL_SPARE : ONL_COPY;
      want = '0;
      want.map = '{valid: 1'b0, bank: 1'b1, way: 4'd7};
      set_map_word(1, want);
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      last_row = DEPTH - 1;
      reg_write(ONL_TIMEOUT, 10000);
      met = 0;

      migrate_command(bank, way);
      wait (u_dut.state_r == state);
      for (int length = 1; length <= 12 && u_dut.state_r == state; length++) begin
        met++;
        not_nominal_pulse(length);
        repeat ($urandom_range(1, 4)) @(posedge clk);
      end
      wait_migration();

      reg_read(ONL_MIGRATE, word);
      if (word[0]) fail($sformatf("MIGRATE %h after the migration", word));
      if (met < 2) fail($sformatf("only %0d pulses met step %0d", met, step));
      expect_log(LOG_MIGRATED, id, 0);
      want.map = '{valid: 1'b1, bank: 1'b0, way: 4'(way)};
      want.cand = 1'b1;
      want_loads.push_back(map_load(bank, way, 1'b0));
      want_loads.push_back(map_load(bank, way, 1'b1));
      check_log();
      check_map(1, want, "after the migration");
      check_loads(want_loads);
      check_spare(bank, way);
    endtask

    // Reset in step 0, the spare test or the copy: the migration ends at once
    static task migrate_reset_case(int step = 2);
      int bank = 3;
      int way = 8;
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      reg_write(ONL_TIMEOUT, 10000);
      if (step == 0) fuse_busy = 1'b1;
      migrate_command(bank, way);
      case (step)
        0: begin
          wait (u_dut.state_r == ONL_MAP);
          repeat (50) @(posedge clk);
        end
        1: begin
          wait (u_dut.state_r == ONL_SPARE);
          repeat (100) @(posedge clk);
        end
        default: begin
          wait (u_dut.state_r == ONL_COPY);
          repeat (30) @(posedge clk);
        end
      endcase
      rst_n <= 1'b0;
      func_en <= 1'b0;
      @(posedge clk);
      loads.delete();
      repeat (5) begin
        @(posedge clk);
        if (lock_req[bank].req || entry_load.valid || img_req.valid) fail("engine active in reset");
      end
      fuse_busy = 1'b0;
      rst_n <= 1'b1;
      repeat (5) @(posedge clk);
      func_en <= 1'b1;
      repeat (200) @(posedge clk);
      traffic_on[bank] = 1'b0;
      if (u_dut.state_r != ONL_IDLE || loads.size() != 0) fail("engine busy after the reset");
      online_steps::check_log();
      if (tb_online_pkg::spare_map[1].valid) fail("map valid after a reset in the migration");
    endtask

    // A migration by command after a slice that pinned and repaired a word.
    // The pinned word of that slice is gone, so the word written since must
    // reach the spare as written.
    static task migrate_after_pin_case();
      int bank = 3;
      int way = 5;
      int id = bank * NUM_WAYS + way;
      int row = 6;
      logic [DAT_BITS-1:0] word;
      hard_fault_case(id, row, F_STUCK, 17, LOG_REPAIRED, 0);
      if (int'(u_dut.pin_addr_r) != row) fail("the slice pinned no word of the faulty row");
      expected_log.delete();

      // New data in the repaired row, then the migration under traffic
      word = ~shadow[key_of(bank, way, row)];
      push_request(bank, '{valid: 1'b1, write: 1'b1, way: WAY_W'(way), addr: ROW_W'(row),
                           wdata: word});
      repeat (20) @(posedge clk);
      spare_usable = 4'b0010;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      reg_write(ONL_TIMEOUT, 10000);
      migrate_command(bank, way);
      wait_migration();
      traffic_on[bank] = 1'b0;
      repeat (10) @(posedge clk);
      expect_log(LOG_MIGRATED, id, 0);
      check_log();
      if (shadow[key_of(bank, way, row)] !== word) fail("the written word was not taken");
      check_spare(bank, way);
    endtask

    // A second migration, of another pair, after a spare that failed its test
    static task migrate_after_bad_case();
      int bank = 5;
      int way = 2;
      int id = bank * NUM_WAYS + way;
      img_map_t want;
      migrate_spare_bad_case(1);
      expected_log.delete();
      spare_usable = 4'b0110;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      reg_write(ONL_TIMEOUT, 10000);
      migrate_command(bank, way);
      wait_migration();
      traffic_on[bank] = 1'b0;
      repeat (10) @(posedge clk);
      expect_log(LOG_MIGRATED, id, 0);
      check_log();
      want = '0;
      want.map = '{valid: 1'b1, bank: 1'b1, way: 4'(way)};
      want.cand = 1'b1;
      check_map(2, want, "after the second migration");
      check_spare(bank, way);
    endtask

    // A slice of a replaced way tests the spare, and its soft repair
    // works on the spare's image entry and collar (to_spare)
    static task replaced_slice_case();
      int bank = 3;
      int way = 4;
      int id = bank * NUM_WAYS + way;
      int p = 1;
      logic [DAT_BITS-1:0] word;
      img_map_t map;
      map = '0;
      map.map = '{valid: 1'b1, bank: 1'b1, way: 4'(way)};
      map.fused = 1'b1;
      set_map_word(p, map);
      tb_online_pkg::spare_map[p] = map.map;
      for (int r = 0; r < DEPTH + 2; r++) begin
        tb_online_pkg::spare_mem[p][r] = shadow[key_of(bank, way, r)];
      end
      word = shadow[key_of(bank, way, 7)];
      add_fault(F_STUCK, SPARE_BANK + p, 0, 7, 17, word[17]);
      last_row = DEPTH - 1;
      traffic_on[bank] = 1'b1;
      target_way[bank] = way;
      start_engine('{id}, 2, 3, 2, 16, 1000);
      wait_slices(1);
      stop_engine();
      traffic_on[bank] = 1'b0;
      expect_log(LOG_REPAIRED, id, 7);
      check_log();
      if (image[SPARE_ID_BASE+p].spare[0] != '{valid: 1'b1, row: 9'd7, fused: 1'b0, cand: 1'b1}) begin
        fail($sformatf("spare array image entry %p", image[SPARE_ID_BASE+p]));
      end
      if (image[id] != '0) fail($sformatf("replaced way's image entry %p", image[id]));
      if (loads.size() != 1 || !loads[0].to_spare || loads[0].map_load || loads[0].spare != 0 ||
          int'(loads[0].row) != 7) begin
        fail($sformatf("entry loads %p", loads));
      end
      if (spare_phys(p, 7) != DAT_ROWS) fail("spare array row 7 not on its spare row 0");
      check_spare(bank, way);
    endtask
  endclass

  initial begin
    int ids[$];
    logic [31:0] word;
    logic err;

    errors = 0;
    cyc = 0;
    reg_req = '0;
    fuse_busy = 1'b0;
    not_nominal = 1'b0;
    not_nominal_offers = 0;
    onl_stop = 1'b0;
    spare_usable = '0;
    onl_hold = 1'b0;
    onl_reload = 1'b0;
    grant_on = '1;
    foreach (dat_req[b]) dat_req[b] = '0;
    rd_pending = '0;
    foreach (image[i]) image[i] = '0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "clean_marchc";
    test_name = {REAL_BANK ? "online_bank_" : "online_unit_", case_name};
    clear_faults();
    online_steps::reset_all(4);

    case (case_name)
      "clean_mats": online_steps::run_clean(0);
      "clean_marchx": online_steps::run_clean(1);
      "clean_marchc": online_steps::run_clean(2);
      "clean_marchb": online_steps::run_clean(3);
      "stuck":
      online_steps::hard_fault_case(REAL_BANK ? 5 : 16 + 5, 7, F_STUCK, 17, LOG_REPAIRED, 0);
      "transition":
      online_steps::hard_fault_case(REAL_BANK ? 9 : 2 * 16 + 9, 3, F_TRANSITION, 100, LOG_REPAIRED,
                                    0);
      "coupling": online_steps::victim_case(48 + 1, 9, 4, F_COUPLING);
      "decoder": online_steps::victim_case(48 + 8, 11, 2, F_ALIAS);
      "transient": online_steps::transient_case();
      "snoop_rmw": online_steps::snoop_case();
      "write_half": online_steps::write_half_case(1'b0);
      "restore_storm": online_steps::write_half_case(1'b1);
      "marchb_hits_a": online_steps::marchb_case(0);
      "marchb_hits_b": online_steps::marchb_case(15);
      "pending_hit": online_steps::pending_hit_case();
      "pin_window_test": online_steps::pin_window_case(WINDOW_TEST);
      "pin_window_abort": online_steps::pin_window_case(WINDOW_ABORT);
      "pin_window_restore": online_steps::pin_window_case(WINDOW_RESTORE);
      "abort_mats": online_steps::element_hits_case(0);
      "abort_marchx": online_steps::element_hits_case(1);
      "abort_marchc": online_steps::element_hits_case(2);
      "abort_marchb": online_steps::element_hits_case(3);
      "random_hits": online_steps::random_hits_case();
      "spare_fault": online_steps::spare_fault_case();
      "respare": online_steps::respare_case();
      "no_spare": online_steps::no_spare_case();
      "all_spares_fail": online_steps::all_spares_fail_case(1'b0);
      "all_spares_fail_respare": online_steps::all_spares_fail_case(1'b1);
      "repair_lock_timeout": online_steps::repair_lock_timeout_case();
      "repair_fuse_wait": online_steps::repair_fuse_wait_case();
      "reset": online_steps::interrupt_case(1'b0);
      "offline": online_steps::interrupt_case(1'b1);
      "lock_timeout": online_steps::lock_timeout_case();
      "offline_pred": online_steps::offline_case(OFF_PRED);
      "offline_test": online_steps::offline_case(OFF_TEST);
      "offline_restore": online_steps::offline_case(OFF_RESTORE);
      "offline_retest": online_steps::offline_case(OFF_RETEST);
      "offline_repair": online_steps::offline_case(OFF_REPAIR);
      "offline_lock": online_steps::offline_case(OFF_LOCK);
      "offline_accept": online_steps::offline_accept_case();
      "regs": online_steps::regs_case();
      "mid_retry": online_steps::mid_retry_case();
      "mid_timeout": online_steps::mid_timeout_case();
      "mid_starve": online_steps::mid_starve_case();
      "offline_lock_pin": online_steps::offline_lock_pin_case();
      "migrate": online_steps::migrate_case(0);
      "migrate_spare_rows": online_steps::migrate_case(1);
      "migrate_spare_full": online_steps::migrate_case(4);
      "migrate_pin": online_steps::migrate_pin_case(1'b0);
      "migrate_fuse_wait": online_steps::migrate_pin_case(1'b1);
      "migrate_refused": online_steps::migrate_refused_case();
      "migrate_spare_bad": online_steps::migrate_spare_bad_case(1);
      "migrate_copy_bad": online_steps::migrate_spare_bad_case(2);
      "migrate_lock_timeout": online_steps::migrate_lock_timeout_case();
      "migrate_stop_map": online_steps::migrate_stop_case(0, 1'b0);
      "migrate_stop_test": online_steps::migrate_stop_case(1, 1'b0);
      "migrate_stop_copy": online_steps::migrate_stop_case(2, 1'b0);
      "migrate_stop_switch": online_steps::migrate_stop_case(3, 1'b0);
      "migrate_stop_pinned": online_steps::migrate_stop_case(1, 1'b1);
      "migrate_reset": online_steps::migrate_reset_case();
      "migrate_reset_map": online_steps::migrate_reset_case(0);
      "migrate_reset_test": online_steps::migrate_reset_case(1);
      "migrate_run_map": online_steps::migrate_stop_case(0, 1'b0, 1'b0);
      "migrate_run_test": online_steps::migrate_stop_case(1, 1'b0, 1'b0);
      "migrate_run_copy": online_steps::migrate_stop_case(2, 1'b0, 1'b0);
      "migrate_after_pin": online_steps::migrate_after_pin_case();
      "migrate_after_bad": online_steps::migrate_after_bad_case();
      "replaced_slice": online_steps::replaced_slice_case();
      "not_nominal_wait": online_steps::not_nominal_wait_case();
      "not_nominal_pred": online_steps::not_nominal_case(OFF_PRED, 1'b0);
      "not_nominal_test": online_steps::not_nominal_case(OFF_TEST, 1'b0);
      "not_nominal_restore": online_steps::not_nominal_case(OFF_RESTORE, 1'b0);
      "not_nominal_retest": online_steps::not_nominal_case(OFF_RETEST, 1'b0);
      "not_nominal_repair": online_steps::not_nominal_case(OFF_REPAIR, 1'b0);
      "not_nominal_lock": online_steps::not_nominal_case(OFF_LOCK, 1'b0);
      "not_nominal_migrate": online_steps::not_nominal_migrate_case(1'b0);
      "hold_pred": online_steps::not_nominal_case(OFF_PRED, 1'b1);
      "hold_test": online_steps::not_nominal_case(OFF_TEST, 1'b1);
      "hold_restore": online_steps::not_nominal_case(OFF_RESTORE, 1'b1);
      "hold_lock": online_steps::not_nominal_case(OFF_LOCK, 1'b1);
      "hold_migrate": online_steps::not_nominal_migrate_case(1'b1);
      "not_nominal_pulse_pred": online_steps::not_nominal_pulse_case(OFF_PRED);
      "not_nominal_pulse_test": online_steps::not_nominal_pulse_case(OFF_TEST);
      "not_nominal_pulse_spare": online_steps::not_nominal_pulse_migrate_case(1);
      "not_nominal_pulse_copy": online_steps::not_nominal_pulse_migrate_case(2);
      default: begin
        $display("FAIL %s: unknown case", test_name);
        $finish;
      end
    endcase

    repeat (10) @(posedge clk);
    // Every case checks functional reads, except the register case
    if (errors == 0 && (reads_checked > 0 || registers_checked)) begin
      $display("PASS %s (%0d reads checked)", test_name, reads_checked);
    end else begin
      $display("FAIL %s: %0d errors, %0d reads checked", test_name, errors, reads_checked);
    end
    $finish;
  end

endmodule
