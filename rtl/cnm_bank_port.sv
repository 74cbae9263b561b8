// Bank port: the data, tag and snoop-filter ports of one cache bank, the
// collars of its 22 arrays and the bank's four compare slots. Functional
// requests go combinationally to the macros and read data returns in the next
// cycle, with the row remap and the I/O shift done once per port here. A test
// operation is registered once, the background is regenerated here, and each
// slot compares the OR of its arrays' read words in two stages. The pair's
// shared spare array replaces the way that its map names, or takes a request
// flagged for it, with the spare's repair register chosen in the same one-hot
// way select as the collars' registers. The home bank of the pair also tests
// the spare on slot 0.
module cnm_bank_port
  import cnm_pkg::*;
#(
    parameter int unsigned BANK = 0,
    parameter bit ENTRY_LOAD = 1'b0,
    parameter int unsigned DAT_DEPTH = DAT_ROWS,
    parameter int unsigned DAT_WAYS = NUM_WAYS,
    localparam int unsigned DAT_PROW_W = $clog2(DAT_DEPTH + NUM_SPARE_ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_en,
    input logic i_func_mode,
    input logic i_not_nominal,

    // Functional ports
    input  dat_req_t   i_dat_req,
    output logic       o_dat_ready,
    output dat_rdata_t o_dat_rdata,
    input  tag_req_t   i_tag_req,
    output logic       o_tag_ready,
    output tag_rdata_t o_tag_rdata,
    input  sf_req_t    i_sf_req,
    output logic       o_sf_ready,
    output sf_rdata_t  o_sf_rdata,
    output logic       o_port_err,

    // Test path
    input  arr_type_e                      i_type,
    input  act_cmd_t                       i_act,
    input  test_op_t                       i_op,
    output fail_rpt_t [SLOTS_PER_BANK-1:0] o_rpt,

    // Any chip enable of the bank's arrays in this cycle
    output logic o_ce_any,

    // Repair chain segments
    input  logic i_chain_shift,
    input  logic i_chain_dat,
    output logic o_chain_dat,
    input  logic i_chain_tag,
    output logic o_chain_tag,
    input  logic i_chain_sf,
    output logic o_chain_sf,

    // One-cycle entry load of a data collar, broadcast (field build)
    input entry_load_t i_entry_load,

    // Shared spare array of the pair. The data request goes to the spare
    // when i_dat_spare is set or its way is the replaced way.
    input  logic                              i_dat_spare,
    input  spare_map_t                        i_spare_map,
    input  spare_entry_t [NUM_SPARE_ROWS-1:0] i_spare_spare,
    input  col_entry_t                        i_spare_col,
    input  logic         [ DAT_PHYS_BITS-1:0] i_spare_rdata,
    output logic                              o_spare_func_ce,
    output logic                              o_spare_func_we,
    output logic         [    DAT_PROW_W-1:0] o_spare_row,
    output logic         [ DAT_PHYS_BITS-1:0] o_spare_wdata,
    output logic                              o_test_mode,
    output logic                              o_spare_test_ce,
    output logic                              o_spare_test_we,
    output logic                              o_spare_act_set,
    input  logic                              i_spare_active,
    output logic                              o_spare_load,
    output logic         [NUM_SPARE_ROWS-1:0] o_load_hit,
    output logic         [NUM_SPARE_ROWS-1:0] o_load_set,
    output logic         [         ROW_W-1:0] o_load_row
);

  localparam int unsigned DAT_ID = BANK * NUM_WAYS;
  localparam int unsigned TAG_ID = TAG_ID_BASE + BANK * TAGS_PER_BANK;
  localparam int unsigned SF_ID = SF_ID_BASE + BANK * SFS_PER_BANK;
  localparam int unsigned TAG_ROW_W = $clog2(TAG_PHYS_ROWS);
  localparam int unsigned SF_ROW_W = $clog2(SF_PHYS_ROWS);
  localparam int unsigned DAT_LROW_W = $clog2(DAT_DEPTH);
  localparam bit HOME = (BANK % 2) == 0;
  localparam logic PAIR_BANK = 1'(BANK % 2);

  // Background word with polarity, bit j at physical address a. The code
  // is decoded once, so every bit is a small OR of decoded terms.
  localparam int unsigned NUM_INTRA = NUM_BG - int'(BG_INTRA);

  function automatic logic [MAX_PHYS_BITS-1:0] background(
      input logic [BG_W-1:0] bg, input logic col_bit, input logic row_bit, input logic value);
    logic [MAX_PHYS_BITS-1:0] word;
    logic checkerboard;
    logic row_stripe;
    logic col_stripe;
    logic [NUM_INTRA-1:0] intra;

    checkerboard = bg == BG_CHECKER;
    row_stripe   = bg == BG_ROW_STRIPE;
    col_stripe   = bg == BG_COL_STRIPE;
    for (int k = 0; k < NUM_INTRA; k++) begin
      intra[k] = bg == BG_W'(BG_INTRA + k);
    end

    for (int j = 0; j < MAX_PHYS_BITS; j++) begin
      logic b;
      b = (checkerboard & (j[0] ^ col_bit)) | (row_stripe & row_bit) | (col_stripe & j[0]);
      for (int k = 0; k < NUM_INTRA; k++) begin
        b |= intra[k] & j[k];
      end
      word[j] = b ^ value;
    end
    return word;
  endfunction

  // Spare row hit of one array, {hit, spare index}
  function automatic logic [SPARE_W:0] spare_hit(input spare_entry_t [NUM_SPARE_ROWS-1:0] spare,
                                                 input logic [ROW_W-1:0] row);
    logic hit;
    logic [SPARE_W-1:0] index;
    hit   = 1'b0;
    index = '0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (spare[i].valid && !spare[i].retired && spare[i].row == row) begin
        hit = 1'b1;
        index |= SPARE_W'(i);
      end
    end
    return {hit, index};
  endfunction

  // Spare arrays are tested as data arrays
  function automatic logic data_like(input arr_type_e t);
    return t == ARR_DAT || t == ARR_SPARE;
  endfunction

  // Port ready, dropped combinationally in reset and with func_en, which the
  // scheduler also drops while the supply is not nominal and under a hold.
  // Test mode follows func_mode alone, which falls only when an offline flow
  // takes the arrays, so a flag or a hold leaves the muxes on the functional
  // side. The test side of the muxes is selected from a register, to keep
  // the input ports off the select of every collar. The not-nominal flag
  // joins the ready gate and the test enables once per bank rather than
  // each collar's enable, since every functional or test enable of the
  // bank's arrays and of the pair's spare comes from one of them.
  logic ready_q;
  logic func_mode_q;
  logic ready;
  logic test_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_q <= 1'b0;
      func_mode_q <= 1'b0;
    end else begin
      ready_q <= i_func_en;
      func_mode_q <= i_func_mode;
    end
  end

  assign ready = ready_q & i_func_en & i_rst_n & ~i_not_nominal;
  assign test_mode = ~func_mode_q;
  assign o_dat_ready = ready;
  assign o_tag_ready = ready;
  assign o_sf_ready = ready;

  // Test operation register
  test_op_t op_q;
  arr_type_e op_type_q;
  logic op_row_bit;
  logic test_dat_ce;
  logic test_tag_ce;
  logic test_sf_ce;
  logic test_dat_en;
  logic test_tag_en;
  logic test_sf_en;
  logic [MAX_PHYS_BITS-1:0] pattern;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_q.valid <= 1'b0;
    end else begin
      op_q.valid <= i_op.valid;
    end
    op_q.write <= i_op.write;
    op_q.value <= i_op.value;
    op_q.cmp <= i_op.cmp;
    op_q.bg <= i_op.bg;
    op_q.addr <= i_op.addr;
    op_type_q <= i_type;
  end

  assign op_row_bit = data_like(op_type_q) ? op_q.addr[DAT_COL_W] : op_q.addr[0];
  assign test_dat_ce = op_q.valid & test_mode & data_like(op_type_q);
  assign test_tag_ce = op_q.valid & test_mode & (op_type_q == ARR_TAG);
  assign test_sf_ce = op_q.valid & test_mode & (op_type_q == ARR_SF);

  // Test enables, dropped while the supply is not nominal
  assign test_dat_en = test_dat_ce & ~i_not_nominal;
  assign test_tag_en = test_tag_ce & ~i_not_nominal;
  assign test_sf_en = test_sf_ce & ~i_not_nominal;

  assign pattern = background(op_q.bg, op_q.addr[0], op_row_bit, op_q.value);

  // Compare pipeline. The expected word is regenerated one cycle later from
  // the few bits it depends on, which is cheaper than registering the word.
  logic cmp_q;
  logic test_rd_q;
  arr_type_e cmp_type_q;
  logic [BG_W-1:0] exp_bg_q;
  logic exp_col_bit_q;
  logic exp_row_bit_q;
  logic exp_value_q;
  logic [MAX_PHYS_BITS-1:0] expected;
  logic [MAX_PHYS_BITS-1:0] exp_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_q <= 1'b0;
      test_rd_q <= 1'b0;
    end else begin
      cmp_q <= op_q.valid & test_mode & ~op_q.write & op_q.cmp & ~i_not_nominal;
      test_rd_q <= op_q.valid & test_mode & ~op_q.write & ~i_not_nominal;
    end
    cmp_type_q <= op_type_q;
    exp_bg_q <= op_q.bg;
    exp_col_bit_q <= op_q.addr[0];
    exp_row_bit_q <= op_row_bit;
    exp_value_q <= op_q.value;
  end

  assign expected = background(exp_bg_q, exp_col_bit_q, exp_row_bit_q, exp_value_q);

  // Bits above the session type's word read as 0 and are expected as 0
  always_comb begin
    for (int j = 0; j < MAX_PHYS_BITS; j++) begin
      if (j < SF_PHYS_BITS) begin
        exp_word[j] = expected[j];
      end else if (j < TAG_PHYS_BITS) begin
        exp_word[j] = expected[j] & (cmp_type_q != ARR_SF);
      end else begin
        exp_word[j] = expected[j] & data_like(cmp_type_q);
      end
    end
  end

  // Active bits
  logic [DAT_WAYS-1:0] act_dat;
  logic [TAGS_PER_BANK-1:0] act_tag;
  logic [SFS_PER_BANK-1:0] act_sf;

  for (genvar w = 0; w < DAT_WAYS; w++) begin : g_act_dat
    assign act_dat[w] = i_act.valid & (i_act.id == ARRAY_ID_W'(DAT_ID + w));
  end
  for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_act_tag
    assign act_tag[t] = i_act.valid & (i_act.id == ARRAY_ID_W'(TAG_ID + t));
  end
  for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_act_sf
    assign act_sf[s] = i_act.valid & (i_act.id == ARRAY_ID_W'(SF_ID + s));
  end

  // The home bank activates and tests the pair's spare array
  logic spare_active;

  if (HOME) begin : g_spare_home
    assign o_spare_act_set = i_act.valid & (i_act.id == ARRAY_ID_W'(SPARE_ID_BASE + BANK / 2));
    assign spare_active = i_spare_active;
  end else begin : g_spare_away
    assign o_spare_act_set = 1'b0;
    assign spare_active = 1'b0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_spare_active;
    assign unused_spare_active = i_spare_active;
    // verilator lint_on UNUSEDSIGNAL
  end

  assign o_test_mode = test_mode;
  assign o_spare_test_ce = test_dat_en;
  assign o_spare_test_we = op_q.write;

  // Active bits held by the collars
  logic [DAT_WAYS-1:0] dat_active;
  logic [TAGS_PER_BANK-1:0] tag_active;
  logic [SFS_PER_BANK-1:0] sf_active;

  // The repair flops of the collars are clocked a delta after i_clk in
  // simulation, so an input that changes at the clock edge would reach them
  // with its new value. We give the collars a registered copy of the reset to
  // keep every input of those flops on a clk flop. It also reaches them one
  // cycle later, while the ports are still not ready. The live reset is
  // ANDed in so that the collars are in reset from the first cycle of a
  // reset, also at power-up before the copy holds a known value. The repair
  // clock opens on the same AND. Its enable is latched while the clock is
  // low, so a reset edge at the clock edge still reaches the gated flops only
  // in the next cycle.
  logic collar_rst_n_q;
  logic collar_rst_n;

  always_ff @(posedge i_clk) begin
    collar_rst_n_q <= i_rst_n;
  end

  assign collar_rst_n = collar_rst_n_q & i_rst_n;

  // Repair clock of every collar of the bank, open in a chain shift and in
  // the collars' reset. Field-build data collars gate their spare entries
  // themselves.
  logic repair_en;
  logic repair_shift;
  logic repair_clk;

  assign repair_en = i_chain_shift | ~collar_rst_n;
  assign repair_shift = i_chain_shift & collar_rst_n;

  cnm_clock_gate u_repair_gate (
      .i_clk (i_clk),
      .i_en  (repair_en),
      .o_gclk(repair_clk)
  );

  // Entry load, registered here and decoded to one data collar and its
  // entries. A load that clears the entry it sets only clears it, which is
  // how the online repair takes a spare out again. The row and set buses
  // stay zero outside a load, so that a collar can OR them into its shift
  // path. They are also forced to zero while the collars are in reset, so
  // that a collar reset clears the valid bits whatever the load registers
  // hold, as at power-up.
  logic [DAT_WAYS-1:0] load_sel;
  logic [NUM_SPARE_ROWS-1:0] load_hit;
  logic [NUM_SPARE_ROWS-1:0] load_set;
  logic [ROW_W-1:0] load_row;

  if (ENTRY_LOAD) begin : g_entry_load
    logic load_here;
    logic spare_load_q;
    logic [DAT_WAYS-1:0] load_sel_q;
    logic [NUM_SPARE_ROWS-1:0] load_hit_q;
    logic [NUM_SPARE_ROWS-1:0] load_set_q;
    logic [ROW_W-1:0] load_row_q;

    assign load_here = i_entry_load.valid && i_entry_load.bank == $bits(i_entry_load.bank)'(BANK);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        spare_load_q <= 1'b0;
        load_sel_q   <= '0;
        load_hit_q   <= '0;
        load_set_q   <= '0;
        load_row_q   <= '0;
      end else begin
        spare_load_q <= load_here && i_entry_load.to_spare;
        for (int w = 0; w < DAT_WAYS; w++) begin
          load_sel_q[w] <= load_here && !i_entry_load.to_spare && i_entry_load.way == WAY_W'(w);
        end
        for (int e = 0; e < NUM_SPARE_ROWS; e++) begin
          load_set_q[e] <= load_here && i_entry_load.spare == SPARE_W'(e) &&
              !(i_entry_load.clear && i_entry_load.clear_spare == i_entry_load.spare);
          load_hit_q[e] <= load_here && (i_entry_load.spare == SPARE_W'(e) ||
              (i_entry_load.clear && i_entry_load.clear_spare == SPARE_W'(e)));
        end
        load_row_q <= load_here ? i_entry_load.row : '0;
      end
    end

    assign load_sel = load_sel_q;
    assign o_spare_load = spare_load_q;

    // verilator lint_off UNUSEDSIGNAL
    // The spare array takes the map loads itself
    logic unused_map_load;
    assign unused_map_load = ^{i_entry_load.map_load, i_entry_load.map};
    // verilator lint_on UNUSEDSIGNAL
    assign load_hit = load_hit_q;
    assign load_set = load_set_q & {NUM_SPARE_ROWS{collar_rst_n}};
    assign load_row = load_row_q & {ROW_W{collar_rst_n}};

  end else begin : g_no_entry_load
    assign load_sel = '0;
    assign o_spare_load = 1'b0;
    assign load_hit = '0;
    assign load_set = '0;
    assign load_row = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The factory build has no entry load
    logic unused_entry_load;
    assign unused_entry_load = ^i_entry_load;
    // verilator lint_on UNUSEDSIGNAL
  end

  assign o_load_hit = load_hit;
  assign o_load_set = load_set;
  assign o_load_row = load_row;

  // Data port, request side
  logic dat_fire;
  logic [DAT_WAYS-1:0] dat_func_ce;
  logic [DAT_WAYS-1:0] dat_func_we;
  col_entry_t [DAT_WAYS-1:0] dat_col;
  spare_entry_t [DAT_WAYS-1:0][NUM_SPARE_ROWS-1:0] dat_spare;
  logic dat_hit;
  logic [SPARE_W-1:0] dat_hit_idx;
  logic [PHYS_ADDR_W-1:0] dat_func_row;
  logic [PHYS_ADDR_W-1:0] dat_row;
  logic [DAT_PHYS_BITS-1:0] dat_wr_phys;
  logic [DAT_PHYS_BITS-1:0] dat_wdata;

  assign dat_fire = i_dat_req.valid & ready;

  // Replaced way of this bank, static while the map holds
  logic replaced;
  logic [DAT_WAYS-1:0] way_out;

  assign replaced = i_spare_map.valid & (i_spare_map.bank == PAIR_BANK);

  for (genvar w = 0; w < DAT_WAYS; w++) begin : g_way_out
    assign way_out[w] = replaced & (i_spare_map.way == WAY_W'(w));
  end

  // One-hot target of the request: a data array, or the spare for the
  // replaced way and for a request flagged for the spare. The map's terms
  // are static, so they join the way decode and not the data path.
  logic [DAT_WAYS-1:0] dat_sel;
  logic spare_sel;

  for (genvar w = 0; w < DAT_WAYS; w++) begin : g_dat_sel
    assign dat_sel[w] = (i_dat_req.way == WAY_W'(w)) & ~way_out[w] & ~i_dat_spare;
  end

  assign spare_sel = i_dat_spare | (replaced & (i_dat_req.way == i_spare_map.way));

  for (genvar w = 0; w < DAT_WAYS; w++) begin : g_dat_ctl
    assign dat_func_ce[w] = dat_fire & dat_sel[w];
    assign dat_func_we[w] = dat_func_ce[w] & i_dat_req.write;
  end

  assign o_spare_func_ce = dat_fire & spare_sel;
  assign o_spare_func_we = o_spare_func_ce & i_dat_req.write;

  // Repair register of the target, an AND-OR over the one-hot select. Only
  // the addressed array is remapped, so all share one remap.
  spare_entry_t [NUM_SPARE_ROWS-1:0] req_spare;
  col_entry_t req_col;

  always_comb begin
    req_spare = i_spare_spare & {$bits(req_spare) {spare_sel}};
    req_col   = i_spare_col & {$bits(req_col) {spare_sel}};
    for (int w = 0; w < DAT_WAYS; w++) begin
      req_spare |= dat_spare[w] & {$bits(req_spare) {dat_sel[w]}};
      req_col |= dat_col[w] & {$bits(req_col) {dat_sel[w]}};
    end
  end

  assign {dat_hit, dat_hit_idx} = spare_hit(req_spare, i_dat_req.addr);
  assign dat_func_row = dat_hit ? PHYS_ADDR_W'(DAT_DEPTH) | PHYS_ADDR_W'(dat_hit_idx)
                                : PHYS_ADDR_W'(i_dat_req.addr);
  assign dat_row = test_mode ? op_q.addr : dat_func_row;

  // Macro group of the data row, for the read select of the next cycle
  logic dat_group_lo_q;
  logic dat_group_hi_q;
  logic dat_group_spare_q;

  always_ff @(posedge i_clk) begin
    dat_group_spare_q <= dat_row >= PHYS_ADDR_W'(DAT_DEPTH);
    dat_group_hi_q <= dat_row < PHYS_ADDR_W'(DAT_DEPTH) && dat_row[DAT_LROW_W-1];
    dat_group_lo_q <= dat_row < PHYS_ADDR_W'(DAT_DEPTH) && !dat_row[DAT_LROW_W-1];
  end

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b1)
  ) u_dat_wr_shift (
      .i_col (req_col),
      .i_data(i_dat_req.wdata),
      .o_data(dat_wr_phys)
  );

  assign dat_wdata = test_mode ? pattern[DAT_PHYS_BITS-1:0] : dat_wr_phys;

  // Spare's own row remap. Whenever the spare is the target, the one-hot
  // select picks exactly the spare's repair register, so we remap with that
  // register directly and keep the way decode out of the spare's row. The
  // write data is the bank's own, because a second I/O shift costs more area
  // than the field build can spare.
  logic spare_row_hit;
  logic [SPARE_W-1:0] spare_row_idx;
  logic [PHYS_ADDR_W-1:0] spare_func_row;
  logic [PHYS_ADDR_W-1:0] spare_row;

  assign {spare_row_hit, spare_row_idx} = spare_hit(i_spare_spare, i_dat_req.addr);
  assign spare_func_row = spare_row_hit ? PHYS_ADDR_W'(DAT_DEPTH) | PHYS_ADDR_W'(spare_row_idx)
                                        : PHYS_ADDR_W'(i_dat_req.addr);
  assign spare_row = test_mode ? op_q.addr : spare_func_row;

  assign o_spare_row = spare_row[DAT_PROW_W-1:0];
  assign o_spare_wdata = dat_wdata;

  // Data port, read side. Only the array read in the previous cycle drives a
  // nonzero word, so the way mux is an OR, and its first level is the data
  // part of the slot words. The spare's word for this bank joins slot 0.
  logic [WAY_W-1:0] dat_rd_way_q;
  logic dat_rd_spare_q;
  col_entry_t dat_rd_col;
  logic [DAT_WAYS-1:0][DAT_PHYS_BITS-1:0] dat_rdata;
  logic [SLOTS_PER_BANK-1:0][DAT_PHYS_BITS-1:0] dat_slot_word;
  logic [DAT_PHYS_BITS-1:0] dat_rd_phys;

  always_ff @(posedge i_clk) begin
    dat_rd_way_q   <= i_dat_req.way;
    dat_rd_spare_q <= spare_sel;
  end

  assign dat_rd_col = dat_rd_spare_q ? i_spare_col : dat_col[dat_rd_way_q];

  always_comb begin
    dat_rd_phys = '0;
    for (int k = 0; k < SLOTS_PER_BANK; k++) begin
      dat_slot_word[k] = (k == 0) ? i_spare_rdata : '0;
      for (int w = k; w < DAT_WAYS; w += SLOTS_PER_BANK) begin
        dat_slot_word[k] |= dat_rdata[w];
      end
      dat_rd_phys |= dat_slot_word[k];
    end
  end

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b0)
  ) u_dat_rd_shift (
      .i_col (dat_rd_col),
      .i_data(dat_rd_phys),
      .o_data(o_dat_rdata)
  );

  // Tag and snoop-filter ports
  logic [TAGS_PER_BANK-1:0] tag_func_ce;
  logic [TAGS_PER_BANK-1:0] tag_func_we;
  col_entry_t [TAGS_PER_BANK-1:0] tag_col;
  logic [TAG_PHYS_BITS-1:0] tag_wdata;
  logic [TAGS_PER_BANK-1:0][TAG_PHYS_BITS-1:0] tag_rdata;
  tag_rdata_t tag_port_rdata;
  logic tag_err;

  cnm_strobe_port #(
      .NUM_STROBES(TAGS_PER_BANK),
      .BITS       (TAG_BITS)
  ) u_tag_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (ready),
      .i_test_mode(test_mode),
      .i_valid    (i_tag_req.valid),
      .i_wstrb    (i_tag_req.wstrb),
      .i_wdata    (i_tag_req.wdata),
      .o_err      (tag_err),
      .i_pattern  (pattern[TAG_PHYS_BITS-1:0]),
      .o_func_ce  (tag_func_ce),
      .o_func_we  (tag_func_we),
      .o_wdata    (tag_wdata),
      .i_col      (tag_col),
      .i_rdata    (tag_rdata),
      .o_rdata    (tag_port_rdata)
  );

  logic [SFS_PER_BANK-1:0] sf_func_ce;
  logic [SFS_PER_BANK-1:0] sf_func_we;
  col_entry_t [SFS_PER_BANK-1:0] sf_col;
  logic [SF_PHYS_BITS-1:0] sf_wdata;
  logic [SFS_PER_BANK-1:0][SF_PHYS_BITS-1:0] sf_rdata;
  sf_rdata_t sf_port_rdata;
  logic sf_err;

  cnm_strobe_port #(
      .NUM_STROBES(SFS_PER_BANK),
      .BITS       (SF_BITS)
  ) u_sf_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (ready),
      .i_test_mode(test_mode),
      .i_valid    (i_sf_req.valid),
      .i_wstrb    (i_sf_req.wstrb),
      .i_wdata    (i_sf_req.wdata),
      .o_err      (sf_err),
      .i_pattern  (pattern[SF_PHYS_BITS-1:0]),
      .o_func_ce  (sf_func_ce),
      .o_func_we  (sf_func_we),
      .o_wdata    (sf_wdata),
      .i_col      (sf_col),
      .i_rdata    (sf_rdata),
      .o_rdata    (sf_port_rdata)
  );

  assign o_port_err = tag_err | sf_err;

  // Tag and snoop-filter read data is zero unless the port took a read in the
  // previous cycle. Their macros drive undefined data after a cycle without a
  // read, and the cache controller must see constants while the ports are off
  // (a logic BIST session).
  logic tag_read_q;
  logic sf_read_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_read_q <= 1'b0;
      sf_read_q  <= 1'b0;
    end else begin
      tag_read_q <= (|tag_func_ce) & ~(|tag_func_we);
      sf_read_q  <= (|sf_func_ce) & ~(|sf_func_we);
    end
  end

  assign o_tag_rdata = tag_port_rdata & {$bits(tag_rdata_t) {tag_read_q}};
  assign o_sf_rdata  = sf_port_rdata & {$bits(sf_rdata_t) {sf_read_q}};

  // Tag and snoop-filter rows. Every array of a port is read at the set, so
  // each has its own remap, and the test row is muxed once per port.
  spare_entry_t [TAGS_PER_BANK-1:0][NUM_SPARE_ROWS-1:0] tag_spare;
  spare_entry_t [SFS_PER_BANK-1:0][NUM_SPARE_ROWS-1:0] sf_spare;
  logic [TAG_ROW_W-1:0] tag_base_row;
  logic [SF_ROW_W-1:0] sf_base_row;
  logic [TAGS_PER_BANK-1:0][TAG_ROW_W-1:0] tag_row;
  logic [SFS_PER_BANK-1:0][SF_ROW_W-1:0] sf_row;

  assign tag_base_row = test_mode ? op_q.addr[TAG_ROW_W-1:0] : TAG_ROW_W'(i_tag_req.set);
  assign sf_base_row  = test_mode ? op_q.addr[SF_ROW_W-1:0] : SF_ROW_W'(i_sf_req.set);

  for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_tag_row
    logic hit;
    logic [SPARE_W-1:0] hit_idx;
    assign {hit, hit_idx} = spare_hit(tag_spare[t], ROW_W'(i_tag_req.set));
    assign tag_row[t] = (hit & ~test_mode) ? TAG_ROW_W'(TAG_ROWS) | TAG_ROW_W'(hit_idx)
                                           : tag_base_row;
  end

  for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_sf_row
    logic hit;
    logic [SPARE_W-1:0] hit_idx;
    assign {hit, hit_idx} = spare_hit(sf_spare[s], ROW_W'(i_sf_req.set));
    assign sf_row[s] = (hit & ~test_mode) ? SF_ROW_W'(SF_ROWS) | SF_ROW_W'(hit_idx) : sf_base_row;
  end

  // Chip enables as the collars drive them
  logic [DAT_WAYS-1:0] dat_ce;
  logic [TAGS_PER_BANK-1:0] tag_ce;
  logic [SFS_PER_BANK-1:0] sf_ce;

  assign o_ce_any = (|dat_ce) | (|tag_ce) | (|sf_ce);

  // Collars, chained in id order within each segment
  logic [DAT_WAYS:0] dat_chain;
  logic [TAGS_PER_BANK:0] tag_chain;
  logic [SFS_PER_BANK:0] sf_chain;

  assign dat_chain[0] = i_chain_dat;
  assign tag_chain[0] = i_chain_tag;
  assign sf_chain[0]  = i_chain_sf;
  assign o_chain_dat  = dat_chain[DAT_WAYS];
  assign o_chain_tag  = tag_chain[TAGS_PER_BANK];
  assign o_chain_sf   = sf_chain[SFS_PER_BANK];

  for (genvar w = 0; w < DAT_WAYS; w++) begin : g_dat
    // Only a spare array's collar drives a second read word and a map
    logic [DAT_PHYS_BITS-1:0] unused_rdata_pair;
    spare_map_t unused_map;

    cnm_collar #(
        .TYPE      (ARR_DAT),
        .ID        (DAT_ID + w),
        .ENTRY_LOAD(ENTRY_LOAD),
        .LROWS     (DAT_DEPTH)
    ) u_collar (
        .i_clk         (i_clk),
        .i_rst_n       (collar_rst_n),
        .i_func_ce     (dat_func_ce[w]),
        .i_func_we     (dat_func_we[w]),
        .i_test_mode   (test_mode),
        .i_test_ce     (test_dat_en),
        .i_test_we     (op_q.write),
        .i_row         (dat_row[DAT_PROW_W-1:0]),
        .i_group_lo    (dat_group_lo_q),
        .i_group_hi    (dat_group_hi_q),
        .i_group_spare (dat_group_spare_q),
        .i_wdata       (dat_wdata),
        .o_rdata       (dat_rdata[w]),
        .i_read_pair   (1'b0),
        .o_rdata_pair  (unused_rdata_pair),
        .o_ce          (dat_ce[w]),
        .i_act_clear   (i_act.clear),
        .i_act_set     (act_dat[w]),
        .o_act         (dat_active[w]),
        .o_spare       (dat_spare[w]),
        .o_col         (dat_col[w]),
        .i_repair_clk  (repair_clk),
        .i_repair_en   (repair_en),
        .i_repair_shift(repair_shift),
        .i_chain_si    (dat_chain[w]),
        .o_chain_so    (dat_chain[w+1]),
        .i_load        (load_sel[w]),
        .i_load_hit    (load_hit),
        .i_load_set    (load_set),
        .i_load_row    (load_row),
        .i_map_load    (1'b0),
        .i_map         ('0),
        .o_map         (unused_map)
    );
  end

  for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_tag
    // Only a spare array's collar drives a second read word and a map
    logic [TAG_PHYS_BITS-1:0] unused_rdata_pair;
    spare_map_t unused_map;

    cnm_collar #(
        .TYPE      (ARR_TAG),
        .ID        (TAG_ID + t),
        .ENTRY_LOAD(ENTRY_LOAD)
    ) u_collar (
        .i_clk         (i_clk),
        .i_rst_n       (collar_rst_n),
        .i_func_ce     (tag_func_ce[t]),
        .i_func_we     (tag_func_we[t]),
        .i_test_mode   (test_mode),
        .i_test_ce     (test_tag_en),
        .i_test_we     (op_q.write),
        .i_row         (tag_row[t]),
        .i_group_lo    (1'b0),
        .i_group_hi    (1'b0),
        .i_group_spare (1'b0),
        .i_wdata       (tag_wdata),
        .o_rdata       (tag_rdata[t]),
        .i_read_pair   (1'b0),
        .o_rdata_pair  (unused_rdata_pair),
        .o_ce          (tag_ce[t]),
        .i_act_clear   (i_act.clear),
        .i_act_set     (act_tag[t]),
        .o_act         (tag_active[t]),
        .o_spare       (tag_spare[t]),
        .o_col         (tag_col[t]),
        .i_repair_clk  (repair_clk),
        .i_repair_en   (repair_en),
        .i_repair_shift(repair_shift),
        .i_chain_si    (tag_chain[t]),
        .o_chain_so    (tag_chain[t+1]),
        .i_load        (1'b0),
        .i_load_hit    ('0),
        .i_load_set    ('0),
        .i_load_row    ('0),
        .i_map_load    (1'b0),
        .i_map         ('0),
        .o_map         (unused_map)
    );
  end

  for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_sf
    // Only a spare array's collar drives a second read word and a map
    logic [SF_PHYS_BITS-1:0] unused_rdata_pair;
    spare_map_t unused_map;

    cnm_collar #(
        .TYPE      (ARR_SF),
        .ID        (SF_ID + s),
        .ENTRY_LOAD(ENTRY_LOAD)
    ) u_collar (
        .i_clk         (i_clk),
        .i_rst_n       (collar_rst_n),
        .i_func_ce     (sf_func_ce[s]),
        .i_func_we     (sf_func_we[s]),
        .i_test_mode   (test_mode),
        .i_test_ce     (test_sf_en),
        .i_test_we     (op_q.write),
        .i_row         (sf_row[s]),
        .i_group_lo    (1'b0),
        .i_group_hi    (1'b0),
        .i_group_spare (1'b0),
        .i_wdata       (sf_wdata),
        .o_rdata       (sf_rdata[s]),
        .i_read_pair   (1'b0),
        .o_rdata_pair  (unused_rdata_pair),
        .o_ce          (sf_ce[s]),
        .i_act_clear   (i_act.clear),
        .i_act_set     (act_sf[s]),
        .o_act         (sf_active[s]),
        .o_spare       (sf_spare[s]),
        .o_col         (sf_col[s]),
        .i_repair_clk  (repair_clk),
        .i_repair_en   (repair_en),
        .i_repair_shift(repair_shift),
        .i_chain_si    (sf_chain[s]),
        .o_chain_so    (sf_chain[s+1]),
        .i_load        (1'b0),
        .i_load_hit    ('0),
        .i_load_set    ('0),
        .i_load_row    ('0),
        .i_map_load    (1'b0),
        .i_map         ('0),
        .o_map         (unused_map)
    );
  end

  // Slot words. Tag and snoop-filter words join only in a test read of their
  // type, because their macros hold the last read word.
  logic tag_in_slot;
  logic sf_in_slot;
  logic [SLOTS_PER_BANK-1:0][MAX_PHYS_BITS-1:0] slot_word;
  logic [SLOTS_PER_BANK-1:0] slot_busy;

  assign tag_in_slot = test_rd_q & (cmp_type_q == ARR_TAG);
  assign sf_in_slot  = test_rd_q & (cmp_type_q == ARR_SF);

  always_comb begin
    for (int k = 0; k < SLOTS_PER_BANK; k++) begin
      logic dat_busy;
      dat_busy = 1'b0;
      for (int w = k; w < DAT_WAYS; w += SLOTS_PER_BANK) begin
        dat_busy |= dat_active[w];
      end
      if (k == 0) begin
        dat_busy |= spare_active;
      end
      slot_word[k] = MAX_PHYS_BITS'(dat_slot_word[k]);
      slot_busy[k] = dat_busy & data_like(cmp_type_q);
      if (k < TAGS_PER_BANK) begin
        slot_word[k] |= MAX_PHYS_BITS'(tag_rdata[k]) & {MAX_PHYS_BITS{tag_in_slot}};
        slot_busy[k] |= tag_active[k] & (cmp_type_q == ARR_TAG);
      end
      if (k < SFS_PER_BANK) begin
        slot_word[k] |= MAX_PHYS_BITS'(sf_rdata[k]) & {MAX_PHYS_BITS{sf_in_slot}};
        slot_busy[k] |= sf_active[k] & (cmp_type_q == ARR_SF);
      end
    end
  end

  // Compare slots
  fail_rpt_t [SLOTS_PER_BANK-1:0] slot_rpt;

  for (genvar k = 0; k < SLOTS_PER_BANK; k++) begin : g_slot
    cnm_compare_slot u_slot (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (cmp_q & slot_busy[k]),
        .i_type    (data_like(cmp_type_q) ? ARR_DAT : cmp_type_q),
        .i_word    (slot_word[k]),
        .i_expected(exp_word),
        .o_rpt     (slot_rpt[k])
    );
  end

  // Lane registers of the bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rpt <= '0;
    end else begin
      o_rpt <= slot_rpt;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_dat_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dat_func_we))
  else $error("bank %0d: more than one data array written", BANK);

  a_dat_remap_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dat_fire && dat_row >= PHYS_ADDR_W'(DAT_DEPTH)
    |-> req_spare[dat_row[SPARE_W-1:0]].valid
        && !req_spare[dat_row[SPARE_W-1:0]].retired
        && req_spare[dat_row[SPARE_W-1:0]].row == i_dat_req.addr)
  else $error("bank %0d: data remap to a spare that is not valid for the row", BANK);

  logic dat_row_mapped;

  always_comb begin
    dat_row_mapped = 1'b0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      dat_row_mapped |= req_spare[i].valid && !req_spare[i].retired
          && req_spare[i].row == i_dat_req.addr;
    end
  end

  a_dat_main_unmapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dat_fire && dat_row < PHYS_ADDR_W'(DAT_DEPTH)
    |-> dat_row == PHYS_ADDR_W'(i_dat_req.addr) && !dat_row_mapped)
  else $error("bank %0d: data access to a main row that is mapped to a spare", BANK);

  for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_tag_remap_check
    a_tag_remap_usable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_func_ce[t] && tag_row[t] >= TAG_ROW_W'(TAG_ROWS)
      |-> tag_spare[t][tag_row[t][SPARE_W-1:0]].valid
          && !tag_spare[t][tag_row[t][SPARE_W-1:0]].retired
          && tag_spare[t][tag_row[t][SPARE_W-1:0]].row == ROW_W'(i_tag_req.set))
    else $error("bank %0d: tag %0d remap to a spare that is not valid for the set", BANK, t);
  end

  for (genvar s = 0; s < SFS_PER_BANK; s++) begin : g_sf_remap_check
    a_sf_remap_usable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sf_func_ce[s] && sf_row[s] >= SF_ROW_W'(SF_ROWS)
      |-> sf_spare[s][sf_row[s][SPARE_W-1:0]].valid
          && !sf_spare[s][sf_row[s][SPARE_W-1:0]].retired
          && sf_spare[s][sf_row[s][SPARE_W-1:0]].row == ROW_W'(i_sf_req.set))
    else
      $error("bank %0d: snoop filter %0d remap to a spare that is not valid for the set", BANK, s);
  end

  a_ready_func_en :
  assert property (@(posedge i_clk) !i_func_en || !i_rst_n |-> !ready)
  else $error("bank %0d: ready without func_en or in reset", BANK);

  a_func_en_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_func_en |-> i_func_mode)
  else $error("bank %0d: func_en without func_mode", BANK);

  a_ready_not_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready |-> !test_mode)
  else $error("bank %0d: port ready in test mode", BANK);

  a_not_nominal_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_not_nominal |-> !ready && !o_ce_any)
  else $error("bank %0d: port ready or chip enable while the supply is not nominal", BANK);

  a_func_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|dat_func_ce) || (|tag_func_ce) || (|sf_func_ce) |-> ready)
  else $error("bank %0d: functional access while not ready", BANK);

  a_op_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_q.valid |-> !ready)
  else $error("bank %0d: test operation while a port is ready", BANK);

  a_shift_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chain_shift |-> !(i_dat_req.valid && ready) && !(i_tag_req.valid && ready)
                      && !(i_sf_req.valid && ready))
  else $error("bank %0d: repair chain shifts under functional traffic", BANK);

  a_act_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_act.clear && i_act.valid))
  else $error("bank %0d: act clear together with an id", BANK);

  a_rpt_after_cmp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rpt != '0 |-> $past(cmp_q, 3))
  else $error("bank %0d: report without a compared read", BANK);

  for (genvar k = 0; k < SLOTS_PER_BANK; k++) begin : g_slot_checks
    localparam int unsigned NUM_DAT_MEMBERS = (DAT_WAYS + SLOTS_PER_BANK - 1) / SLOTS_PER_BANK;

    logic [NUM_DAT_MEMBERS+2:0] members;

    assign members[NUM_DAT_MEMBERS+2] = (k == 0) && spare_active;

    for (genvar n = 0; n < NUM_DAT_MEMBERS; n++) begin : g_dat_member
      if (k + n * SLOTS_PER_BANK < DAT_WAYS) begin : g_way
        assign members[n] = dat_active[k+n*SLOTS_PER_BANK];
      end else begin : g_no_way
        assign members[n] = 1'b0;
      end
    end

    if (k < TAGS_PER_BANK) begin : g_tag_member
      assign members[NUM_DAT_MEMBERS] = tag_active[k];
    end else begin : g_no_tag_member
      assign members[NUM_DAT_MEMBERS] = 1'b0;
    end

    if (k < SFS_PER_BANK) begin : g_sf_member
      assign members[NUM_DAT_MEMBERS+1] = sf_active[k];
    end else begin : g_no_sf_member
      assign members[NUM_DAT_MEMBERS+1] = 1'b0;
    end

    a_slot_one_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(members))
    else $error("bank %0d: more than one active array in slot %0d", BANK, k);
  end

  if (ENTRY_LOAD) begin : g_load_checks
    for (genvar w = 0; w < DAT_WAYS; w++) begin : g_dat_stable
      a_load_other_collar :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
          i_entry_load.valid
      ) && !load_sel[w] && !i_chain_shift && collar_rst_n |=> $stable(
          dat_spare[w]
      ) && $stable(
          dat_col[w]
      ))
      else $error("bank %0d: entry load changed the repair register of way %0d", BANK, w);
    end

    a_load_narrow_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_entry_load.valid
    ) && !i_chain_shift && collar_rst_n |=> $stable(
        tag_spare
    ) && $stable(
        tag_col
    ) && $stable(
        sf_spare
    ) && $stable(
        sf_col
    ))
    else $error("bank %0d: entry load changed a tag or snoop-filter repair register", BANK);

    a_load_one_way :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load_sel))
    else $error("bank %0d: entry load decoded to several ways", BANK);
  end

  // Replaced way and the pair's spare array
  a_mapped_out_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replaced && int'(i_spare_map.way) < DAT_WAYS |-> !dat_func_ce[i_spare_map.way])
  else $error("bank %0d: functional request enabled the mapped-out way %0d", BANK, i_spare_map.way);

  a_spare_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dat_fire && (i_dat_spare || (replaced && i_dat_req.way == i_spare_map.way))
    |-> o_spare_func_ce && dat_func_ce == '0)
  else $error("bank %0d: request for the spare array reached a data array", BANK);

  a_spare_row_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_spare_func_ce || test_mode |-> o_spare_row == dat_row[DAT_PROW_W-1:0])
  else $error("bank %0d: spare row differs from the bank's remap", BANK);

  a_spare_steered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_spare_func_ce |-> i_spare_map.bank == PAIR_BANK)
  else $error("bank %0d: spare request while the map selects the other bank", BANK);

  a_spare_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_spare_func_ce, dat_func_ce}))
  else $error("bank %0d: data request enabled more than one array", BANK);

  a_spare_flag_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dat_spare |-> i_dat_req.valid)
  else $error("bank %0d: spare flag without a data request", BANK);

  a_spare_rdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      o_spare_func_ce && !i_dat_req.write
  ) && !(HOME && $past(
      test_dat_ce
  )) |-> i_spare_rdata == '0)
  else $error("bank %0d: spare read word without a read of the spare by this bank", BANK);

  if (ENTRY_LOAD) begin : g_spare_load_checks
    a_spare_load_no_way :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spare_load |-> load_sel == '0)
    else $error("bank %0d: entry load for the spare array reached a data collar", BANK);
  end

  a_rpt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_rpt))
  else $error("bank %0d: unknown report", BANK);

  // Read data is zero after a cycle in which the port took no read, so that a
  // port that is not ready returns constants
  a_dat_rdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      dat_fire && !i_dat_req.write
  ) && !$past(
      test_dat_ce
  ) |-> o_dat_rdata == '0)
  else $error("bank %0d: data read data without a read", BANK);

  a_tag_rdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_tag_req.valid && ready && i_tag_req.wstrb == '0
  ) |-> o_tag_rdata == '0)
  else $error("bank %0d: tag read data without a read", BANK);

  a_sf_rdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_sf_req.valid && ready && i_sf_req.wstrb == '0
  ) |-> o_sf_rdata == '0)
  else $error("bank %0d: snoop-filter read data without a read", BANK);

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(ready))
  else $error("bank %0d: unknown ready", BANK);
`endif

endmodule
