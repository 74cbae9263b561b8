// Unit testbench of one bank port with its collars and the plain macro models
module tb_bank_port #(
    parameter bit ENTRY_LOAD = 1'b0
);
  import cnm_pkg::*;

  localparam int unsigned BANK = 5;
  localparam int unsigned NUM_LOCAL = NUM_WAYS + TAGS_PER_BANK + SFS_PER_BANK;  // 22
  localparam int unsigned FIRST_TAG = NUM_WAYS;
  localparam int unsigned FIRST_SF = NUM_WAYS + TAGS_PER_BANK;
  localparam int unsigned RPT_DELAY = 5;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 20;

  // Clock, cycle count and watchdog
  logic clk;
  int unsigned cyc;
  int unsigned errors;
  string test_name = ENTRY_LOAD ? "bank_port_load" : "bank_port";

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic rst_n;
  logic func_en;
  logic not_nominal;
  logic ce_any;
  dat_req_t dat_req;
  logic dat_ready;
  dat_rdata_t dat_rdata;
  tag_req_t tag_req;
  logic tag_ready;
  tag_rdata_t tag_rdata;
  sf_req_t sf_req;
  logic sf_ready;
  sf_rdata_t sf_rdata;
  logic port_err;
  arr_type_e sess_type;
  act_cmd_t act;
  test_op_t op;
  fail_rpt_t [SLOTS_PER_BANK-1:0] rpt;
  logic chain_shift;
  logic chain_dat_in;
  logic chain_dat_out;
  logic chain_tag_in;
  logic chain_tag_out;
  logic chain_sf_in;
  logic chain_sf_out;
  entry_load_t entry_load;

  cnm_bank_port #(
      .BANK      (BANK),
      .ENTRY_LOAD(ENTRY_LOAD)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_en    (func_en),
      .i_func_mode  (func_en),
      .i_not_nominal(not_nominal),
      .i_dat_req    (dat_req),
      .o_dat_ready  (dat_ready),
      .o_dat_rdata  (dat_rdata),
      .i_tag_req    (tag_req),
      .o_tag_ready  (tag_ready),
      .o_tag_rdata  (tag_rdata),
      .i_sf_req     (sf_req),
      .o_sf_ready   (sf_ready),
      .o_sf_rdata   (sf_rdata),
      .o_port_err   (port_err),
      .i_type       (sess_type),
      .i_act        (act),
      .i_op         (op),
      .o_rpt        (rpt),
      .o_ce_any     (ce_any),
      .i_chain_shift(chain_shift),
      .i_chain_dat  (chain_dat_in),
      .o_chain_dat  (chain_dat_out),
      .i_chain_tag  (chain_tag_in),
      .o_chain_tag  (chain_tag_out),
      .i_chain_sf   (chain_sf_in),
      .o_chain_sf   (chain_sf_out),
      .i_entry_load (entry_load),
      .i_dat_spare    (1'b0),
      .i_spare_map    ('0),
      .i_spare_spare  ('0),
      .i_spare_col    ('0),
      .i_spare_rdata  ('0),
      .o_spare_func_ce(),
      .o_spare_func_we(),
      .o_spare_row    (),
      .o_spare_wdata  (),
      .o_test_mode    (),
      .o_spare_test_ce(),
      .o_spare_test_we(),
      .o_spare_act_set(),
      .i_spare_active (1'b0),
      .o_spare_load   (),
      .o_load_hit     (),
      .o_load_set     (),
      .o_load_row     ()
  );

  // Local array numbering: data ways 0-15, tags 16-19, snoop filters 20-21
  function automatic arr_type_e type_of(int a);
    if (a < FIRST_TAG) return ARR_DAT;
    if (a < FIRST_SF) return ARR_TAG;
    return ARR_SF;
  endfunction

  function automatic int slot_of(int a);
    if (a < FIRST_TAG) return a % SLOTS_PER_BANK;
    if (a < FIRST_SF) return a - FIRST_TAG;
    return a - FIRST_SF;
  endfunction

  function automatic int id_of(int a);
    if (a < FIRST_TAG) return BANK * NUM_WAYS + a;
    if (a < FIRST_SF) return TAG_ID_BASE + BANK * TAGS_PER_BANK + a - FIRST_TAG;
    return SF_ID_BASE + BANK * SFS_PER_BANK + a - FIRST_SF;
  endfunction

  function automatic int lbits_of(int a);
    case (type_of(
        a
    ))
      ARR_DAT: return DAT_BITS;
      ARR_TAG: return TAG_BITS;
      default: return SF_BITS;
    endcase
  endfunction

  function automatic int lrows_of(int a);
    return (type_of(a) == ARR_DAT) ? DAT_ROWS : TAG_ROWS;
  endfunction

  function automatic int lrow_w_of(int a);
    return (type_of(a) == ARR_DAT) ? ROW_W : SET_W;
  endfunction

  function automatic int chain_w_of(int a);
    return (type_of(a) == ARR_DAT) ? DAT_CHAIN_BITS : NARROW_CHAIN_BITS;
  endfunction

  function automatic int first_of(arr_type_e t);
    case (t)
      ARR_DAT: return 0;
      ARR_TAG: return FIRST_TAG;
      default: return FIRST_SF;
    endcase
  endfunction

  function automatic int count_of(arr_type_e t);
    case (t)
      ARR_DAT: return NUM_WAYS;
      ARR_TAG: return TAGS_PER_BANK;
      default: return SFS_PER_BANK;
    endcase
  endfunction

  // Error reporting
  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
    end
  endtask

  //--------------------------------------------------------------------------
  // Repair register contents, as loaded through the chain
  //--------------------------------------------------------------------------
  bit sp_valid[NUM_LOCAL][NUM_SPARE_ROWS];
  bit sp_retired[NUM_LOCAL][NUM_SPARE_ROWS];
  int sp_row[NUM_LOCAL][NUM_SPARE_ROWS];
  bit col_valid[NUM_LOCAL];
  int col_idx[NUM_LOCAL];

  // Random contents: spares for random rows, a few retired (mostly with the
  // valid bit cleared as the chain loads them, sometimes with it set), never
  // two valid entries for one row, and a random failing I/O
  task automatic random_repair(input int a);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      bit clash;
      sp_retired[a][i] = ($urandom % 5) == 0;
      sp_valid[a][i]   = sp_retired[a][i] ? (($urandom % 4) == 0) : (($urandom % 3) != 0);
      do begin
        sp_row[a][i] = $urandom % lrows_of(a);
        clash = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (sp_valid[a][i] && sp_valid[a][j] && sp_row[a][j] == sp_row[a][i]) clash = 1'b1;
        end
      end while (clash);
    end
    col_valid[a] = ($urandom % 3) != 0;
    case ($urandom % 8)
      0: col_idx[a] = 0;
      1: col_idx[a] = lbits_of(a) - 1;
      default: col_idx[a] = $urandom % lbits_of(a);
    endcase
  endtask

  // Reset clears the valid bits
  task automatic clear_repair_valid();
    for (int a = 0; a < NUM_LOCAL; a++) begin
      for (int i = 0; i < NUM_SPARE_ROWS; i++) sp_valid[a][i] = 1'b0;
      col_valid[a] = 1'b0;
    end
  endtask

  function automatic bit [DAT_CHAIN_BITS-1:0] pack_repair(input int a);
    bit [DAT_CHAIN_BITS-1:0] r;
    int ew;
    int base;
    r  = '0;
    ew = 2 + lrow_w_of(a);
    for (int b = 0; b < BIT_IDX_W; b++) r[b] = col_idx[a][b];
    r[BIT_IDX_W] = col_valid[a];
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      base = BIT_IDX_W + 1 + i * ew;
      for (int b = 0; b < lrow_w_of(a); b++) r[base+b] = sp_row[a][i][b];
      r[base+lrow_w_of(a)]   = sp_retired[a][i];
      r[base+lrow_w_of(a)+1] = sp_valid[a][i];
    end
    return r;
  endfunction

  // Logical to physical mapping, as the interface document states it
  function automatic int phys_row_of(input int a, input int lrow);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (sp_valid[a][i] && !sp_retired[a][i] && sp_row[a][i] == lrow) return lrows_of(a) + i;
    end
    return lrow;
  endfunction

  function automatic logic [MAX_PHYS_BITS-1:0] phys_word_of(input int a,
                                                            input logic [DAT_BITS-1:0] data);
    logic [MAX_PHYS_BITS-1:0] w;
    int width;
    width = lbits_of(a);
    w = '0;
    for (int j = 0; j < width; j++) begin
      if (col_valid[a] && j >= col_idx[a]) w[j+1] = data[j];
      else w[j] = data[j];
    end
    return w;
  endfunction

  function automatic logic [MAX_PHYS_BITS-1:0] width_mask(input int a);
    return (MAX_PHYS_BITS'(1) << (lbits_of(a) + 1)) - 1;
  endfunction

  // Physical bits the mapping defines (the failing I/O itself holds anything)
  function automatic logic [MAX_PHYS_BITS-1:0] phys_mask_of(input int a);
    logic [MAX_PHYS_BITS-1:0] m;
    m = '0;
    for (int j = 0; j <= lbits_of(a); j++) m[j] = 1'b1;
    if (col_valid[a]) m[col_idx[a]] = 1'b0;
    return m;
  endfunction

  //--------------------------------------------------------------------------
  // Logical memory model
  //--------------------------------------------------------------------------
  logic [DAT_BITS-1:0] lmem[NUM_LOCAL][DAT_ROWS];
  bit lwritten[NUM_LOCAL][DAT_ROWS];

  int pool[NUM_LOCAL][8];

  task automatic clear_lmem();
    for (int a = 0; a < NUM_LOCAL; a++) begin
      for (int r = 0; r < DAT_ROWS; r++) lwritten[a][r] = 1'b0;
    end
  endtask

  //--------------------------------------------------------------------------
  // Macro access: snapshots of every physical array and single-bit flips,
  // through hierarchical references into the macro models
  //--------------------------------------------------------------------------
  event snap_ev;
  event flip_ev;
  int flip_arr;
  int flip_row;
  int flip_bit;
  logic [MAX_PHYS_BITS-1:0] snap[NUM_LOCAL][DAT_PHYS_ROWS];

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_mem_dat
    function automatic logic [MAX_PHYS_BITS-1:0] get(input int r);
      logic [3*46-1:0] spare;
      if (r < DAT_ROWS / 2) begin
        return {
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_top.mem[r][0],
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_lo.mem[r]
        };
      end
      if (r < DAT_ROWS) begin
        return {
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_top.mem[r][0],
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_hi.mem[r-DAT_ROWS/2]
        };
      end
      spare = {
        u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[2].u_spare.mem[r-DAT_ROWS],
        u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[1].u_spare.mem[r-DAT_ROWS],
        u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[0].u_spare.mem[r-DAT_ROWS]
      };
      return spare[MAX_PHYS_BITS-1:0];
    endfunction

    always @(snap_ev) begin
      for (int r = 0; r < DAT_PHYS_ROWS; r++) snap[w][r] = get(r);
    end

    always @(flip_ev) begin
      if (flip_arr == w) begin
        if (flip_row < DAT_ROWS && flip_bit == DAT_BITS) begin
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_top.mem[flip_row][0] =
              ~u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_top.mem[flip_row][0];
        end else if (flip_row < DAT_ROWS / 2) begin
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_lo.mem[flip_row][flip_bit] =
              ~u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_lo.mem[flip_row][flip_bit];
        end else if (flip_row < DAT_ROWS) begin
          u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_hi.mem[flip_row-DAT_ROWS/2][flip_bit] =
              ~u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_hi.mem[flip_row-DAT_ROWS/2][flip_bit];
        end else if (flip_bit < 46) begin
          u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[0].u_spare.mem[flip_row-DAT_ROWS][flip_bit] =
              ~u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[0].u_spare.mem[flip_row-DAT_ROWS][flip_bit];
        end else if (flip_bit < 92) begin
          u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[1].u_spare.mem[flip_row-DAT_ROWS][flip_bit-46] =
              ~u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[1].u_spare.mem[flip_row-DAT_ROWS][flip_bit-46];
        end else begin
          u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[2].u_spare.mem[flip_row-DAT_ROWS][flip_bit-92] =
              ~u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[2].u_spare.mem[flip_row-DAT_ROWS][flip_bit-92];
        end
      end
    end
  end

  for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_mem_tag
    always @(snap_ev) begin
      for (int r = 0; r < TAG_PHYS_ROWS; r++) begin
        snap[FIRST_TAG+t][r] = MAX_PHYS_BITS'(u_dut.g_tag[t].u_collar.u_ram.g_tag_macro.u_main.mem[r][TAG_PHYS_BITS-1:0]);
      end
    end

    always @(flip_ev) begin
      if (flip_arr == FIRST_TAG + t) begin
        u_dut.g_tag[t].u_collar.u_ram.g_tag_macro.u_main.mem[flip_row][flip_bit] =
            ~u_dut.g_tag[t].u_collar.u_ram.g_tag_macro.u_main.mem[flip_row][flip_bit];
      end
    end
  end

  for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_mem_sf
    always @(snap_ev) begin
      for (int r = 0; r < SF_PHYS_ROWS; r++) begin
        snap[FIRST_SF+s][r] = MAX_PHYS_BITS'(u_dut.g_sf[s].u_collar.u_ram.g_sf_macro.u_main.mem[r][SF_PHYS_BITS-1:0]);
      end
    end

    always @(flip_ev) begin
      if (flip_arr == FIRST_SF + s) begin
        u_dut.g_sf[s].u_collar.u_ram.g_sf_macro.u_main.mem[flip_row][flip_bit] =
            ~u_dut.g_sf[s].u_collar.u_ram.g_sf_macro.u_main.mem[flip_row][flip_bit];
      end
    end
  end

  task automatic take_snapshot();
    ->snap_ev;
    #1;
  endtask

  task automatic flip_cell(input int a, input int r, input int b);
    flip_arr = a;
    flip_row = r;
    flip_bit = b;
    ->flip_ev;
    #1;
  endtask

  // Chip enables at the macro pins of every array
  logic [NUM_LOCAL-1:0] macro_ce;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_ce_dat
    assign macro_ce[w] = u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_lo.ce_in |
        u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_hi.ce_in |
        u_dut.g_dat[w].u_collar.u_ram.g_split.u_main_top.ce_in |
        u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[0].u_spare.ce_in |
        u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[1].u_spare.ce_in |
        u_dut.g_dat[w].u_collar.u_ram.g_split.g_spare[2].u_spare.ce_in;
  end
  for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_ce_tag
    assign macro_ce[FIRST_TAG+t] = u_dut.g_tag[t].u_collar.u_ram.g_tag_macro.u_main.ce_in;
  end
  for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_ce_sf
    assign macro_ce[FIRST_SF+s] = u_dut.g_sf[s].u_collar.u_ram.g_sf_macro.u_main.ce_in;
  end

  //--------------------------------------------------------------------------
  // Monitor: ready, functional reads, port error and slot reports, every cycle
  //--------------------------------------------------------------------------
  int unsigned not_nominal_cycles;
  int unsigned not_nominal_offers;
  bit prev_enabled;
  bit reset_seen;
  bit dat_taken;
  bit tag_taken;
  bit sf_taken;
  bit dat_rd_pending;
  int dat_rd_way;
  int dat_rd_row;
  bit tag_rd_pending;
  bit sf_rd_pending;
  int narrow_rd_set;
  int sf_rd_set;
  bit port_err_expected;
  int unsigned reads_checked;
  int unsigned writes_taken;
  int unsigned port_errs_seen;
  int unsigned reports_checked;
  int unsigned fail_reports;
  fail_rpt_t exp_rpt[16][SLOTS_PER_BANK];

  // Entry load model. A clear that names the entry being set clears it and
  // sets nothing. A row whose mapping changes holds an unknown word until it
  // is written.
  bit load_pending;
  entry_load_t load_taken;
  int unsigned loads_applied;

  task automatic unmap_entry(input int a, input int i);
    if (sp_valid[a][i] && !sp_retired[a][i]) lwritten[a][sp_row[a][i]] = 1'b0;
  endtask

  task automatic apply_load(input entry_load_t l);
    int a;
    if (l.bank != BANK) return;
    a = l.way;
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

  function automatic bit multi_strobe(input logic [3:0] strobe);
    return $countones(strobe) > 1;
  endfunction

  task automatic check_read(input int a, input int row, input logic [DAT_BITS-1:0] got);
    logic [DAT_BITS-1:0] mask;
    mask = '0;
    for (int j = 0; j < lbits_of(a); j++) mask[j] = 1'b1;
    if (lwritten[a][row]) begin
      reads_checked++;
      if ((got & mask) !== (lmem[a][row] & mask)) begin
        fail($sformatf(
             "read array %0d row %0d: got %h expected %h", a, row, got & mask, lmem[a][row] & mask
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    bit enabled;

    // Ready: low in reset and without func_en, high after one enabled cycle,
    // and low while the supply is not nominal
    enabled = (rst_n === 1'b1) && (func_en === 1'b1);
    if (!enabled && (dat_ready !== 1'b0 || tag_ready !== 1'b0 || sf_ready !== 1'b0)) begin
      fail("ready high in reset or without func_en");
    end
    if (not_nominal !== 1'b0 && (dat_ready !== 1'b0 || tag_ready !== 1'b0 || sf_ready !== 1'b0)) begin
      fail("ready high while the supply is not nominal");
    end
    if (enabled && prev_enabled && not_nominal === 1'b0 &&
        (dat_ready !== 1'b1 || tag_ready !== 1'b1 || sf_ready !== 1'b1)) begin
      fail("ready low while enabled");
    end

    // Chip enables: none while the supply is not nominal, and the bank's
    // flag is the OR of the macros' enables
    if (rst_n === 1'b1) begin
      if (ce_any !== |macro_ce) begin
        fail($sformatf("chip enable flag %b, macro enables %h", ce_any, macro_ce));
      end
      if (not_nominal !== 1'b0 && macro_ce != '0) begin
        fail($sformatf("macro enables %h while the supply is not nominal", macro_ce));
      end
    end
    if (not_nominal === 1'b1) begin
      not_nominal_cycles++;
      if (dat_req.valid || tag_req.valid || sf_req.valid || (op.valid && func_en === 1'b0)) begin
        not_nominal_offers++;
      end
    end
    if (!prev_enabled && (dat_ready !== 1'b0)) begin
      fail("ready high in the first enabled cycle");
    end

    // Read data of the requests taken in the previous cycle
    if (dat_rd_pending) begin
      check_read(dat_rd_way, dat_rd_row, dat_rdata);
    end
    if (tag_rd_pending) begin
      for (int t = 0; t < TAGS_PER_BANK; t++)
      check_read(FIRST_TAG + t, narrow_rd_set, DAT_BITS'(tag_rdata[t]));
    end
    if (sf_rd_pending) begin
      for (int s = 0; s < SFS_PER_BANK; s++)
      check_read(FIRST_SF + s, sf_rd_set, DAT_BITS'(sf_rdata[s]));
    end
    if (reset_seen && port_err !== port_err_expected) begin
      fail($sformatf("port_err %b, expected %b", port_err, port_err_expected));
    end
    if (port_err === 1'b1) port_errs_seen++;

    // Requests taken in this cycle
    dat_taken = dat_req.valid && dat_ready === 1'b1;
    tag_taken = tag_req.valid && tag_ready === 1'b1;
    sf_taken = sf_req.valid && sf_ready === 1'b1;
    dat_rd_pending = 1'b0;
    tag_rd_pending = 1'b0;
    sf_rd_pending = 1'b0;
    port_err_expected = 1'b0;

    if (dat_taken) begin
      if (dat_req.write) begin
        lmem[dat_req.way][dat_req.addr] = dat_req.wdata;
        lwritten[dat_req.way][dat_req.addr] = 1'b1;
        writes_taken++;
      end else begin
        dat_rd_pending = 1'b1;
        dat_rd_way = dat_req.way;
        dat_rd_row = dat_req.addr;
      end
    end

    if (tag_taken) begin
      if (multi_strobe(tag_req.wstrb)) begin
        port_err_expected = 1'b1;
      end else if (tag_req.wstrb == '0) begin
        tag_rd_pending = 1'b1;
        narrow_rd_set  = tag_req.set;
      end else begin
        for (int t = 0; t < TAGS_PER_BANK; t++) begin
          if (tag_req.wstrb[t]) begin
            lmem[FIRST_TAG+t][tag_req.set] = DAT_BITS'(tag_req.wdata);
            lwritten[FIRST_TAG+t][tag_req.set] = 1'b1;
          end
        end
        writes_taken++;
      end
    end

    if (sf_taken) begin
      if (multi_strobe(4'(sf_req.wstrb))) begin
        port_err_expected = 1'b1;
      end else if (sf_req.wstrb == '0) begin
        sf_rd_pending = 1'b1;
        sf_rd_set = sf_req.set;
      end else begin
        for (int s = 0; s < SFS_PER_BANK; s++) begin
          if (sf_req.wstrb[s]) begin
            lmem[FIRST_SF+s][sf_req.set] = DAT_BITS'(sf_req.wdata);
            lwritten[FIRST_SF+s][sf_req.set] = 1'b1;
          end
        end
        writes_taken++;
      end
    end

    // An entry load taken at the previous edge changes the mapping at this
    // one, after the requests of this edge
    if (load_pending) apply_load(load_taken);
    load_pending = 1'b0;
    if (entry_load.valid && rst_n === 1'b1) begin
      load_pending = 1'b1;
      load_taken   = entry_load;
    end

    // Reset clears the repair valid bits, so the logical contents move
    if (rst_n !== 1'b1) begin
      clear_repair_valid();
      clear_lmem();
      dat_rd_pending = 1'b0;
      tag_rd_pending = 1'b0;
      sf_rd_pending = 1'b0;
      port_err_expected = 1'b0;
    end

    // Slot reports of this cycle
    for (int s = 0; s < SLOTS_PER_BANK; s++) begin
      if (reset_seen && rpt[s] !== exp_rpt[cyc%16][s]) begin
        fail($sformatf("slot %0d report %h, expected %h", s, rpt[s], exp_rpt[cyc%16][s]));
      end
      if (exp_rpt[cyc%16][s] != '0) fail_reports++;
      exp_rpt[cyc%16][s] = '0;
    end
    reports_checked++;

    prev_enabled = enabled;
    if (rst_n === 1'b0) reset_seen = 1'b1;
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cyc);
      $error("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

  // Traffic and test path state
  int unsigned load_percent;
  int unsigned load_gap;
  int unsigned flip_percent;
  logic [MAX_PHYS_BITS-1:0] stored[NUM_LOCAL][DAT_PHYS_ROWS];
  bit cell_written[NUM_LOCAL][DAT_PHYS_ROWS];
  bit active[NUM_LOCAL];
  logic [MAX_PHYS_BITS-1:0] saved[NUM_LOCAL][DAT_PHYS_ROWS];

  // The steps below are static methods of a class, so that Verilator builds
  // each body once instead of inlining it at every call
  class bank_steps;

    //--------------------------------------------------------------------------
    // Functional traffic
    //--------------------------------------------------------------------------

    // Rows used often: the spare entries' rows and a few random ones
    static task make_pools();
      for (int a = 0; a < NUM_LOCAL; a++) begin
        for (int i = 0; i < 8; i++) begin
          pool[a][i] = (i < NUM_SPARE_ROWS) ? sp_row[a][i] : $urandom % lrows_of(a);
        end
      end
    endtask

    static function int pick_row(input int a);
      if ($urandom % 2) return pool[a][$urandom%8];
      return $urandom % lrows_of(a);
    endfunction

    static task new_dat_req();
      dat_req.valid = ($urandom % 100) < 70;
      dat_req.write = $urandom % 2;
      dat_req.way   = $urandom % NUM_WAYS;
      dat_req.addr  = pick_row(dat_req.way);
      dat_req.wdata = {$urandom, $urandom, $urandom, $urandom};
    endtask

    static task new_tag_req();
      int kind;
      kind = $urandom % 10;
      tag_req.valid = ($urandom % 100) < 70;
      tag_req.wstrb = (kind < 4) ? '0 : (kind < 9) ? 4'(1 << ($urandom % TAGS_PER_BANK)) : 4'($urandom | 3);
      tag_req.set = pick_row(FIRST_TAG + $urandom % TAGS_PER_BANK);
      tag_req.wdata = {$urandom, $urandom, $urandom, $urandom};
    endtask

    static task new_sf_req();
      int kind;
      kind = $urandom % 10;
      sf_req.valid = ($urandom % 100) < 70;
      sf_req.wstrb = (kind < 4) ? '0 : (kind < 9) ? 2'(1 << ($urandom % SFS_PER_BANK)) : 2'b11;
      sf_req.set = pick_row(FIRST_SF + $urandom % SFS_PER_BANK);
      sf_req.wdata = {$urandom, $urandom};
    endtask

    // An entry load for a data collar of this bank or another one. A row held
    // by another valid entry of the collar is cleared from it in the same load.

    static task drive_entry_load();
      int a;
      entry_load = '0;
      if (load_gap > 0) begin
        load_gap--;
        return;
      end
      if (($urandom % 100) >= load_percent) return;
      entry_load.valid = 1'b1;
      entry_load.bank = ($urandom % 4 == 0) ? 3'(BANK + 1 + $urandom % (NUM_BANKS - 1)) : 3'(BANK);
      entry_load.way = WAY_W'($urandom % NUM_WAYS);
      entry_load.spare = SPARE_W'($urandom % NUM_SPARE_ROWS);
      a = entry_load.way;
      entry_load.row = ROW_W'(($urandom % 2) ? pool[a][$urandom%8] : $urandom % DAT_ROWS);
      entry_load.clear = $urandom % 2;
      entry_load.clear_spare = SPARE_W'($urandom % NUM_SPARE_ROWS);
      if (entry_load.bank == BANK) begin
        for (int j = 0; j < NUM_SPARE_ROWS; j++) begin
          if (j != entry_load.spare && sp_valid[a][j] && sp_row[a][j] == entry_load.row) begin
            entry_load.clear = 1'b1;
            entry_load.clear_spare = SPARE_W'(j);
          end
        end
      end
      load_gap = 2;
    endtask

    // One cycle of traffic, driven at the falling edge; a request is held
    // until it is taken
    static task traffic_cycle(input bit toggle_en);
      @(negedge clk);
      if (ENTRY_LOAD) drive_entry_load();
      if (flip_percent > 0 && ($urandom % 100) < flip_percent) not_nominal = !not_nominal;
      if (toggle_en) begin
        if (func_en && ($urandom % 100) < 6) func_en = 1'b0;
        else if (!func_en && ($urandom % 100) < 30) func_en = 1'b1;
      end
      if (!dat_req.valid || dat_taken) new_dat_req();
      if (!tag_req.valid || tag_taken) new_tag_req();
      if (!sf_req.valid || sf_taken) new_sf_req();
    endtask

    static task idle_ports();
      @(negedge clk);
      entry_load = '0;
      dat_req = '0;
      tag_req = '0;
      sf_req = '0;
    endtask

    //--------------------------------------------------------------------------
    // Repair chain load and check, all three segments at once
    //--------------------------------------------------------------------------
    static task chain_load(input bit load = 1'b1);
      bit dat_stream[$];
      bit tag_stream[$];
      bit sf_stream [$];
      int len;

      // First bit shifted in ends in bit 0 of the last collar of a segment
      for (int a = NUM_LOCAL - 1; a >= 0; a--) begin
        bit [DAT_CHAIN_BITS-1:0] r;
        r = pack_repair(a);
        for (int b = 0; b < chain_w_of(a); b++) begin
          case (type_of(
              a
          ))
            ARR_DAT: dat_stream.push_back(r[b]);
            ARR_TAG: tag_stream.push_back(r[b]);
            default: sf_stream.push_back(r[b]);
          endcase
        end
      end
      len = dat_stream.size();

      // Load, then shift the same streams again and compare what comes out
      for (int pass = load ? 0 : 1; pass < 2; pass++) begin
        for (int n = 0; n < len; n++) begin
          int tag_n;
          int sf_n;
          @(negedge clk);
          tag_n = n - (len - tag_stream.size());
          sf_n  = n - (len - sf_stream.size());
          if (pass == 1) begin
            if (chain_dat_out !== dat_stream[n]) fail($sformatf("data chain bit %0d", n));
            if (n < tag_stream.size() && chain_tag_out !== tag_stream[n])
              fail($sformatf("tag chain bit %0d", n));
            if (n < sf_stream.size() && chain_sf_out !== sf_stream[n])
              fail($sformatf("sf chain bit %0d", n));
          end
          chain_shift  = 1'b1;
          chain_dat_in = dat_stream[n];
          chain_tag_in = (tag_n >= 0) ? tag_stream[tag_n] : 1'($urandom);
          chain_sf_in  = (sf_n >= 0) ? sf_stream[sf_n] : 1'($urandom);
        end
      end
      @(negedge clk);
      chain_shift = 1'b0;
    endtask

    static task reload_repair();
      func_en = 1'b0;
      idle_ports();
      repeat (2) @(negedge clk);
      for (int a = 0; a < NUM_LOCAL; a++) random_repair(a);
      chain_load();
      clear_lmem();
      make_pools();
    endtask

    // Every written logical word sits where the mapping puts it
    static task check_physical();
      int checked;
      checked = 0;
      take_snapshot();
      for (int a = 0; a < NUM_LOCAL; a++) begin
        logic [MAX_PHYS_BITS-1:0] mask;
        mask = phys_mask_of(a);
        for (int r = 0; r < lrows_of(a); r++) begin
          if (lwritten[a][r]) begin
            logic [MAX_PHYS_BITS-1:0] want;
            int prow;
            prow = phys_row_of(a, r);
            want = phys_word_of(a, lmem[a][r]);
            checked++;
            if ((snap[a][prow] & mask) !== (want & mask)) begin
              fail($sformatf(
                   "array %0d row %0d at physical row %0d: %h, expected %h",
                   a,
                   r,
                   prow,
                   snap[a][prow] & mask,
                   want & mask
                   ));
            end
          end
        end
      end
      $display("physical placement: %0d words checked", checked);
    endtask

    //--------------------------------------------------------------------------
    // Test path: the testbench acts as the March engine and the scheduler
    //--------------------------------------------------------------------------

    static function logic [MAX_PHYS_BITS-1:0] background(input arr_type_e t, input int bg,
                                                         input int addr, input bit value);
      logic [MAX_PHYS_BITS-1:0] w;
      for (int j = 0; j < MAX_PHYS_BITS; j++) begin
        bit b;
        case (bg)
          0: b = 0;
          1: b = j[0] ^ addr[0];
          2: b = (t == ARR_DAT) ? addr[2] : addr[0];
          3: b = j[0];
          default: b = (j >> (bg - 4)) & 1;
        endcase
        w[j] = b ^ value;
      end
      return w;
    endfunction

    static function fail_rpt_t report_of(input int a, input logic [MAX_PHYS_BITS-1:0] got,
                                         input logic [MAX_PHYS_BITS-1:0] want);
      fail_rpt_t r;
      int count;
      int main_bits;
      logic [MAX_PHYS_BITS-1:0] diff;
      main_bits = lbits_of(a);
      diff = got ^ want;
      r = '0;
      count = 0;
      for (int j = main_bits - 1; j >= 0; j--) begin
        if (diff[j]) begin
          count++;
          r.idx = BIT_IDX_W'(j);
        end
      end
      r.fail  = count > 0;
      r.multi = count > 1;
      r.spio  = diff[main_bits];
      return r;
    endfunction

    static task activate(input arr_type_e t, input int unsigned density);
      @(negedge clk);
      sess_type = t;
      act = '0;
      act.clear = 1'b1;
      for (int a = 0; a < NUM_LOCAL; a++) active[a] = 1'b0;

      // At most one array per slot, as the scheduler forms sessions
      for (int k = 0; k < SLOTS_PER_BANK; k++) begin
        int members[$];
        for (int a = first_of(t); a < first_of(t) + count_of(t); a++) begin
          if (slot_of(a) == k) members.push_back(a);
        end
        if (members.size() > 0 && ($urandom % 100) < density) begin
          int a;
          a = members[$urandom%members.size()];
          @(negedge clk);
          act = '0;
          act.valid = 1'b1;
          act.id = ARRAY_ID_W'(id_of(a));
          active[a] = 1'b1;
        end
      end

      // Ids of the neighbouring banks must not activate anything here
      @(negedge clk);
      act = '0;
      act.valid = 1'b1;
      act.id = ARRAY_ID_W'(id_of(0) + NUM_WAYS);
      @(negedge clk);
      act.id = ARRAY_ID_W'(id_of(FIRST_TAG) - 1);
      @(negedge clk);
      act = '0;
    endtask

    // One operation per row, with random bubbles; reads are compared only where
    // every active array holds a written word, as the engine does
    static task test_pass(input arr_type_e t, input bit write, input bit value, input int bg,
                          input int write_percent, input bit descending, input int reset_at = -1,
                          input int not_nominal_at = -1);
      int rows;
      bit dropped;
      rows = phys_rows(t);
      dropped = 1'b0;
      for (int n = 0; n < rows; n++) begin
        int r;
        bit all_written;
        r = descending ? rows - 1 - n : n;
        @(negedge clk);
        while (($urandom % 8) == 0) begin
          op = '0;
          @(negedge clk);
        end

        // Reset drops the reports in flight and the active bits
        if (n == reset_at) begin
          op = '0;
          rst_n = 1'b0;
          for (int d = 1; d <= RPT_DELAY + 1; d++) begin
            for (int s = 0; s < SLOTS_PER_BANK; s++) exp_rpt[(cyc+d)%16][s] = '0;
          end
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          for (int a = 0; a < NUM_LOCAL; a++) active[a] = 1'b0;
          break;
        end

        // The supply leaves nominal after a bubble that lets the last
        // operation reach the macros, and the rest of the pass is dropped
        if (n == not_nominal_at) begin
          op = '0;
          @(negedge clk);
          not_nominal = 1'b1;
          dropped = 1'b1;
        end

        op = '0;
        op.valid = 1'b1;
        op.write = write;
        op.value = value;
        op.bg = BG_W'(bg);
        op.addr = PHYS_ADDR_W'(r);
        all_written = 1'b1;
        for (int a = first_of(t); a < first_of(t) + count_of(t); a++) begin
          if (active[a] && !cell_written[a][r]) all_written = 1'b0;
        end
        if (write) begin
          if (($urandom % 100) >= write_percent) begin
            op.valid = 1'b0;
          end else if (!dropped) begin
            for (int a = first_of(t); a < first_of(t) + count_of(t); a++) begin
              if (active[a]) begin
                stored[a][r] = background(t, bg, r, value) & width_mask(a);
                cell_written[a][r] = 1'b1;
              end
            end
          end
        end else begin
          op.cmp = all_written && (($urandom % 10) != 0);
          if (op.cmp && !dropped) begin
            for (int a = first_of(t); a < first_of(t) + count_of(t); a++) begin
              if (active[a]) begin
                exp_rpt[(cyc+RPT_DELAY)%16][slot_of(a)] =
                    report_of(a, stored[a][r], background(t, bg, r, value));
              end
            end
          end
        end
      end
      @(negedge clk);
      op = '0;
      repeat (RPT_DELAY + 2) @(negedge clk);
    endtask

    // Flip a few written cells of active arrays: single bits, pairs in one byte
    // group or in two, the spare I/O, and cells of the spare rows
    static task corrupt(input arr_type_e t, input int count);
      for (int n = 0; n < count; n++) begin
        int a;
        int r;
        int width;
        int kind;
        int b0;
        int b1;
        a = first_of(t) + $urandom % count_of(t);
        if (!active[a]) continue;
        width = lbits_of(a) + 1;
        r = (($urandom % 4) == 0) ? lrows_of(a) + $urandom % NUM_SPARE_ROWS :
            $urandom % lrows_of(a);
        if (!cell_written[a][r]) continue;
        kind = $urandom % 5;
        b0   = $urandom % (width - 1);
        b1   = -1;
        case (kind)
          1: b1 = (b0 & ~7) + ($urandom % 8);
          2: b1 = $urandom % (width - 1);
          3: b0 = width - 1;
          4: b1 = width - 1;
          default: ;
        endcase
        if (b1 >= width - 1 && kind != 4) b1 = -1;
        if (b1 == b0) b1 = -1;
        flip_cell(a, r, b0);
        stored[a][r][b0] = ~stored[a][r][b0];
        if (b1 >= 0) begin
          flip_cell(a, r, b1);
          stored[a][r][b1] = ~stored[a][r][b1];
        end
      end
    endtask

    // Arrays outside the session keep their contents, active ones hold what
    // the test wrote
    static task check_session_cells(input arr_type_e t);
      take_snapshot();
      for (int a = first_of(t); a < first_of(t) + count_of(t); a++) begin
        for (int r = 0; r < phys_rows(t); r++) begin
          if (active[a] && cell_written[a][r] && snap[a][r] !== stored[a][r]) begin
            fail(
                $sformatf(
                "array %0d physical row %0d holds %h, test wrote %h", a, r, snap[a][r], stored[a][r]
                ));
          end
        end
      end
    endtask


    static task save_snapshot();
      take_snapshot();
      saved = snap;
    endtask

    static task check_unchanged(input string what, input bit only_inactive);
      take_snapshot();
      for (int a = 0; a < NUM_LOCAL; a++) begin
        if (only_inactive && active[a]) continue;
        for (int r = 0; r < phys_rows(type_of(a)); r++) begin
          if (snap[a][r] !== saved[a][r]) begin
            fail($sformatf("%s: array %0d physical row %0d changed", what, a, r));
            break;
          end
        end
      end
    endtask

    static task test_session(input arr_type_e t);
      int bg;
      bit value;
      bit desc;
      activate(t, 70);
      save_snapshot();
      for (int a = 0; a < NUM_LOCAL; a++) begin
        for (int r = 0; r < DAT_PHYS_ROWS; r++) cell_written[a][r] = 1'b0;
      end
      for (int run = 0; run < 2; run++) begin
        bg = $urandom % int'(BG_INTRA + num_intra_bg(t));
        value = $urandom % 2;
        desc = $urandom % 2;
        test_pass(t, 1'b1, value, bg, (run == 0) ? 85 : 100, desc);
        check_session_cells(t);
        corrupt(t, 12);
        test_pass(t, 1'b0, value, bg, 0, !desc);

        // Inverted read polarity fails every compared word
        test_pass(t, 1'b0, !value, bg, 0, desc);
      end
      check_unchanged("test session", 1'b1);
    endtask

    //--------------------------------------------------------------------------
    // Sequence
    //--------------------------------------------------------------------------
    static task do_reset(input int cycles);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
    endtask

  endclass

  initial begin
    int unsigned seed;
    void'($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    rst_n = 1'b0;
    func_en = 1'b0;
    dat_req = '0;
    tag_req = '0;
    sf_req = '0;
    sess_type = ARR_DAT;
    act = '0;
    op = '0;
    chain_shift = 1'b0;
    chain_dat_in = 1'b0;
    chain_tag_in = 1'b0;
    chain_sf_in = 1'b0;
    entry_load = '0;
    not_nominal = 1'b0;
    flip_percent = 0;
    not_nominal_cycles = 0;
    not_nominal_offers = 0;
    load_pending = 1'b0;
    load_percent = 0;
    load_gap = 0;
    loads_applied = 0;
    cyc = 0;
    errors = 0;
    prev_enabled = 1'b0;
    reset_seen = 1'b0;
    for (int n = 0; n < 16; n++) begin
      for (int s = 0; s < SLOTS_PER_BANK; s++) exp_rpt[n][s] = '0;
    end
    clear_repair_valid();
    clear_lmem();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // X blocking: reads of never-written words without compare, reads with
    // compare of a type with no active array, and writes all report zero
    $display("phase: X blocking");
    for (int t = 0; t < 3; t++) begin
      bank_steps::activate(arr_type_e'(t), 60);
      for (int a = 0; a < NUM_LOCAL; a++) begin
        for (int r = 0; r < DAT_PHYS_ROWS; r++) cell_written[a][r] = 1'b0;
      end
      bank_steps::test_pass(arr_type_e'(t), 1'b0, 1'b0, 0, 0, 1'b0);
      bank_steps::test_pass(arr_type_e'(t), 1'b0, 1'b1, 1, 0, 1'b1);
    end
    bank_steps::activate(ARR_TAG, 0);
    sess_type = ARR_DAT;
    for (int r = 0; r < 16; r++) begin
      @(negedge clk);
      op = '0;
      op.valid = 1'b1;
      op.cmp = 1'b1;
      op.addr = PHYS_ADDR_W'(r);
    end
    @(negedge clk);
    op = '0;
    repeat (8) @(negedge clk);

    // Functional traffic under random repair and ready backpressure
    $display("phase: functional traffic");
    bank_steps::reload_repair();
    func_en = 1'b1;
    repeat (6000) bank_steps::traffic_cycle(1'b1);
    func_en = 1'b1;
    repeat (20) bank_steps::traffic_cycle(1'b0);
    bank_steps::idle_ports();
    bank_steps::check_physical();

    for (int round = 0; round < 3; round++) begin
      bank_steps::reload_repair();
      func_en = 1'b1;
      repeat (3000) bank_steps::traffic_cycle(1'b1);
      func_en = 1'b1;
      repeat (20) bank_steps::traffic_cycle(1'b0);
      bank_steps::idle_ports();
      bank_steps::check_physical();
    end

    // Reset in mid-traffic: nothing is taken or written in reset, the repair
    // valid bits clear, and a request waits in the first cycle after reset
    $display("phase: reset under traffic");
    bank_steps::reload_repair();
    func_en = 1'b1;
    repeat (1500) bank_steps::traffic_cycle(1'b1);
    func_en = 1'b1;
    repeat (5) bank_steps::traffic_cycle(1'b0);
    bank_steps::save_snapshot();
    rst_n = 1'b0;
    repeat (3) bank_steps::traffic_cycle(1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    bank_steps::check_unchanged("reset", 1'b0);
    dat_req.valid = 1'b1;
    dat_req.write = 1'b0;
    tag_req.valid = 1'b1;
    tag_req.wstrb = '0;
    sf_req.valid  = 1'b1;
    sf_req.wstrb  = 2'b01;
    #1;
    if (dat_ready !== 1'b0) fail("data port ready in the first cycle after reset");
    repeat (1500) bank_steps::traffic_cycle(1'b1);
    func_en = 1'b1;
    repeat (20) bank_steps::traffic_cycle(1'b0);
    bank_steps::idle_ports();
    bank_steps::check_physical();

    // The same with a reload after the reset
    bank_steps::reload_repair();
    func_en = 1'b1;
    repeat (2000) bank_steps::traffic_cycle(1'b1);
    bank_steps::idle_ports();
    bank_steps::check_physical();

    // Entry loads under traffic, then the whole repair register of every
    // collar is shifted out and compared with the model
    if (ENTRY_LOAD) begin
      $display("phase: entry load under traffic");
      for (int round = 0; round < 3; round++) begin
        bank_steps::reload_repair();
        func_en = 1'b1;
        load_percent = 30;
        repeat (3000) bank_steps::traffic_cycle(1'b1);
        load_percent = 0;
        func_en = 1'b1;
        repeat (20) bank_steps::traffic_cycle(1'b0);
        bank_steps::idle_ports();
        repeat (2) @(negedge clk);
        bank_steps::check_physical();
        func_en = 1'b0;
        repeat (2) @(negedge clk);
        bank_steps::chain_load(1'b0);
      end
      $display("entry loads applied to this bank: %0d", loads_applied);
    end

    // Test path
    $display("phase: test path");
    func_en = 1'b0;
    repeat (2) @(negedge clk);
    for (int round = 0; round < 2; round++) begin
      bank_steps::test_session(ARR_DAT);
      bank_steps::test_session(ARR_TAG);
      bank_steps::test_session(ARR_SF);
    end

    // Reset in the middle of a compared read pass: the reports in flight are
    // dropped, and reads after the reset report nothing
    $display("phase: reset in a test session");
    bank_steps::activate(ARR_DAT, 100);
    for (int a = 0; a < NUM_LOCAL; a++) begin
      for (int r = 0; r < DAT_PHYS_ROWS; r++) cell_written[a][r] = 1'b0;
    end
    bank_steps::test_pass(ARR_DAT, 1'b1, 1'b0, 0, 100, 1'b0);
    bank_steps::test_pass(ARR_DAT, 1'b0, 1'b1, 0, 0, 1'b0, 40);
    bank_steps::test_pass(ARR_DAT, 1'b0, 1'b1, 0, 0, 1'b0);

    // Supply not nominal in mid-traffic: ready drops at once, held requests
    // are taken once it is back, and no macro is enabled meanwhile
    $display("phase: not nominal under traffic");
    for (int round = 0; round < 2; round++) begin
      bank_steps::reload_repair();
      func_en = 1'b1;
      flip_percent = 4;
      repeat (3000) bank_steps::traffic_cycle(round == 1);
      flip_percent = 0;
      not_nominal = 1'b0;
      func_en = 1'b1;
      repeat (20) bank_steps::traffic_cycle(1'b0);
      bank_steps::idle_ports();
      bank_steps::check_physical();
    end

    // Supply not nominal in a test pass: writes do not land and compared
    // reads do not report, then the arrays are read back at nominal
    $display("phase: not nominal in a test session");
    func_en = 1'b0;
    repeat (2) @(negedge clk);
    for (int t = 0; t < 3; t++) begin
      int rows;
      rows = phys_rows(arr_type_e'(t));
      bank_steps::activate(arr_type_e'(t), 100);
      for (int a = 0; a < NUM_LOCAL; a++) begin
        for (int r = 0; r < DAT_PHYS_ROWS; r++) cell_written[a][r] = 1'b0;
      end
      bank_steps::test_pass(arr_type_e'(t), 1'b1, 1'b0, 0, 100, 1'b0);
      bank_steps::test_pass(arr_type_e'(t), 1'b1, 1'b1, 0, 100, 1'b0, -1, rows / 2);
      not_nominal = 1'b0;
      bank_steps::check_session_cells(arr_type_e'(t));
      bank_steps::test_pass(arr_type_e'(t), 1'b0, 1'b1, 0, 0, 1'b1, -1, rows / 3);
      not_nominal = 1'b0;
      bank_steps::test_pass(arr_type_e'(t), 1'b0, 1'b1, 0, 0, 1'b0);
    end

    // Report
    repeat (10) @(negedge clk);
    $display(
        "checked: %0d reads, %0d writes, %0d port errors, %0d cycles of reports, %0d fail reports",
        reads_checked, writes_taken, port_errs_seen, reports_checked, fail_reports);
    $display("not nominal: %0d cycles, %0d with a request or test operation offered",
             not_nominal_cycles, not_nominal_offers);
    if (reads_checked < 1000 || fail_reports < 50 || port_errs_seen < 10
        || not_nominal_offers < 500 || (ENTRY_LOAD && loads_applied < 100)) begin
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
