// Read-after-write proof of the bank port, its collars and 8-word data
// arrays with the pair's spare array, through a migration's spare requests
// and map loads, with the functional side and the repair chain free
module cnm_fml_read_write_bank
  import cnm_pkg::*;
(
    input logic next_rst_n,
    input logic next_func_en,
    input dat_req_t next_dat_req,
    input logic next_chain_shift,
    input logic next_chain_dat,
    input logic next_chain_tag,
    input logic next_chain_sf,
    input logic next_chain_spare,
    input logic next_dat_spare,
    input entry_load_t next_entry_load,
    input logic next_watch_way,
    input logic [2:0] next_watch_addr
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned WAYS = 2;

  logic clk;
  logic started;

  cnm_fml_clock u_clock (.clk(clk));

  // Inputs change only at the rising edge, as they would from flops
  logic rst_n = 1'b0;
  logic func_en;
  dat_req_t dat_req;
  logic chain_shift;
  logic chain_dat;
  logic chain_tag;
  logic chain_sf;
  logic chain_spare;
  logic dat_spare_flag;
  entry_load_t entry_load;

  always @(posedge clk) begin
    chain_spare <= next_chain_spare;
    dat_spare_flag <= next_dat_spare;
    entry_load <= next_entry_load;
    rst_n <= next_rst_n;
    func_en <= next_func_en;
    dat_req <= next_dat_req;
    chain_shift <= next_chain_shift;
    chain_dat <= next_chain_dat;
    chain_tag <= next_chain_tag;
    chain_sf <= next_chain_sf;
  end

  initial started = 1'b0;

  logic ready_q;

  always @(posedge clk) begin
    started <= 1'b1;
    ready_q <= u_bp.ready;
    if (!started) assume (!rst_n);
  end

  // Design
  logic dat_ready;
  dat_rdata_t dat_rdata;
  tag_rdata_t tag_rdata;
  sf_rdata_t sf_rdata;
  logic tag_ready;
  logic sf_ready;
  logic port_err;
  logic chain_dat_out;
  logic chain_tag_out;
  logic chain_sf_out;
  fail_rpt_t [SLOTS_PER_BANK-1:0] rpt;

  // Spare array of the pair, the other bank idle
  spare_map_t map;
  spare_entry_t [NUM_SPARE_ROWS-1:0] sp_spare;
  col_entry_t sp_col;
  logic [1:0][DAT_PHYS_BITS-1:0] sp_rdata;
  logic bp_spare_ce;
  logic bp_spare_we;
  logic [3:0] bp_spare_row;
  logic [DAT_PHYS_BITS-1:0] bp_spare_wdata;
  logic bp_test_mode;
  logic bp_spare_test_ce;
  logic bp_spare_test_we;
  logic bp_spare_act_set;
  logic sp_active;
  logic bp_spare_load;
  logic [NUM_SPARE_ROWS-1:0] bp_load_hit;
  logic [NUM_SPARE_ROWS-1:0] bp_load_set;
  logic [ROW_W-1:0] bp_load_row;
  logic chain_spare_out;

  cnm_spare_array #(
      .PAIR      (0),
      .ENTRY_LOAD(1'b1),
      .DAT_DEPTH (DEPTH)
  ) u_spare (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_ce    ({1'b0, bp_spare_ce}),
      .i_func_we    ({1'b0, bp_spare_we}),
      .i_row        ({4'd0, bp_spare_row}),
      .i_wdata      ({{DAT_PHYS_BITS{1'b0}}, bp_spare_wdata}),
      .i_test_mode  (bp_test_mode),
      .i_test_ce    (bp_spare_test_ce),
      .i_test_we    (bp_spare_test_we),
      .i_act_clear  (1'b0),
      .i_act_set    (bp_spare_act_set),
      .o_act        (sp_active),
      .o_rdata      (sp_rdata),
      .o_spare      (sp_spare),
      .o_col        (sp_col),
      .o_map        (map),
      .i_chain_shift(chain_shift),
      .i_chain_si   (chain_spare),
      .o_chain_so   (chain_spare_out),
      .i_load       ({1'b0, bp_spare_load}),
      .i_load_hit   ({{NUM_SPARE_ROWS{1'b0}}, bp_load_hit}),
      .i_load_set   ({{NUM_SPARE_ROWS{1'b0}}, bp_load_set}),
      .i_load_row   ({{ROW_W{1'b0}}, bp_load_row}),
      .i_entry_load (entry_load)
  );

  cnm_bank_port #(
      .BANK      (0),
      .ENTRY_LOAD(1'b1),
      .DAT_DEPTH (DEPTH),
      .DAT_WAYS  (WAYS)
  ) u_bp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_en    (func_en),
      .i_func_mode  (func_en),
      .i_not_nominal(1'b0),
      .i_dat_req    (dat_req),
      .o_dat_ready  (dat_ready),
      .o_dat_rdata  (dat_rdata),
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
      .i_chain_shift(chain_shift),
      .i_chain_dat  (chain_dat),
      .o_chain_dat  (chain_dat_out),
      .i_chain_tag  (chain_tag),
      .o_chain_tag  (chain_tag_out),
      .i_chain_sf   (chain_sf),
      .o_chain_sf   (chain_sf_out),
      .i_entry_load (entry_load),
      .i_dat_spare    (dat_spare_flag),
      .i_spare_map    (map),
      .i_spare_spare  (sp_spare),
      .i_spare_col    (sp_col),
      .i_spare_rdata  (sp_rdata[0]),
      .o_spare_func_ce(bp_spare_ce),
      .o_spare_func_we(bp_spare_we),
      .o_spare_row    (bp_spare_row),
      .o_spare_wdata  (bp_spare_wdata),
      .o_test_mode    (bp_test_mode),
      .o_spare_test_ce(bp_spare_test_ce),
      .o_spare_test_we(bp_spare_test_we),
      .o_spare_act_set(bp_spare_act_set),
      .i_spare_active (sp_active),
      .o_spare_load   (bp_spare_load),
      .o_load_hit     (bp_load_hit),
      .o_load_set     (bp_load_set),
      .o_load_row     (bp_load_row)
  );

  // Reference: the last write of one word of way 0 or 1, chosen freely at
  // the start, so the proof holds for every word. Offline test and reset
  // may change every word, so a word is known from its first write after
  // the port becomes ready. The spare's word at the same address is in step
  // (synced) when it holds that last write, as the copy leaves it.
  logic watch_way;
  logic [2:0] watch_addr;
  logic [DAT_BITS-1:0] shadow;
  logic known;
  logic func_go;

  always @(posedge clk) begin
    if (!started) begin
      watch_way  <= next_watch_way;
      watch_addr <= next_watch_addr;
    end
  end

  function automatic logic watched(input logic [WAY_W-1:0] w, input logic [ROW_W-1:0] a);
    return w == WAY_W'(watch_way) && a == ROW_W'(watch_addr);
  endfunction

  function automatic logic spare_usable(input int w, input int i);
    return u_bp.dat_spare[w][i].valid && !u_bp.dat_spare[w][i].retired;
  endfunction

  function automatic logic sp_usable(input int i);
    return sp_spare[i].valid && !sp_spare[i].retired;
  endfunction

  // A map that moves the watched way to the spare
  function automatic logic moves_watched(input spare_map_t m);
    return m.valid && !m.bank && m.way == WAY_W'(watch_way);
  endfunction

  logic synced;
  logic routed;
  logic to_spare;
  logic spare_written;
  logic way_written;
  logic [DAT_BITS-1:0] shadow_nxt;
  logic switch_now;
  logic switch_pending;

  assign func_go = dat_req.valid && dat_ready;
  assign routed = moves_watched(map);
  assign to_spare = dat_spare_flag || (map.valid && !map.bank && map.way == dat_req.way);
  assign spare_written = func_go && dat_req.write && dat_req.addr == ROW_W'(watch_addr) && to_spare;
  assign way_written = func_go && dat_req.write && watched(dat_req.way, dat_req.addr) && !to_spare;
  assign shadow_nxt = (func_go && dat_req.write && !dat_spare_flag &&
                       watched(dat_req.way, dat_req.addr)) ? dat_req.wdata : shadow;
  assign switch_now = entry_load.valid && entry_load.map_load && moves_watched(entry_load.map);
  assign switch_pending = u_spare.map_load && moves_watched(u_spare.map_bus);

  always @(posedge clk) begin
    if (!rst_n || !dat_ready) begin
      known  <= 1'b0;
      synced <= 1'b0;
    end else begin
      if (func_go && dat_req.write && !dat_spare_flag && watched(dat_req.way, dat_req.addr)) begin
        shadow <= dat_req.wdata;
        known  <= 1'b1;
      end
      if (spare_written) synced <= dat_req.wdata == shadow_nxt;
      else if (way_written) synced <= 1'b0;
    end
  end

  // Environment
  always @(posedge clk) begin
    if (started) begin
      // The repair chain shifts only while the ports are off, and the loaded
      // repair holds each row at most once
      if (chain_shift) assume (!func_en);
      if (u_bp.ready && !ready_q) begin
        for (int w = 0; w < WAYS; w++) begin
          for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
            for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
              assume (!(spare_usable(w, i) && spare_usable(w, j) &&
                        u_bp.dat_spare[w][i].row == u_bp.dat_spare[w][j].row));
            end
          end
        end
      end

      // Requests to ways 0 and 1 and the 8 words
      if (dat_req.valid) assume (dat_req.way < WAY_W'(WAYS) && dat_req.addr < ROW_W'(DEPTH));

      // The repair of the spare also holds each row once
      if (u_bp.ready && !ready_q) begin
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
            assume (!(sp_usable(i) && sp_usable(j) && sp_spare[i].row == sp_spare[j].row));
          end
        end
      end

      // Migration requests: spare operations of steps 1 and 2 come from this
      // bank while the map names it and is not yet valid
      if (dat_spare_flag) assume (dat_req.valid && !map.valid && !map.bank);

      // Map loads as a migration sends them: to a map that is not valid,
      // one at a time, while the ports are up, with a spare entry part that
      // changes no remap (a clear of an entry the remap does not use, or
      // entry 0 set to its own row). The switch waits for the copy of the
      // watched word, and the way lock keeps its writes and the spare
      // operations away until the map has switched.
      if (entry_load.valid) begin
        assume (entry_load.bank == '0 && entry_load.map_load && entry_load.to_spare);
        assume (u_bp.ready && !chain_shift && !map.valid && !u_spare.map_load);
        assume ((entry_load.clear && entry_load.clear_spare == entry_load.spare &&
                 !sp_usable(int'(entry_load.spare))) ||
                (!entry_load.clear && entry_load.spare == '0 && sp_usable(0) &&
                 entry_load.row == sp_spare[0].row));
      end
      if (switch_now) assume (!known || synced);
      if (switch_now || switch_pending) begin
        assume (!dat_spare_flag);
        assume (!(dat_req.valid && dat_req.write && dat_req.way == WAY_W'(watch_way)));
      end
    end
  end

  // Check: a read of a written word returns the last write
  logic check_q;
  logic [DAT_BITS-1:0] expect_q;

  always @(posedge clk) begin
    if (!rst_n || !dat_ready) begin
      check_q <= 1'b0;
    end else begin
      check_q  <= func_go && !dat_req.write && !dat_spare_flag && known &&
                  watched(dat_req.way, dat_req.addr);
      expect_q <= shadow;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && check_q) assert (dat_rdata == expect_q);
  end

  // Check: spare operations of a migration never reach a data array
  always @(posedge clk) begin
    if (started && rst_n && dat_spare_flag && func_go) begin
      assert (!u_bp.g_dat[0].u_collar.ram_ce && !u_bp.g_dat[1].u_collar.ram_ce);
    end
  end

  // Invariants that carry the induction: the collars leave reset before the
  // port is ready, the repair holds each row once, and the watched word
  // sits in its physical row
  always @(posedge clk) begin
    if (started && ready_q) assert (u_bp.collar_rst_n_q && u_spare.collar_rst_n_q);
    if (started && rst_n && dat_ready) begin
      assert (u_bp.load_sel == '0 && bp_spare_load == u_spare.map_load);
      if (!bp_spare_load) assert (u_bp.load_hit == '0);
      for (int e = 0; e < NUM_SPARE_ROWS; e++) begin
        if (bp_spare_load && bp_load_hit[e]) begin
          if (bp_load_set[e]) assert (sp_usable(e) && sp_spare[e].row == bp_load_row);
          else assert (!sp_usable(e));
        end
      end
      for (int w = 0; w < WAYS; w++) begin
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
            assert (!(spare_usable(w, i) && spare_usable(w, j) &&
                      u_bp.dat_spare[w][i].row == u_bp.dat_spare[w][j].row));
          end
        end
      end
    end
  end

  // Physical word at the watched address in each data array and in the
  // spare, each under its own repair
  logic [WAYS:0][DAT_PHYS_BITS-1:0] stored_at;
  logic [DAT_PHYS_BITS-1:0] stored;
  logic [DAT_PHYS_BITS-1:0] stored_spare;
  logic [DAT_PHYS_BITS-1:0] expected;
  logic [DAT_PHYS_BITS-1:0] expected_spare;

  for (genvar w = 0; w <= WAYS; w++) begin : g_way
    logic hit;
    logic [SPARE_W-1:0] index;
    spare_entry_t [NUM_SPARE_ROWS-1:0] entries;

    if (w < WAYS) begin : g_dat
      assign entries = u_bp.dat_spare[w];
      always @(*) begin
        hit = 1'b0;
        index = '0;
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (entries[i].valid && !entries[i].retired && entries[i].row == ROW_W'(watch_addr)) begin
            hit = 1'b1;
            index = SPARE_W'(i);
          end
        end
        if (hit) begin
          stored_at[w] = {u_bp.g_dat[w].u_collar.u_ram.g_split.g_spare[2].u_spare.u_macro.mem[index],
                          u_bp.g_dat[w].u_collar.u_ram.g_split.g_spare[1].u_spare.u_macro.mem[index],
                          u_bp.g_dat[w].u_collar.u_ram.g_split.g_spare[0].u_spare.u_macro.mem[index]}
                         [DAT_PHYS_BITS-1:0];
        end else if (!watch_addr[2]) begin
          stored_at[w] = {u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_top.u_macro.mem[watch_addr][0],
                          u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_lo.u_macro.mem[watch_addr[1:0]]};
        end else begin
          stored_at[w] = {u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_top.u_macro.mem[watch_addr][0],
                          u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_hi.u_macro.mem[watch_addr[1:0]]};
        end
      end
    end else begin : g_spare
      assign entries = sp_spare;
      always @(*) begin
        hit = 1'b0;
        index = '0;
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (entries[i].valid && !entries[i].retired && entries[i].row == ROW_W'(watch_addr)) begin
            hit = 1'b1;
            index = SPARE_W'(i);
          end
        end
        if (hit) begin
          stored_at[w] = {u_spare.u_collar.u_ram.g_split.g_spare[2].u_spare.u_macro.mem[index],
                          u_spare.u_collar.u_ram.g_split.g_spare[1].u_spare.u_macro.mem[index],
                          u_spare.u_collar.u_ram.g_split.g_spare[0].u_spare.u_macro.mem[index]}
                         [DAT_PHYS_BITS-1:0];
        end else if (!watch_addr[2]) begin
          stored_at[w] = {u_spare.u_collar.u_ram.g_split.u_main_top.u_macro.mem[watch_addr][0],
                          u_spare.u_collar.u_ram.g_split.u_main_lo.u_macro.mem[watch_addr[1:0]]};
        end else begin
          stored_at[w] = {u_spare.u_collar.u_ram.g_split.u_main_top.u_macro.mem[watch_addr][0],
                          u_spare.u_collar.u_ram.g_split.u_main_hi.u_macro.mem[watch_addr[1:0]]};
        end
      end
    end
  end

  assign stored = stored_at[watch_way];
  assign stored_spare = stored_at[WAYS];

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b1)
  ) u_shift (
      .i_col (u_bp.dat_col[watch_way]),
      .i_data(shadow),
      .o_data(expected)
  );

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b1)
  ) u_shift_spare (
      .i_col (sp_col),
      .i_data(shadow),
      .o_data(expected_spare)
  );

  // The watched word sits in the array that serves its way, and in the
  // spare too while the spare is in step, up to and through the switch
  always @(posedge clk) begin
    if (started && rst_n && dat_ready && known) begin
      if (routed) assert (stored_spare == expected_spare);
      else assert (stored == expected);
      if (synced) assert (stored_spare == expected_spare);
      if (switch_pending) assert (synced && !routed);
    end
    if (started && rst_n && dat_ready) begin
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
          assert (!(sp_usable(i) && sp_usable(j) && sp_spare[i].row == sp_spare[j].row));
        end
      end
    end
  end

endmodule
