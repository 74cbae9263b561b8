// Unit testbench of a bank pair and its shared spare array: replaced-way decode, pair
// multiplexer, spare requests, read words, test through the home bank, chain and entry loads
module tb_spare_pair #(
    parameter bit ENTRY_LOAD = 1'b0
);
  import cnm_pkg::*;

  localparam int unsigned PAIR = 1;
  localparam int unsigned HOME = 2 * PAIR;
  localparam int unsigned SPARE = 2 * NUM_WAYS;  // model index of the spare array
  localparam int unsigned NUM_PHYS = 2 * NUM_WAYS + 1;
  localparam int unsigned SPARE_ID = SPARE_ID_BASE + PAIR;
  localparam int unsigned RPT_DELAY = 5;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 20;

  logic clk;
  int unsigned cyc;
  int unsigned errors;
  string test_name = ENTRY_LOAD ? "spare_pair_load" : "spare_pair";

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT: banks 2 and 3 with spare 1 between them
  logic rst_n;
  logic func_en;
  logic not_nominal;
  logic [1:0] bank_ce_any;
  logic spare_ce_flag;
  dat_req_t [1:0] dat_req;
  logic [1:0] dat_spare;
  logic [1:0] dat_ready;
  dat_rdata_t [1:0] dat_rdata;
  arr_type_e sess_type;
  act_cmd_t act;
  test_op_t op;
  fail_rpt_t [1:0][SLOTS_PER_BANK-1:0] rpt;
  logic chain_shift;
  logic [1:0] chain_dat_in;
  logic [1:0] chain_dat_out;
  logic chain_spare_in;
  logic chain_spare_out;
  entry_load_t entry_load;

  spare_map_t map;
  spare_entry_t [NUM_SPARE_ROWS-1:0] spare_entries;
  col_entry_t spare_col;
  logic spare_active;
  logic [1:0][DAT_PHYS_BITS-1:0] spare_rdata;
  logic [1:0] spare_ce;
  logic [1:0] spare_we;
  logic [1:0][PHYS_ADDR_W-1:0] spare_row;
  logic [1:0][DAT_PHYS_BITS-1:0] spare_wdata;
  logic [1:0] test_mode;
  logic [1:0] spare_test_ce;
  logic [1:0] spare_test_we;
  logic [1:0] spare_act_set;
  logic [1:0] spare_load;
  logic [1:0][NUM_SPARE_ROWS-1:0] load_hit;
  logic [1:0][NUM_SPARE_ROWS-1:0] load_set;
  logic [1:0][ROW_W-1:0] load_row;

  for (genvar i = 0; i < 2; i++) begin : g_bank
    logic tag_ready;
    logic sf_ready;
    tag_rdata_t tag_rdata;
    sf_rdata_t sf_rdata;
    logic port_err;
    logic chain_tag_out;
    logic chain_sf_out;

    cnm_bank_port #(
        .BANK      (HOME + i),
        .ENTRY_LOAD(ENTRY_LOAD)
    ) u_bp (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_func_en      (func_en),
        .i_func_mode    (func_en),
        .i_not_nominal  (not_nominal),
        .i_dat_req      (dat_req[i]),
        .o_dat_ready    (dat_ready[i]),
        .o_dat_rdata    (dat_rdata[i]),
        .i_tag_req      ('0),
        .o_tag_ready    (tag_ready),
        .o_tag_rdata    (tag_rdata),
        .i_sf_req       ('0),
        .o_sf_ready     (sf_ready),
        .o_sf_rdata     (sf_rdata),
        .o_port_err     (port_err),
        .i_type         (sess_type),
        .i_act          (act),
        .i_op           (op),
        .o_rpt          (rpt[i]),
        .o_ce_any       (bank_ce_any[i]),
        .i_chain_shift  (chain_shift),
        .i_chain_dat    (chain_dat_in[i]),
        .o_chain_dat    (chain_dat_out[i]),
        .i_chain_tag    (1'b0),
        .o_chain_tag    (chain_tag_out),
        .i_chain_sf     (1'b0),
        .o_chain_sf     (chain_sf_out),
        .i_entry_load   (entry_load),
        .i_dat_spare    (dat_spare[i]),
        .i_spare_map    (map),
        .i_spare_spare  (spare_entries),
        .i_spare_col    (spare_col),
        .i_spare_rdata  (spare_rdata[i]),
        .o_spare_func_ce(spare_ce[i]),
        .o_spare_func_we(spare_we[i]),
        .o_spare_row    (spare_row[i]),
        .o_spare_wdata  (spare_wdata[i]),
        .o_test_mode    (test_mode[i]),
        .o_spare_test_ce(spare_test_ce[i]),
        .o_spare_test_we(spare_test_we[i]),
        .o_spare_act_set(spare_act_set[i]),
        .i_spare_active (spare_active),
        .o_spare_load   (spare_load[i]),
        .o_load_hit     (load_hit[i]),
        .o_load_set     (load_set[i]),
        .o_load_row     (load_row[i])
    );
  end

  cnm_spare_array #(
      .PAIR      (PAIR),
      .ENTRY_LOAD(ENTRY_LOAD)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_ce    (spare_ce),
      .i_func_we    (spare_we),
      .i_row        (spare_row),
      .i_wdata      (spare_wdata),
      .o_ce         (spare_ce_flag),
      .i_test_mode  (test_mode[0]),
      .i_test_ce    (spare_test_ce[0]),
      .i_test_we    (spare_test_we[0]),
      .i_act_clear  (act.clear),
      .i_act_set    (spare_act_set[0]),
      .o_act        (spare_active),
      .o_rdata      (spare_rdata),
      .o_spare      (spare_entries),
      .o_col        (spare_col),
      .o_map        (map),
      .i_chain_shift(chain_shift),
      .i_chain_si   (chain_spare_in),
      .o_chain_so   (chain_spare_out),
      .i_load       (spare_load),
      .i_load_hit   (load_hit),
      .i_load_set   (load_set),
      .i_load_row   (load_row),
      .i_entry_load (entry_load)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  //--------------------------------------------------------------------------
  // Model: repair registers, map and logical contents of the 33 arrays
  // (0-15 bank 2, 16-31 bank 3, 32 the spare)
  //--------------------------------------------------------------------------
  bit sp_valid[NUM_PHYS][NUM_SPARE_ROWS];
  bit sp_retired[NUM_PHYS][NUM_SPARE_ROWS];
  int sp_row[NUM_PHYS][NUM_SPARE_ROWS];
  bit col_valid[NUM_PHYS];
  int col_idx[NUM_PHYS];
  bit m_valid;
  bit m_bank;
  int m_way;
  logic [DAT_BITS-1:0] lmem[NUM_PHYS][DAT_ROWS];
  bit lwritten[NUM_PHYS][DAT_ROWS];
  int pool[NUM_PHYS][8];

  task automatic random_repair(input int a);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      bit clash;
      sp_retired[a][i] = ($urandom % 5) == 0;
      sp_valid[a][i]   = sp_retired[a][i] ? 1'b0 : (($urandom % 3) != 0);
      do begin
        sp_row[a][i] = $urandom % DAT_ROWS;
        clash = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (sp_valid[a][i] && sp_valid[a][j] && sp_row[a][j] == sp_row[a][i]) clash = 1'b1;
        end
      end while (clash);
      pool[a][i] = sp_row[a][i];
    end
    for (int i = NUM_SPARE_ROWS; i < 8; i++) pool[a][i] = $urandom % DAT_ROWS;
    col_valid[a] = ($urandom % 3) != 0;
    col_idx[a]   = $urandom % DAT_BITS;
  endtask

  function automatic bit [SPARE_CHAIN_BITS-1:0] pack_segment(input int a);
    bit [SPARE_CHAIN_BITS-1:0] r;
    r = '0;
    for (int b = 0; b < BIT_IDX_W; b++) r[b] = col_idx[a][b];
    r[BIT_IDX_W] = col_valid[a];
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      int base;
      base = BIT_IDX_W + 1 + i * (ROW_W + 2);
      for (int b = 0; b < ROW_W; b++) r[base+b] = sp_row[a][i][b];
      r[base+ROW_W]   = sp_retired[a][i];
      r[base+ROW_W+1] = sp_valid[a][i];
    end
    if (a == SPARE) begin
      for (int b = 0; b < WAY_W; b++) r[DAT_CHAIN_BITS+b] = m_way[b];
      r[DAT_CHAIN_BITS+WAY_W]   = m_bank;
      r[DAT_CHAIN_BITS+WAY_W+1] = m_valid;
    end
    return r;
  endfunction

  function automatic int phys_row_of(input int a, input int lrow);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (sp_valid[a][i] && !sp_retired[a][i] && sp_row[a][i] == lrow) return DAT_ROWS + i;
    end
    return lrow;
  endfunction

  function automatic logic [DAT_PHYS_BITS-1:0] phys_word_of(input int a,
                                                            input logic [DAT_BITS-1:0] data);
    logic [DAT_PHYS_BITS-1:0] w;
    w = '0;
    for (int j = 0; j < DAT_BITS; j++) begin
      if (col_valid[a] && j >= col_idx[a]) w[j+1] = data[j];
      else w[j] = data[j];
    end
    return w;
  endfunction

  function automatic logic [DAT_PHYS_BITS-1:0] phys_mask_of(input int a);
    logic [DAT_PHYS_BITS-1:0] m;
    m = '1;
    if (col_valid[a]) m[col_idx[a]] = 1'b0;
    return m;
  endfunction

  // The array a request reaches, as the map rules state it
  function automatic int target_of(input int bank, input int way, input bit to_spare);
    if (to_spare) return SPARE;
    if (m_valid && m_bank == bank && m_way == way) return SPARE;
    return bank * NUM_WAYS + way;
  endfunction

  //--------------------------------------------------------------------------
  // Macro access of every array, by model index
  //--------------------------------------------------------------------------
  event snap_ev;
  event flip_ev;
  int flip_arr;
  int flip_row;
  int flip_bit;
  logic [DAT_PHYS_BITS-1:0] snap[NUM_PHYS][DAT_PHYS_ROWS];
  bit ce_seen[NUM_PHYS];

`define CNM_SNAP(idx, ram) \
    always @(snap_ev) begin \
      for (int r = 0; r < DAT_PHYS_ROWS; r++) begin \
        logic [3*46-1:0] spare_word; \
        spare_word = {ram.g_spare[2].u_spare.mem[r%4], ram.g_spare[1].u_spare.mem[r%4], \
                      ram.g_spare[0].u_spare.mem[r%4]}; \
        if (r < DAT_ROWS / 2) snap[idx][r] = {ram.u_main_top.mem[r][0], ram.u_main_lo.mem[r]}; \
        else if (r < DAT_ROWS) snap[idx][r] = {ram.u_main_top.mem[r][0], ram.u_main_hi.mem[r-DAT_ROWS/2]}; \
        else snap[idx][r] = spare_word[DAT_PHYS_BITS-1:0]; \
      end \
    end

  for (genvar i = 0; i < 2; i++) begin : g_mem_bank
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_mem_way
      `CNM_SNAP(i * NUM_WAYS + w, g_bank[i].u_bp.g_dat[w].u_collar.u_ram.g_split)
      assign ce_seen[i*NUM_WAYS+w] = g_bank[i].u_bp.g_dat[w].u_collar.u_ram.i_ce;
    end
  end

  `CNM_SNAP(SPARE, u_dut.u_collar.u_ram.g_split)
  assign ce_seen[SPARE] = u_dut.u_collar.u_ram.i_ce;

  // Cell flips of the spare array, for the test path
  always @(flip_ev) begin
    if (flip_row < DAT_ROWS && flip_bit == DAT_BITS) begin
      u_dut.u_collar.u_ram.g_split.u_main_top.mem[flip_row][0] ^= 1'b1;
    end else if (flip_row < DAT_ROWS / 2) begin
      u_dut.u_collar.u_ram.g_split.u_main_lo.mem[flip_row][flip_bit] ^= 1'b1;
    end else if (flip_row < DAT_ROWS) begin
      u_dut.u_collar.u_ram.g_split.u_main_hi.mem[flip_row-DAT_ROWS/2][flip_bit] ^= 1'b1;
    end else if (flip_bit < 46) begin
      u_dut.u_collar.u_ram.g_split.g_spare[0].u_spare.mem[flip_row-DAT_ROWS][flip_bit] ^= 1'b1;
    end else if (flip_bit < 92) begin
      u_dut.u_collar.u_ram.g_split.g_spare[1].u_spare.mem[flip_row-DAT_ROWS][flip_bit-46] ^= 1'b1;
    end else begin
      u_dut.u_collar.u_ram.g_split.g_spare[2].u_spare.mem[flip_row-DAT_ROWS][flip_bit-92] ^= 1'b1;
    end
  end

  task automatic take_snapshot();
    ->snap_ev;
    #1;
  endtask

  //--------------------------------------------------------------------------
  // Monitor: read data, macro enables and reports, every cycle
  //--------------------------------------------------------------------------
  bit rd_pending[2];
  int rd_target[2];
  int rd_row[2];
  bit test_reads;
  int unsigned reads_checked;
  int unsigned spare_reads;
  int unsigned spare_writes;
  int unsigned mapped_requests;
  int unsigned flagged_requests;
  int unsigned reports_checked;
  int unsigned fail_reports;
  int unsigned not_nominal_offers;
  logic [DAT_PHYS_BITS-1:0] saved_spare[DAT_PHYS_ROWS];
  int unsigned loads_applied;
  int unsigned map_loads;
  fail_rpt_t exp_rpt[16][SLOTS_PER_BANK];
  bit load_pending;
  entry_load_t load_taken;
  bit reset_seen;

  task automatic unmap_entry(input int a, input int i);
    if (sp_valid[a][i] && !sp_retired[a][i]) lwritten[a][sp_row[a][i]] = 1'b0;
  endtask

  task automatic apply_load(input entry_load_t l);
    int a;
    if (l.bank / 2 != PAIR) return;
    if (l.map_load) begin
      m_valid = l.map.valid;
      m_bank = l.map.bank;
      m_way = l.map.way;
      map_loads++;
    end
    a = l.to_spare ? SPARE : (l.bank - HOME) * NUM_WAYS + l.way;
    if (l.clear) begin
      unmap_entry(a, l.clear_spare);
      sp_valid[a][l.clear_spare]   = 1'b0;
      sp_retired[a][l.clear_spare] = 1'b0;
      sp_row[a][l.clear_spare]     = l.row;
      if (l.clear_spare == l.spare) begin
        loads_applied++;
        return;
      end
    end
    unmap_entry(a, l.spare);
    sp_valid[a][l.spare]   = 1'b1;
    sp_retired[a][l.spare] = 1'b0;
    sp_row[a][l.spare]     = l.row;
    lwritten[a][l.row]     = 1'b0;
    pool[a][l.spare]       = l.row;
    loads_applied++;
  endtask

  always @(posedge clk) begin
    bit taken[2];
    bit exp_ce[NUM_PHYS];

    // Read data of the reads taken in the previous cycle
    for (int i = 0; i < 2; i++) begin
      if (rd_pending[i] && lwritten[rd_target[i]][rd_row[i]]) begin
        reads_checked++;
        if (dat_rdata[i] !== lmem[rd_target[i]][rd_row[i]]) begin
          fail($sformatf("bank %0d read of array %0d row %0d: %h, expected %h", HOME + i,
                         rd_target[i], rd_row[i], dat_rdata[i], lmem[rd_target[i]][rd_row[i]]));
        end
      end
      rd_pending[i] = 1'b0;
    end

    // In test mode only the home bank sees the spare's words
    if (test_reads && dat_rdata[1] !== '0) fail("bank 3 read data in a test of the spare");

    // Requests of this cycle and the macros they must enable, and no other
    for (int a = 0; a < NUM_PHYS; a++) exp_ce[a] = 1'b0;
    for (int i = 0; i < 2; i++) begin
      int a;
      taken[i] = rst_n === 1'b1 && dat_req[i].valid && dat_ready[i] === 1'b1;
      if (!taken[i]) continue;
      a = target_of(i, dat_req[i].way, dat_spare[i]);
      exp_ce[a] = 1'b1;
      if (a == SPARE && dat_spare[i]) flagged_requests++;
      else if (a == SPARE) mapped_requests++;
      if (dat_req[i].write) begin
        lmem[a][dat_req[i].addr] = dat_req[i].wdata;
        lwritten[a][dat_req[i].addr] = 1'b1;
        if (a == SPARE) spare_writes++;
      end else begin
        rd_pending[i] = 1'b1;
        rd_target[i] = a;
        rd_row[i] = dat_req[i].addr;
        if (a == SPARE) spare_reads++;
      end
    end
    if (rst_n === 1'b1 && func_en === 1'b1) begin
      for (int a = 0; a < NUM_PHYS; a++) begin
        if (ce_seen[a] !== exp_ce[a]) begin
          fail($sformatf("array %0d macro enable %b, expected %b (map %b/%0d/%0d)", a, ce_seen[a],
                         exp_ce[a], m_valid, m_bank, m_way));
        end
      end
    end

    // Supply not nominal: no port ready and no macro enabled. The enable
    // flags of the banks and of the spare follow their macros.
    if (rst_n === 1'b1) begin
      logic [NUM_WAYS-1:0] bank_ce[2];
      for (int i = 0; i < 2; i++) begin
        for (int w = 0; w < NUM_WAYS; w++) bank_ce[i][w] = ce_seen[i*NUM_WAYS+w];
        if (bank_ce_any[i] !== |bank_ce[i]) begin
          fail($sformatf("bank %0d chip enable flag %b, macro enables %h", HOME + i,
                         bank_ce_any[i], bank_ce[i]));
        end
      end
      if (spare_ce_flag !== ce_seen[SPARE]) begin
        fail($sformatf("spare chip enable flag %b, macro enable %b", spare_ce_flag, ce_seen[SPARE]));
      end
      if (not_nominal !== 1'b0) begin
        if (dat_ready !== '0) fail("ready high while the supply is not nominal");
        for (int a = 0; a < NUM_PHYS; a++) begin
          if (ce_seen[a] !== 1'b0) fail($sformatf("array %0d enabled while the supply is not nominal", a));
        end
        if (dat_req[0].valid || dat_req[1].valid || op.valid) not_nominal_offers++;
      end
    end

    // Loads take effect one edge after the port registers them
    if (load_pending) apply_load(load_taken);
    load_pending = 1'b0;
    if (entry_load.valid && rst_n === 1'b1) begin
      load_pending = 1'b1;
      load_taken   = entry_load;
    end

    // Reports of both banks; only slot 0 of the home bank can fail
    for (int i = 0; i < 2 && reset_seen; i++) begin
      for (int s = 0; s < SLOTS_PER_BANK; s++) begin
        fail_rpt_t want;
        want = (i == 0) ? exp_rpt[cyc%16][s] : '0;
        if (rpt[i][s] !== want) begin
          fail($sformatf("bank %0d slot %0d report %h, expected %h", HOME + i, s, rpt[i][s], want));
        end
      end
    end
    for (int s = 0; s < SLOTS_PER_BANK; s++) begin
      if (exp_rpt[cyc%16][s] != '0) fail_reports++;
      exp_rpt[cyc%16][s] = '0;
    end
    reports_checked++;
    if (rst_n === 1'b0) reset_seen = 1'b1;

    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog", test_name);
      $error("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

  //--------------------------------------------------------------------------
  // Chain: the two data segments and the spare segment side by side
  //--------------------------------------------------------------------------
  task automatic chain_load(input bit load = 1'b1);
    bit stream[3][$];
    int len;
    for (int i = 0; i < 2; i++) begin
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        bit [SPARE_CHAIN_BITS-1:0] r;
        r = pack_segment(i * NUM_WAYS + w);
        for (int b = 0; b < DAT_CHAIN_BITS; b++) stream[i].push_back(r[b]);
      end
    end
    begin
      bit [SPARE_CHAIN_BITS-1:0] r;
      r = pack_segment(SPARE);
      for (int b = 0; b < SPARE_CHAIN_BITS; b++) stream[2].push_back(r[b]);
    end
    len = stream[0].size();
    for (int pass = load ? 0 : 1; pass < 2; pass++) begin
      for (int n = 0; n < len; n++) begin
        int spare_n;
        @(negedge clk);
        spare_n = n - (len - stream[2].size());
        if (pass == 1) begin
          for (int i = 0; i < 2; i++) begin
            if (chain_dat_out[i] !== stream[i][n]) fail($sformatf("bank %0d chain bit %0d", HOME + i, n));
          end
          if (n < stream[2].size() && chain_spare_out !== stream[2][n]) begin
            fail($sformatf("spare chain bit %0d", n));
          end
        end
        chain_shift = 1'b1;
        chain_dat_in[0] = stream[0][n];
        chain_dat_in[1] = stream[1][n];
        chain_spare_in = (spare_n >= 0) ? stream[2][spare_n] : 1'($urandom);
      end
    end
    @(negedge clk);
    chain_shift = 1'b0;
  endtask

  task automatic new_map();
    m_valid = ($urandom % 4) != 0;
    m_bank = $urandom % 2;
    m_way = $urandom % NUM_WAYS;
  endtask

  task automatic reload();
    func_en = 1'b0;
    dat_req = '0;
    dat_spare = '0;
    entry_load = '0;
    repeat (2) @(negedge clk);
    for (int a = 0; a < NUM_PHYS; a++) random_repair(a);
    new_map();
    chain_load();
    for (int a = 0; a < NUM_PHYS; a++) begin
      for (int r = 0; r < DAT_ROWS; r++) lwritten[a][r] = 1'b0;
    end
  endtask

  //--------------------------------------------------------------------------
  // Functional traffic on both banks
  //--------------------------------------------------------------------------
  int unsigned load_percent;
  int unsigned load_gap;

  task automatic new_req(input int i);
    int way;
    int a;
    dat_req[i].valid = ($urandom % 100) < 75;
    dat_req[i].write = $urandom % 2;
    way = (($urandom % 3) == 0) ? m_way : $urandom % NUM_WAYS;
    dat_req[i].way = WAY_W'(way);
    // A request flagged for the spare comes only from the bank the map selects
    dat_spare[i] = dat_req[i].valid && (m_bank == i) && (($urandom % 6) == 0);
    a = target_of(i, way, dat_spare[i]);
    dat_req[i].addr = ROW_W'(($urandom % 2) ? pool[a][$urandom%8] : $urandom % DAT_ROWS);
    dat_req[i].wdata = {$urandom, $urandom, $urandom, $urandom};
  endtask

  // Entry loads of the pair's collars, the spare's entries and its map, and
  // loads of other pairs that must change nothing here
  task automatic drive_entry_load();
    int a;
    entry_load = '0;
    if (load_gap > 0) begin
      load_gap--;
      return;
    end
    if (($urandom % 100) >= load_percent) return;
    entry_load.valid = 1'b1;
    entry_load.bank = (($urandom % 5) == 0) ? 3'($urandom % NUM_BANKS) : 3'(HOME + $urandom % 2);
    entry_load.way = WAY_W'($urandom % NUM_WAYS);
    entry_load.to_spare = ($urandom % 2);
    entry_load.spare = SPARE_W'($urandom % NUM_SPARE_ROWS);
    entry_load.map_load = ($urandom % 4) == 0;
    entry_load.map = '{valid: ($urandom % 3) != 0, bank: 1'($urandom), way: WAY_W'($urandom)};
    a = entry_load.to_spare ? SPARE : (entry_load.bank % 2) * NUM_WAYS + entry_load.way;
    entry_load.row = ROW_W'(($urandom % 2) ? pool[a][$urandom%8] : $urandom % DAT_ROWS);
    entry_load.clear = $urandom % 2;
    entry_load.clear_spare = SPARE_W'($urandom % NUM_SPARE_ROWS);
    if (entry_load.bank / 2 == PAIR) begin
      for (int j = 0; j < NUM_SPARE_ROWS; j++) begin
        if (j != entry_load.spare && sp_valid[a][j] && sp_row[a][j] == entry_load.row) begin
          entry_load.clear = 1'b1;
          entry_load.clear_spare = SPARE_W'(j);
        end
      end
    end
    load_gap = 2;
  endtask

  bit map_settling;
  int unsigned flip_percent;

  task automatic traffic(input int cycles, input bit toggle_en);
    repeat (cycles) begin
      @(negedge clk);
      if (ENTRY_LOAD) drive_entry_load();
      if (flip_percent > 0 && ($urandom % 100) < flip_percent) not_nominal = !not_nominal;
      map_settling = entry_load.valid && entry_load.map_load && (entry_load.bank / 2 == PAIR);
      if (toggle_en) begin
        if (func_en && ($urandom % 100) < 5) func_en = 1'b0;
        else if (!func_en && ($urandom % 100) < 30) func_en = 1'b1;
      end
      for (int i = 0; i < 2; i++) begin
        if (!dat_req[i].valid || (dat_ready[i] === 1'b1)) new_req(i);
        // Keep flagged requests off the cycles in which the map's bank may change
        if (load_pending || map_settling) dat_spare[i] = 1'b0;
        if (dat_spare[i] && m_bank != i) dat_spare[i] = 1'b0;
        if (!dat_req[i].valid) dat_spare[i] = 1'b0;
      end
    end
    @(negedge clk);
    dat_req = '0;
    dat_spare = '0;
    entry_load = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic check_physical();
    int checked;
    checked = 0;
    take_snapshot();
    for (int a = 0; a < NUM_PHYS; a++) begin
      for (int r = 0; r < DAT_ROWS; r++) begin
        if (lwritten[a][r]) begin
          int prow;
          logic [DAT_PHYS_BITS-1:0] want;
          logic [DAT_PHYS_BITS-1:0] mask;
          prow = phys_row_of(a, r);
          want = phys_word_of(a, lmem[a][r]);
          mask = phys_mask_of(a);
          checked++;
          if ((snap[a][prow] & mask) !== (want & mask)) begin
            fail($sformatf("array %0d row %0d at physical row %0d: %h, expected %h", a, r, prow,
                           snap[a][prow] & mask, want & mask));
          end
        end
      end
    end
    $display("physical placement: %0d words checked", checked);
  endtask

  //--------------------------------------------------------------------------
  // Test of the spare through the home bank
  //--------------------------------------------------------------------------
  logic [DAT_PHYS_BITS-1:0] stored[DAT_PHYS_ROWS];
  bit cell_written[DAT_PHYS_ROWS];

  function automatic logic [DAT_PHYS_BITS-1:0] background(input int bg, input int addr,
                                                          input bit value);
    logic [DAT_PHYS_BITS-1:0] w;
    for (int j = 0; j < DAT_PHYS_BITS; j++) begin
      bit b;
      case (bg)
        0: b = 0;
        1: b = j[0] ^ addr[0];
        2: b = addr[2];
        3: b = j[0];
        default: b = (j >> (bg - 4)) & 1;
      endcase
      w[j] = b ^ value;
    end
    return w;
  endfunction

  function automatic fail_rpt_t report_of(input logic [DAT_PHYS_BITS-1:0] got,
                                          input logic [DAT_PHYS_BITS-1:0] want);
    fail_rpt_t r;
    int count;
    logic [DAT_PHYS_BITS-1:0] diff;
    diff = got ^ want;
    r = '0;
    count = 0;
    for (int j = DAT_BITS - 1; j >= 0; j--) begin
      if (diff[j]) begin
        count++;
        r.idx = BIT_IDX_W'(j);
      end
    end
    r.fail  = count > 0;
    r.multi = count > 1;
    r.spio  = diff[DAT_BITS];
    return r;
  endfunction

  // Ids around the spare's must not activate it
  task automatic activate_spare(input arr_type_e t);
    @(negedge clk);
    sess_type = t;
    act = '0;
    act.clear = 1'b1;
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      act = '0;
      act.valid = 1'b1;
      act.id = ARRAY_ID_W'((n == 0) ? SPARE_ID - 1 : (n == 1) ? SPARE_ID + 1 : SPARE_ID - 2);
    end
    @(negedge clk);
    act = '0;
    @(negedge clk);
    if (spare_active !== 1'b0) fail("another id activated the spare");
    act.valid = 1'b1;
    act.id = ARRAY_ID_W'(SPARE_ID);
    @(negedge clk);
    act = '0;
    @(negedge clk);
    if (spare_active !== 1'b1) fail("the spare's id did not activate it");
  endtask

  // Operations dropped while the supply is not nominal leave the model alone
  task automatic test_pass(input bit write, input bit value, input int bg, input bit descending,
                           input bit dropped = 1'b0);
    for (int n = 0; n < DAT_PHYS_ROWS; n++) begin
      int r;
      r = descending ? DAT_PHYS_ROWS - 1 - n : n;
      @(negedge clk);
      while (($urandom % 8) == 0) begin
        op = '0;
        @(negedge clk);
      end
      op = '0;
      op.valid = 1'b1;
      op.write = write;
      op.value = value;
      op.bg = BG_W'(bg);
      op.addr = PHYS_ADDR_W'(r);
      if (dropped) begin
        op.cmp = !write;
      end else if (write) begin
        stored[r] = background(bg, r, value);
        cell_written[r] = 1'b1;
      end else begin
        op.cmp = cell_written[r] && (($urandom % 10) != 0);
        if (op.cmp) exp_rpt[(cyc+RPT_DELAY)%16][0] = report_of(stored[r], background(bg, r, value));
      end
    end
    @(negedge clk);
    op = '0;
    repeat (RPT_DELAY + 2) @(negedge clk);
  endtask

  task automatic corrupt(input int count);
    for (int n = 0; n < count; n++) begin
      flip_row = (($urandom % 4) == 0) ? DAT_ROWS + $urandom % NUM_SPARE_ROWS : $urandom % DAT_ROWS;
      flip_bit = $urandom % DAT_PHYS_BITS;
      ->flip_ev;
      #1;
      stored[flip_row][flip_bit] = ~stored[flip_row][flip_bit];
    end
  endtask

  // The map may name either bank, the test still runs through the home bank
  task automatic test_spare(input arr_type_e t, input bit map_bank);
    int bg;
    bit value;
    func_en = 1'b0;
    dat_req = '0;
    repeat (3) @(negedge clk);
    for (int a = 0; a < NUM_PHYS; a++) random_repair(a);
    new_map();
    m_bank = map_bank;
    chain_load();
    activate_spare(t);
    for (int r = 0; r < DAT_PHYS_ROWS; r++) cell_written[r] = 1'b0;
    bg = $urandom % int'(BG_INTRA + 9);
    value = $urandom % 2;
    test_reads = 1'b1;
    test_pass(1'b1, value, bg, 1'b0);
    take_snapshot();
    for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
      if (snap[SPARE][r] !== stored[r]) begin
        fail($sformatf("spare physical row %0d holds %h, the test wrote %h", r, snap[SPARE][r], stored[r]));
        break;
      end
    end
    corrupt(10);
    test_pass(1'b0, value, bg, 1'b1);
    test_pass(1'b0, !value, bg, 1'b0);
    test_reads = 1'b0;
    @(negedge clk);
    act = '0;
    act.clear = 1'b1;
    @(negedge clk);
    act = '0;
  endtask

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    void'($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    rst_n = 1'b0;
    func_en = 1'b0;
    dat_req = '0;
    dat_spare = '0;
    sess_type = ARR_DAT;
    act = '0;
    op = '0;
    chain_shift = 1'b0;
    chain_dat_in = '0;
    chain_spare_in = 1'b0;
    entry_load = '0;
    load_pending = 1'b0;
    load_percent = 0;
    load_gap = 0;
    test_reads = 1'b0;
    map_settling = 1'b0;
    not_nominal = 1'b0;
    flip_percent = 0;
    not_nominal_offers = 0;
    reset_seen = 1'b0;
    cyc = 0;
    errors = 0;
    for (int n = 0; n < 16; n++) exp_rpt[n] = '{default: '0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Reset cleared the map
    if (map.valid !== 1'b0) fail("map valid after reset");

    $display("phase: functional traffic under random maps");
    for (int round = 0; round < 6; round++) begin
      reload();
      func_en = 1'b1;
      traffic(2500, 1'b1);
      func_en = 1'b1;
      check_physical();
      // The chain reads back what it loaded
      func_en = 1'b0;
      repeat (2) @(negedge clk);
      chain_load(1'b0);
    end

    if (ENTRY_LOAD) begin
      $display("phase: entry and map loads under traffic");
      for (int round = 0; round < 3; round++) begin
        reload();
        func_en = 1'b1;
        load_percent = 30;
        traffic(3000, 1'b0);
        load_percent = 0;
        check_physical();
        func_en = 1'b0;
        repeat (2) @(negedge clk);
        chain_load(1'b0);
      end
      $display("loads applied: %0d, map loads: %0d", loads_applied, map_loads);
    end

    $display("phase: test of the spare through bank %0d", HOME);
    test_spare(ARR_SPARE, 1'b1);
    test_spare(ARR_DAT, 1'b0);

    // Functional traffic again after the test, with the repair reloaded
    reload();
    func_en = 1'b1;
    traffic(1000, 1'b0);
    check_physical();

    // Supply not nominal in mid-traffic, with the spare mapped and flagged
    // requests, and in a test of the spare through the home bank
    $display("phase: not nominal under traffic");
    for (int round = 0; round < 2; round++) begin
      reload();
      func_en = 1'b1;
      flip_percent = 4;
      traffic(2500, 1'b0);
      flip_percent = 0;
      not_nominal = 1'b0;
      check_physical();
    end
    func_en = 1'b0;
    repeat (3) @(negedge clk);
    activate_spare(ARR_SPARE);
    take_snapshot();
    saved_spare = snap[SPARE];
    not_nominal = 1'b1;
    test_pass(1'b1, 1'b0, 0, 1'b0, 1'b1);
    test_pass(1'b1, 1'b1, 1, 1'b1, 1'b1);
    not_nominal = 1'b0;
    take_snapshot();
    for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
      if (snap[SPARE][r] !== saved_spare[r]) begin
        fail($sformatf("spare physical row %0d written while the supply is not nominal", r));
        break;
      end
    end
    @(negedge clk);
    act = '0;
    act.clear = 1'b1;
    @(negedge clk);
    act = '0;

    repeat (10) @(negedge clk);
    $display("checked: %0d reads, %0d spare reads, %0d spare writes, %0d mapped, %0d flagged, %0d fail reports",
             reads_checked, spare_reads, spare_writes, mapped_requests, flagged_requests, fail_reports);
    $display("not nominal: %0d cycles with a request or test operation offered", not_nominal_offers);
    if (reads_checked < 1000 || spare_reads < 200 || spare_writes < 200 || mapped_requests < 200 ||
        not_nominal_offers < 300 ||
        flagged_requests < 100 || fail_reports < 20 || (ENTRY_LOAD && (loads_applied < 100 || map_loads < 20))) begin
      fail("too little checked");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $error("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
