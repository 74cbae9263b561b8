// Remap proof: one field-build bank port with two 8-word data arrays and its pair's spare array
module cnm_fml_remap
  import cnm_pkg::*;
(
    input logic next_rst_n,
    input logic next_func_en,
    input dat_req_t next_dat_req,
    input tag_req_t next_tag_req,
    input sf_req_t next_sf_req,
    input arr_type_e next_op_type,
    input act_cmd_t next_act,
    input test_op_t next_op,
    input logic next_chain_shift,
    input logic next_chain_dat,
    input logic next_chain_tag,
    input logic next_chain_sf,
    input entry_load_t next_entry_load,
    input logic next_dat_spare,
    input logic next_chain_spare,
    input logic next_other_ce,
    input logic next_other_we,
    input logic [3:0] next_other_row,
    input logic [DAT_PHYS_BITS-1:0] next_other_wdata,
    input logic [DAT_BITS-1:0] probe_data,
    input logic            probe_bit
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned WAYS = 2;

  // The trace starts in reset
  logic clk;
  logic started;

  cnm_fml_clock u_clock (.clk(clk));

  // Inputs change only at the rising edge, as they would from flops
  logic rst_n = 1'b0;
  logic func_en;
  dat_req_t dat_req;
  tag_req_t tag_req;
  sf_req_t sf_req;
  arr_type_e op_type;
  act_cmd_t act;
  test_op_t op;
  logic chain_shift;
  logic chain_dat;
  logic chain_tag;
  logic chain_sf;
  entry_load_t entry_load;
  logic dat_spare_flag;
  logic chain_spare;
  logic other_ce;
  logic other_we;
  logic [3:0] other_row;
  logic [DAT_PHYS_BITS-1:0] other_wdata;

  always @(posedge clk) begin
    dat_spare_flag <= next_dat_spare;
    chain_spare <= next_chain_spare;
    other_ce <= next_other_ce;
    other_we <= next_other_we;
    other_row <= next_other_row;
    other_wdata <= next_other_wdata;
    rst_n <= next_rst_n;
    func_en <= next_func_en;
    dat_req <= next_dat_req;
    tag_req <= next_tag_req;
    sf_req <= next_sf_req;
    op_type <= next_op_type;
    act <= next_act;
    op <= next_op;
    chain_shift <= next_chain_shift;
    chain_dat <= next_chain_dat;
    chain_tag <= next_chain_tag;
    chain_sf <= next_chain_sf;
    entry_load <= next_entry_load;
  end

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!started) assume (!rst_n);
  end

  dat_rdata_t dat_rdata;
  tag_rdata_t tag_rdata;
  sf_rdata_t sf_rdata;
  logic dat_ready;
  logic tag_ready;
  logic sf_ready;
  logic port_err;
  logic chain_dat_out;
  logic chain_tag_out;
  logic chain_sf_out;
  fail_rpt_t [SLOTS_PER_BANK-1:0] rpt;

  // Spare array of the pair. The other bank of the pair is free inputs that
  // keep to what its port decodes: a spare request only while the map names
  // it, and no entry loads.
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
      .i_func_ce    ({other_ce, bp_spare_ce}),
      .i_func_we    ({other_we & other_ce, bp_spare_we}),
      .i_row        ({other_row, bp_spare_row}),
      .i_wdata      ({other_wdata, bp_spare_wdata}),
      .i_test_mode  (bp_test_mode),
      .i_test_ce    (bp_spare_test_ce),
      .i_test_we    (bp_spare_test_we),
      .i_act_clear  (act.clear),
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
      .i_tag_req    (tag_req),
      .o_tag_ready  (tag_ready),
      .o_tag_rdata  (tag_rdata),
      .i_sf_req     (sf_req),
      .o_sf_ready   (sf_ready),
      .o_sf_rdata   (sf_rdata),
      .o_port_err   (port_err),
      .i_type       (op_type),
      .i_act        (act),
      .i_op         (op),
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

  // Repair registers, as the bank port sees them
  spare_entry_t [WAYS-1:0][NUM_SPARE_ROWS-1:0] dat_spare;
  col_entry_t [WAYS-1:0] dat_col;
  spare_entry_t [TAGS_PER_BANK-1:0][NUM_SPARE_ROWS-1:0] tag_spare;
  spare_entry_t [SFS_PER_BANK-1:0][NUM_SPARE_ROWS-1:0] sf_spare;

  assign dat_spare = u_bp.dat_spare;
  assign dat_col = u_bp.dat_col;
  assign tag_spare = u_bp.tag_spare;
  assign sf_spare = u_bp.sf_spare;

  // Usable entry: valid and not retired
  function automatic logic usable(input spare_entry_t entry, input logic [ROW_W-1:0] row);
    return entry.valid && !entry.retired && entry.row == row;
  endfunction

  function automatic logic unique_rows(input spare_entry_t [NUM_SPARE_ROWS-1:0] spare);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
        if (spare[i].valid && !spare[i].retired && spare[j].valid && !spare[j].retired &&
            spare[i].row == spare[j].row) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Retired marks of the repair image for the data arrays. The repair
  // distribution loads the collars from the image (valid & ~retired, and the
  // mark itself) and checks the load before the ports become ready, so we
  // take the registers as the image in the first ready cycle. Entry loads
  // then retire every spare they clear, as soft repair does.
  logic ready;
  logic ready_q;
  logic [WAYS:0][NUM_SPARE_ROWS-1:0] image_retired;
  logic load_q;
  entry_load_t load_r;

  assign ready = u_bp.ready;

  always @(posedge clk) begin
    ready_q <= ready;
    load_q  <= entry_load.valid && entry_load.bank == '0 && rst_n;
    load_r  <= entry_load;
    if (load_q) begin
      if (load_r.clear) begin
        image_retired[load_r.to_spare ? WAYS : load_r.way][load_r.clear_spare] <= 1'b1;
      end
    end
  end

  // Register that an entry load names
  spare_entry_t [NUM_SPARE_ROWS-1:0] load_spare;
  int load_index;

  always @(*) begin
    load_index = entry_load.to_spare ? WAYS : int'(entry_load.way[0]);
    load_spare = entry_load.to_spare ? sp_spare : dat_spare[entry_load.way[0]];
  end

  // Environment
  always @(posedge clk) begin
    if (started) begin
      // The chain shifts only while the ports are off
      if (chain_shift) assume (!func_en);

      // The registers hold the checked image when the ports come up
      if (ready && !ready_q) begin
        for (int w = 0; w < WAYS; w++) begin
          assume (unique_rows(dat_spare[w]));
          for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
            assume (image_retired[w][i] == dat_spare[w][i].retired);
            if (dat_spare[w][i].retired) assume (!dat_spare[w][i].valid);
          end
        end
        for (int t = 0; t < TAGS_PER_BANK; t++) assume (unique_rows(tag_spare[t]));
        for (int s = 0; s < SFS_PER_BANK; s++) assume (unique_rows(sf_spare[s]));
        assume (unique_rows(sp_spare));
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          assume (image_retired[WAYS][i] == sp_spare[i].retired);
          if (sp_spare[i].retired) assume (!sp_spare[i].valid);
        end
      end

      // The other bank of the pair asks for the spare only while the map
      // names it, and a request flagged for the spare only comes from the
      // bank that the map names
      if (other_ce) assume (map.bank && !bp_test_mode);
      if (dat_spare_flag) assume (dat_req.valid && !map.bank);
      if (load_q && load_r.map_load) assume (!dat_spare_flag);

      // Data requests stay inside the 8 words
      if (dat_req.valid) assume (dat_req.way < WAY_W'(WAYS) && dat_req.addr < ROW_W'(DEPTH));

      // Entry loads as soft repair issues them: while the ports are up, not
      // next to a chain shift, into a free spare, clearing any other entry
      // that holds the row. A load that clears its own spare only takes that
      // spare out, and any spare may be taken out.
      if (entry_load.valid) assume (ready && !chain_shift);
      if (entry_load.valid) assume (entry_load.bank == '0 || !entry_load.to_spare);
      if (entry_load.valid && entry_load.bank == '0) begin
        assume (entry_load.way < WAY_W'(WAYS) && entry_load.row < ROW_W'(DEPTH));
        assume (!load_q || load_r.to_spare != entry_load.to_spare ||
                (!entry_load.to_spare && load_r.way != entry_load.way));
      end
      if (entry_load.valid && entry_load.bank == '0 &&
          !(entry_load.clear && entry_load.clear_spare == entry_load.spare)) begin
        assume (!load_spare[entry_load.spare].valid);
        assume (!image_retired[load_index][entry_load.spare]);
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (SPARE_W'(i) != entry_load.spare && usable(load_spare[i], entry_load.row)) begin
            assume (entry_load.clear && entry_load.clear_spare == SPARE_W'(i));
          end
        end
      end
    end
  end

  // Physical row of a functional access against the register it came from
  logic [PHYS_ADDR_W-1:0] dat_row;
  logic dat_fire;
  logic [NUM_SPARE_ROWS-1:0] dat_usable;

  assign dat_row  = u_bp.dat_row;
  assign dat_fire = u_bp.dat_fire;

  // The array a request reaches: the spare for a flagged request and for
  // the way that the map replaces in this bank, the addressed way otherwise
  logic to_spare;
  int target;
  spare_entry_t [NUM_SPARE_ROWS-1:0] tgt_spare;
  col_entry_t tgt_col;

  always @(*) begin
    to_spare = dat_spare_flag || (map.valid && !map.bank && map.way == dat_req.way);
    target = to_spare ? WAYS : int'(dat_req.way[0]);
    tgt_spare = to_spare ? sp_spare : dat_spare[dat_req.way[0]];
    tgt_col = to_spare ? sp_col : dat_col[dat_req.way[0]];
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      dat_usable[i] = usable(tgt_spare[i], dat_req.addr);
    end
  end

  // Macro enables of the data arrays
  logic [WAYS-1:0] dat_ce;

  for (genvar w = 0; w < WAYS; w++) begin : g_dat_ce
    assign dat_ce[w] = u_bp.g_dat[w].u_collar.ram_ce;
  end

  // I/O shift round trip with the failing I/O forced to any value
  logic [DAT_BITS:0] probe_phys;
  logic [DAT_BITS:0] probe_damaged;
  logic [DAT_BITS-1:0] probe_back;

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b1)
  ) u_probe_wr (
      .i_col (tgt_col),
      .i_data(probe_data),
      .o_data(probe_phys)
  );

  always @(*) begin
    probe_damaged = probe_phys;
    if (tgt_col.valid) begin
      probe_damaged[tgt_col.idx] = probe_bit;
    end else begin
      probe_damaged[DAT_BITS] = probe_bit;
    end
  end

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b0)
  ) u_probe_rd (
      .i_col (tgt_col),
      .i_data(probe_damaged),
      .o_data(probe_back)
  );

  always @(posedge clk) begin
    if (started && rst_n && ready) begin
      // Every register holds each row at most once
      for (int w = 0; w < WAYS; w++) begin
        assert (unique_rows(dat_spare[w]));
      end
      for (int w = 0; w < WAYS; w++) begin
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (dat_spare[w][i].valid && !dat_spare[w][i].retired) assert (!image_retired[w][i]);
        end
      end
      assert (unique_rows(sp_spare));
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (sp_spare[i].valid && !sp_spare[i].retired) assert (!image_retired[WAYS][i]);
      end

      // A functional request never enables a mapped-out array, and the
      // spare only for its own requests and never for both banks
      for (int w = 0; w < WAYS; w++) begin
        if (map.valid && !map.bank && map.way == WAY_W'(w)) begin
          assert (!dat_ce[w]);
        end
        if (dat_ce[w]) begin
          assert (dat_fire && !to_spare && dat_req.way == WAY_W'(w));
        end
      end
      assert (!(bp_spare_ce && other_ce));
      if (u_spare.u_collar.ram_ce) assert ((dat_fire && to_spare) || (map.bank && other_ce));
      if (dat_fire && to_spare) assert (u_spare.u_collar.ram_ce);
      for (int t = 0; t < TAGS_PER_BANK; t++) assert (unique_rows(tag_spare[t]));
      for (int s = 0; s < SFS_PER_BANK; s++) assert (unique_rows(sf_spare[s]));

      if (dat_fire) begin
        if (dat_row >= PHYS_ADDR_W'(DEPTH)) begin
          // A spare only when its entry is usable for the row and the
          // image has not retired it
          assert (dat_row < PHYS_ADDR_W'(DEPTH + NUM_SPARE_ROWS));
          assert (dat_usable[dat_row[SPARE_W-1:0]]);
          assert (!image_retired[target][dat_row[SPARE_W-1:0]]);
        end else begin
          // The main row only when no usable entry holds it
          assert (dat_row == PHYS_ADDR_W'(dat_req.addr));
          assert (dat_usable == '0);
        end

        // The failing I/O, or the unused spare I/O, never reaches read data
        assert (probe_back == probe_data);
        if (!tgt_col.valid) assert (probe_phys[DAT_BITS] == 1'b0);
      end

      for (int t = 0; t < TAGS_PER_BANK; t++) begin
        if (u_bp.tag_func_ce[t]) begin
          if (u_bp.tag_row[t] >= TAG_ROWS) begin
            assert (usable(tag_spare[t][u_bp.tag_row[t][SPARE_W-1:0]], ROW_W'(tag_req.set)));
          end else begin
            assert (u_bp.tag_row[t] == 8'(tag_req.set));
            for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
              assert (!usable(tag_spare[t][i], ROW_W'(tag_req.set)));
            end
          end
        end
      end

      for (int s = 0; s < SFS_PER_BANK; s++) begin
        if (u_bp.sf_func_ce[s]) begin
          if (u_bp.sf_row[s] >= SF_ROWS) begin
            assert (usable(sf_spare[s][u_bp.sf_row[s][SPARE_W-1:0]], ROW_W'(sf_req.set)));
          end else begin
            assert (u_bp.sf_row[s] == 8'(sf_req.set));
            for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
              assert (!usable(sf_spare[s][i], ROW_W'(sf_req.set)));
            end
          end
        end
      end
    end
  end

endmodule
