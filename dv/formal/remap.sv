// Remap proof: one field-build bank port with two 8-word data arrays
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

  always @(posedge clk) begin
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
      .i_entry_load (entry_load)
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
  logic [WAYS-1:0][NUM_SPARE_ROWS-1:0] image_retired;
  logic load_q;
  entry_load_t load_r;

  assign ready = u_bp.ready;

  always @(posedge clk) begin
    ready_q <= ready;
    load_q  <= entry_load.valid && entry_load.bank == '0 && rst_n;
    load_r  <= entry_load;
    if (load_q) begin
      if (load_r.clear) begin
        image_retired[load_r.way][load_r.clear_spare] <= 1'b1;
      end
    end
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
      end

      // Data requests stay inside the 8 words
      if (dat_req.valid) assume (dat_req.way < WAY_W'(WAYS) && dat_req.addr < ROW_W'(DEPTH));

      // Entry loads as soft repair issues them: while the ports are up, not
      // next to a chain shift, into a free spare, clearing any other entry
      // that holds the row. A load that clears its own spare only takes that
      // spare out, and any spare may be taken out.
      if (entry_load.valid) assume (ready && !chain_shift);
      if (entry_load.valid && entry_load.bank == '0) begin
        assume (entry_load.way < WAY_W'(WAYS) && entry_load.row < ROW_W'(DEPTH));
        assume (!load_q || load_r.way != entry_load.way);
      end
      if (entry_load.valid && entry_load.bank == '0 &&
          !(entry_load.clear && entry_load.clear_spare == entry_load.spare)) begin
        assume (!dat_spare[entry_load.way][entry_load.spare].valid);
        assume (!image_retired[entry_load.way][entry_load.spare]);
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (SPARE_W'(i) != entry_load.spare &&
              usable(dat_spare[entry_load.way][i], entry_load.row)) begin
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

  always @(*) begin
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      dat_usable[i] = usable(dat_spare[dat_req.way][i], dat_req.addr);
    end
  end

  // I/O shift round trip with the failing I/O forced to any value
  logic [DAT_BITS:0] probe_phys;
  logic [DAT_BITS:0] probe_damaged;
  logic [DAT_BITS-1:0] probe_back;

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b1)
  ) u_probe_wr (
      .i_col (dat_col[dat_req.way]),
      .i_data(probe_data),
      .o_data(probe_phys)
  );

  always @(*) begin
    probe_damaged = probe_phys;
    if (dat_col[dat_req.way].valid) begin
      probe_damaged[dat_col[dat_req.way].idx] = probe_bit;
    end else begin
      probe_damaged[DAT_BITS] = probe_bit;
    end
  end

  cnm_io_shift #(
      .BITS (DAT_BITS),
      .WRITE(1'b0)
  ) u_probe_rd (
      .i_col (dat_col[dat_req.way]),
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
      for (int t = 0; t < TAGS_PER_BANK; t++) assert (unique_rows(tag_spare[t]));
      for (int s = 0; s < SFS_PER_BANK; s++) assert (unique_rows(sf_spare[s]));

      if (dat_fire) begin
        if (dat_row >= PHYS_ADDR_W'(DEPTH)) begin
          // A spare only when its entry is usable for the row and the
          // image has not retired it
          assert (dat_row < PHYS_ADDR_W'(DEPTH + NUM_SPARE_ROWS));
          assert (dat_usable[dat_row[SPARE_W-1:0]]);
          assert (!image_retired[dat_req.way][dat_row[SPARE_W-1:0]]);
        end else begin
          // The main row only when no usable entry holds it
          assert (dat_row == PHYS_ADDR_W'(dat_req.addr));
          assert (dat_usable == '0);
        end

        // The failing I/O, or the unused spare I/O, never reaches read data
        assert (probe_back == probe_data);
        if (!dat_col[dat_req.way].valid) assert (probe_phys[DAT_BITS] == 1'b0);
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
