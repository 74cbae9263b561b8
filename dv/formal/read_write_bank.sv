// Read-after-write proof of the bank port, its collars and 8-word data
// arrays, with the functional side and the repair chain free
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

  always @(posedge clk) begin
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

  cnm_bank_port #(
      .BANK      (0),
      .ENTRY_LOAD(1'b1),
      .DAT_DEPTH (DEPTH),
      .DAT_WAYS  (WAYS)
  ) u_bp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_en    (func_en),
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
      .i_entry_load ('0)
  );

  // Reference: the last write of one word of way 0 or 1, chosen freely at
  // the start, so the proof holds for every word. Offline test and reset
  // may change every word, so a word is known from its first write after
  // the port becomes ready.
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

  assign func_go = dat_req.valid && dat_ready;

  always @(posedge clk) begin
    if (!rst_n || !dat_ready) begin
      known <= 1'b0;
    end else if (func_go && dat_req.write && watched(dat_req.way, dat_req.addr)) begin
      shadow <= dat_req.wdata;
      known  <= 1'b1;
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
    end
  end

  // Check: a read of a written word returns the last write
  logic check_q;
  logic [DAT_BITS-1:0] expect_q;

  always @(posedge clk) begin
    if (!rst_n || !dat_ready) begin
      check_q <= 1'b0;
    end else begin
      check_q  <= func_go && !dat_req.write && known && watched(dat_req.way, dat_req.addr);
      expect_q <= shadow;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && check_q) assert (dat_rdata == expect_q);
  end

  // Invariants that carry the induction: the collars leave reset before the
  // port is ready, the repair holds each row once, and the watched word
  // sits in its physical row
  always @(posedge clk) begin
    if (started && ready_q) assert (u_bp.collar_rst_n_q);
    if (started && rst_n && dat_ready) begin
      assert (u_bp.load_sel == '0 && u_bp.load_hit == '0);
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

  logic [WAYS-1:0][DAT_PHYS_BITS-1:0] stored_way;
  logic [DAT_PHYS_BITS-1:0] stored;
  logic [DAT_PHYS_BITS-1:0] expected;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic hit;
    logic [SPARE_W-1:0] index;

    always @(*) begin
      hit = 1'b0;
      index = '0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (spare_usable(w, i) && u_bp.dat_spare[w][i].row == ROW_W'(watch_addr)) begin
          hit = 1'b1;
          index = SPARE_W'(i);
        end
      end
      if (hit) begin
        stored_way[w] = {u_bp.g_dat[w].u_collar.u_ram.g_split.g_spare[2].u_spare.u_macro.mem[index],
                         u_bp.g_dat[w].u_collar.u_ram.g_split.g_spare[1].u_spare.u_macro.mem[index],
                         u_bp.g_dat[w].u_collar.u_ram.g_split.g_spare[0].u_spare.u_macro.mem[index]}
                        [DAT_PHYS_BITS-1:0];
      end else if (!watch_addr[2]) begin
        stored_way[w] = {u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_top.u_macro.mem[watch_addr][0],
                         u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_lo.u_macro.mem[watch_addr[1:0]]};
      end else begin
        stored_way[w] = {u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_top.u_macro.mem[watch_addr][0],
                         u_bp.g_dat[w].u_collar.u_ram.g_split.u_main_hi.u_macro.mem[watch_addr[1:0]]};
      end
    end
  end

  assign stored = stored_way[watch_way];

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b1)
  ) u_shift (
      .i_col (u_bp.dat_col[watch_way]),
      .i_data(shadow),
      .o_data(expected)
  );

  always @(posedge clk) begin
    if (started && rst_n && dat_ready && known) assert (stored == expected);
  end

endmodule
