// Repair image and serial repair chain. The image RAM holds one entry per
// array and is shared by the fuse controller, the analysis, the registers and
// the online engine through a round-robin arbiter, behind the clear sweep and
// the chain's own reads. The online soft repair and fuse programming take the
// image one at a time: the repair's read is granted only while programming is
// idle, and from that grant to the repair's write programming is held off.
// A chain load streams every collar's repair register, derived from its image
// entry, into the chain one bit per cycle and then streams it once more while
// comparing what comes out of the far end. A spare array's segment also
// carries its map, so its map word is fetched just ahead of its entry.
module cnm_repair_dist
  import cnm_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_clear,
    output logic     o_clear_done,
    input  img_req_t i_fuse_img_req,
    output img_rsp_t o_fuse_img_rsp,
    input  img_req_t i_ra_img_req,
    output img_rsp_t o_ra_img_rsp,
    input  img_req_t i_reg_img_req,
    output img_rsp_t o_reg_img_rsp,
    input  img_req_t i_onl_img_req,
    output img_rsp_t o_onl_img_rsp,
    input  logic     i_prog_busy,
    input  logic     i_func_en,
    output logic     o_onl_hold,
    input  logic     i_load,
    output logic     o_load_done,
    output logic     o_load_err,
    output logic     o_chain_shift,
    output logic     o_chain_si,
    input  logic     i_chain_so
);

  localparam int unsigned ADDR_W = $clog2(NUM_IMG_WORDS);
  localparam logic [ADDR_W-1:0] LAST_ID = ADDR_W'(NUM_ALL_ARRAYS - 1);
  localparam logic [ADDR_W-1:0] LAST_WORD = ADDR_W'(NUM_IMG_WORDS - 1);
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_FUSE = 0;
  localparam int unsigned PORT_RA = 1;
  localparam int unsigned PORT_REG = 2;
  localparam int unsigned PORT_ONL = 3;

  // One collar segment plus the pipeline flop that may follow it
  localparam int unsigned SEG_W = SPARE_CHAIN_BITS + 1;
  localparam int unsigned SEG_LEN_W = $clog2(SEG_W + 1);

  img_req_t [NUM_PORTS-1:0] port_req;
  logic [NUM_PORTS-1:0] port_pick;
  logic [NUM_PORTS-1:0] port_gnt;
  logic [1:0] rr_r;

  logic clearing_r;
  logic [ADDR_W-1:0] clear_id_r;
  logic clear_done_r;

  logic running_r;
  logic fetch_pending_r;
  logic fetch_pass_r;
  logic [ADDR_W-1:0] fetch_id_r;
  logic fetch_done_r;
  logic fetch_req;
  logic fetch_last;
  logic fetch_map;
  logic map_fetched_r;
  logic [ADDR_W-1:0] fetch_addr;
  spare_map_t chain_map_r;

  logic nxt_valid_r;
  logic [SEG_W-1:0] nxt_bits_r;
  logic [SEG_LEN_W-1:0] nxt_len_r;
  logic nxt_pass_r;
  logic nxt_last_r;

  logic streaming_r;
  logic [SEG_W-1:0] cur_bits_r;
  logic [SEG_LEN_W-1:0] cur_len_r;
  logic cur_pass_r;
  logic cur_last_r;
  logic cur_final_bit;

  logic shift_r;
  logic si_r;
  logic check_r;
  logic end_r;
  logic so_q;
  logic si_q;
  logic check_q;
  logic end_q;
  logic load_done_r;
  logic load_err_r;

  logic s1_valid_r;
  logic s1_write_r;
  logic [ADDR_W-1:0] s1_id_r;
  logic [IMG_W-1:0] s1_wdata_r;
  logic [NUM_PORTS-1:0] s1_port_r;
  logic s1_chain_r;
  logic [NUM_PORTS-1:0] s2_port_r;
  logic s2_chain_r;
  logic [ADDR_W-1:0] s2_id_r;
  logic [ADDR_W-1:0] s1_fetch_id_r;
  logic s1_fetch_pass_r;
  logic s1_fetch_last_r;
  logic s1_fetch_map_r;
  logic s2_fetch_pass_r;
  logic s2_fetch_last_r;
  logic s2_fetch_map_r;

  logic [IMG_W-1:0] ram_rdata;

  // Arbitration
  assign port_req  = {i_onl_img_req, i_reg_img_req, i_ra_img_req, i_fuse_img_req};
  assign fetch_req = running_r && !fetch_done_r && !fetch_pending_r && !nxt_valid_r && !clearing_r;

  always_comb begin
    logic [NUM_PORTS-1:0] valid;
    for (int port = 0; port < NUM_PORTS; port++) begin
      valid[port] = port_req[port].valid;
    end
    valid[PORT_ONL] = port_req[PORT_ONL].valid && (port_req[PORT_ONL].write || !i_prog_busy);
    // Rotating priority from port rr_r on
    port_pick = '0;
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      int unsigned port;
      port = (int'(rr_r) + offset) % NUM_PORTS;
      if (valid[port]) begin
        port_pick = NUM_PORTS'(1) << port;
      end
    end
  end

  assign port_gnt = (!i_rst_n || clearing_r || fetch_req) ? '0 : port_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (port_gnt[PORT_FUSE]) begin
      rr_r <= 2'd1;
    end else if (port_gnt[PORT_RA]) begin
      rr_r <= 2'd2;
    end else if (port_gnt[PORT_REG]) begin
      rr_r <= 2'd3;
    end else if (port_gnt[PORT_ONL]) begin
      rr_r <= 2'd0;
    end
  end

  // Soft repair hold. An offline operation ends a repair before its write.
  logic onl_read_gnt;
  logic onl_hold_r;

  assign onl_read_gnt = port_gnt[PORT_ONL] && !port_req[PORT_ONL].write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_func_en) begin
      onl_hold_r <= 1'b0;
    end else if (onl_read_gnt) begin
      onl_hold_r <= 1'b1;
    end else if (port_gnt[PORT_ONL]) begin
      onl_hold_r <= 1'b0;
    end
  end

  assign o_onl_hold = onl_hold_r || onl_read_gnt;

  // Access register ahead of the macro
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_write_r <= 1'b0;
      s1_port_r  <= '0;
      s1_chain_r <= 1'b0;
    end else begin
      s1_valid_r <= clearing_r || fetch_req || (|port_gnt);
      s1_write_r <= clearing_r || (|(port_gnt & {port_req[PORT_ONL].write,
                                                  port_req[PORT_REG].write,
                                                  port_req[PORT_RA].write,
                                                  port_req[PORT_FUSE].write}));
      s1_chain_r <= fetch_req;
      for (int port = 0; port < NUM_PORTS; port++) begin
        s1_port_r[port] <= port_gnt[port] && !port_req[port].write;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (clearing_r) begin
      s1_id_r <= clear_id_r;
      s1_wdata_r <= '0;
    end else if (fetch_req) begin
      s1_id_r <= fetch_addr;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_gnt[port]) begin
          s1_id_r <= ADDR_W'(port_req[port].id);
          s1_wdata_r <= port_req[port].wdata;
        end
      end
    end
    s1_fetch_id_r   <= fetch_id_r;
    s1_fetch_pass_r <= fetch_pass_r;
    s1_fetch_last_r <= fetch_last;
    s1_fetch_map_r  <= fetch_map;
  end

  cnm_ram_sp #(
      .DEPTH(NUM_IMG_WORDS),
      .WIDTH(IMG_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (s1_valid_r),
      .i_we   (s1_write_r),
      .i_addr (s1_id_r),
      .i_wdata(s1_wdata_r),
      .o_rdata(ram_rdata)
  );

  // Read return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_port_r  <= '0;
      s2_chain_r <= 1'b0;
    end else begin
      s2_port_r  <= s1_port_r;
      s2_chain_r <= s1_chain_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_id_r <= s1_fetch_id_r;
    s2_fetch_pass_r <= s1_fetch_pass_r;
    s2_fetch_last_r <= s1_fetch_last_r;
    s2_fetch_map_r <= s1_fetch_map_r;
  end

  always_comb begin
    o_fuse_img_rsp.gnt = port_gnt[PORT_FUSE];
    o_fuse_img_rsp.rvalid = s2_port_r[PORT_FUSE];
    o_fuse_img_rsp.rdata = ram_rdata;
    o_ra_img_rsp.gnt = port_gnt[PORT_RA];
    o_ra_img_rsp.rvalid = s2_port_r[PORT_RA];
    o_ra_img_rsp.rdata = ram_rdata;
    o_reg_img_rsp.gnt = port_gnt[PORT_REG];
    o_reg_img_rsp.rvalid = s2_port_r[PORT_REG];
    o_reg_img_rsp.rdata = ram_rdata;
    o_onl_img_rsp.gnt = port_gnt[PORT_ONL];
    o_onl_img_rsp.rvalid = s2_port_r[PORT_ONL];
    o_onl_img_rsp.rdata = ram_rdata;
  end

  // Clear sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b0;
      clear_id_r   <= '0;
      clear_done_r <= 1'b0;
    end else begin
      clear_done_r <= 1'b0;
      if (clearing_r) begin
        clear_id_r <= clear_id_r + 1'b1;
        if (clear_id_r == LAST_WORD) begin
          clearing_r   <= 1'b0;
          clear_done_r <= 1'b1;
        end
      end else if (i_clear) begin
        clearing_r <= 1'b1;
        clear_id_r <= '0;
      end
    end
  end

  assign o_clear_done = clear_done_r;

  // Chain segments from image entries. The fused and candidate bits stay in
  // the image and never reach a collar.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SEG_W-1:0] segment_bits(
      input img_entry_t entry, input logic [ADDR_W-1:0] id, input spare_map_t map);
    repair_reg_t register;
    logic [SEG_W-1:0] bits;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      register.spare[i].valid = entry.spare[i].valid && !entry.retired[i];
      register.spare[i].retired = entry.retired[i];
      register.spare[i].row = entry.spare[i].row;
    end
    register.col.valid = entry.col.valid && !entry.spio_retired;
    register.col.idx = entry.col.idx;
    bits = '0;
    if (array_type(ARRAY_ID_W'(id)) == ARR_DAT) begin
      bits[DAT_CHAIN_BITS-1:0] = register;
    end else if (array_type(ARRAY_ID_W'(id)) == ARR_SPARE) begin
      bits[SPARE_CHAIN_BITS-1:0] = {map, register};
    end else begin
      bits[BIT_IDX_W:0] = register.col;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        bits[BIT_IDX_W+1+i*(SET_W+2)+:SET_W+2] = {
          register.spare[i].valid, register.spare[i].retired, register.spare[i].row[SET_W-1:0]
        };
      end
    end
    return bits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The flop after a segment sits between the segment's lowest id and the
  // next lower id, so the stream carries one filler bit there
  function automatic logic [SEG_LEN_W-1:0] segment_len(input logic [ADDR_W-1:0] id);
    int unsigned bits;
    logic seg_first;
    case (array_type(
        ARRAY_ID_W'(id)
    ))
      ARR_DAT: begin
        bits = DAT_CHAIN_BITS;
        seg_first = (id[$clog2(NUM_WAYS)-1:0] == '0) && (id != '0);
      end
      ARR_TAG: begin
        bits = NARROW_CHAIN_BITS;
        seg_first = (id[$clog2(TAGS_PER_BANK)-1:0] == '0);
      end
      ARR_SPARE: begin
        bits = SPARE_CHAIN_BITS;
        seg_first = 1'b1;
      end
      default: begin
        bits = NARROW_CHAIN_BITS;
        seg_first = (id[$clog2(SFS_PER_BANK)-1:0] == '0);
      end
    endcase
    return SEG_LEN_W'(bits + (seg_first ? 1 : 0));
  endfunction

  // Fetch order: ids 179 down to 0, twice, with the map word of a spare
  // array read just before its entry. A segment is fetched only once the
  // previous one has left the prefetch register, and its reads return within
  // seven cycles, far inside the 44 shifts of the shortest segment.
  assign fetch_map = (array_type(ARRAY_ID_W'(fetch_id_r)) == ARR_SPARE) && !map_fetched_r;
  assign fetch_addr = fetch_map ? ADDR_W'(IMG_MAP_BASE) + (fetch_id_r - ADDR_W'(SPARE_ID_BASE))
                                : fetch_id_r;
  assign fetch_last = fetch_pass_r && (fetch_id_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      fetch_pending_r <= 1'b0;
      fetch_pass_r <= 1'b0;
      fetch_id_r <= '0;
      fetch_done_r <= 1'b0;
    end else begin
      if (i_load && !running_r) begin
        running_r <= 1'b1;
        fetch_pass_r <= 1'b0;
        fetch_id_r <= LAST_ID;
        fetch_done_r <= 1'b0;
      end else if (streaming_r && cur_final_bit && cur_last_r) begin
        running_r <= 1'b0;
      end

      if (fetch_req && fetch_map) begin
        fetch_pending_r <= 1'b1;
      end else if (fetch_req) begin
        fetch_pending_r <= 1'b1;
        if (fetch_id_r == '0) begin
          fetch_id_r   <= LAST_ID;
          fetch_pass_r <= 1'b1;
          fetch_done_r <= fetch_pass_r;
        end else begin
          fetch_id_r <= fetch_id_r - 1'b1;
        end
      end else if (s2_chain_r) begin
        fetch_pending_r <= 1'b0;
      end
    end
  end

  // Map of the spare segment being fetched, valid only while not bad
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_fetched_r <= 1'b0;
    end else if (fetch_req) begin
      map_fetched_r <= fetch_map;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The fused and candidate flags stay in the image
  img_map_t map_word;
  // verilator lint_on UNUSEDSIGNAL

  assign map_word = img_map_t'(ram_rdata);

  always_ff @(posedge i_clk) begin
    if (s2_chain_r && s2_fetch_map_r) begin
      chain_map_r <= '{
          valid: map_word.map.valid && !map_word.bad,
          bank: map_word.map.bank,
          way: map_word.map.way
      };
    end
  end

  // Prefetched segment and the segment being shifted
  assign cur_final_bit = (cur_len_r == SEG_LEN_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nxt_valid_r <= 1'b0;
      streaming_r <= 1'b0;
      cur_len_r   <= '0;
      cur_pass_r  <= 1'b0;
      cur_last_r  <= 1'b0;
    end else begin
      if (s2_chain_r && !s2_fetch_map_r) begin
        nxt_valid_r <= 1'b1;
      end else if ((streaming_r && cur_final_bit) || (running_r && !streaming_r)) begin
        nxt_valid_r <= 1'b0;
      end

      if (streaming_r) begin
        if (!cur_final_bit) begin
          cur_len_r <= cur_len_r - 1'b1;
        end else if (cur_last_r) begin
          streaming_r <= 1'b0;
        end else begin
          cur_len_r  <= nxt_len_r;
          cur_pass_r <= nxt_pass_r;
          cur_last_r <= nxt_last_r;
        end
      end else if (running_r && nxt_valid_r) begin
        streaming_r <= 1'b1;
        cur_len_r   <= nxt_len_r;
        cur_pass_r  <= nxt_pass_r;
        cur_last_r  <= nxt_last_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_chain_r && !s2_fetch_map_r) begin
      nxt_bits_r <= segment_bits(img_entry_t'(ram_rdata), s2_id_r, chain_map_r);
      nxt_len_r  <= segment_len(s2_id_r);
      nxt_pass_r <= s2_fetch_pass_r;
      nxt_last_r <= s2_fetch_last_r;
    end
    if (streaming_r && !cur_final_bit) begin
      cur_bits_r <= cur_bits_r >> 1;
    end else if (streaming_r || (running_r && nxt_valid_r)) begin
      cur_bits_r <= nxt_bits_r;
    end
  end

  // Chain outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= 1'b0;
      si_r <= 1'b0;
      check_r <= 1'b0;
      end_r <= 1'b0;
    end else begin
      shift_r <= streaming_r;
      si_r <= streaming_r && cur_bits_r[0];
      check_r <= streaming_r && cur_pass_r;
      end_r <= streaming_r && cur_final_bit && cur_last_r;
    end
  end

  assign o_chain_shift = shift_r;
  assign o_chain_si = si_r;

  // Check pass: the far end must return the stream it was loaded with. The
  // returning bit is registered first because it comes from the last collar.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      so_q <= 1'b0;
      si_q <= 1'b0;
      check_q <= 1'b0;
      end_q <= 1'b0;
      load_done_r <= 1'b0;
      load_err_r <= 1'b0;
    end else begin
      so_q <= i_chain_so;
      si_q <= si_r;
      check_q <= shift_r && check_r;
      end_q <= end_r;
      load_done_r <= end_q;
      if (i_load && !running_r) begin
        load_err_r <= 1'b0;
      end else if (check_q && (so_q != si_q)) begin
        load_err_r <= 1'b1;
      end
    end
  end

  assign o_load_done = load_done_r;
  assign o_load_err  = load_err_r;

`ifndef SYNTHESIS
  // Arbiter
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_gnt));

  a_no_grant_during_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> (port_gnt == '0));

  logic [NUM_PORTS-1:0] rsp_gnt;
  logic [NUM_PORTS-1:0] rsp_rvalid;

  assign rsp_gnt = {o_onl_img_rsp.gnt, o_reg_img_rsp.gnt, o_ra_img_rsp.gnt, o_fuse_img_rsp.gnt};
  assign rsp_rvalid = {
    o_onl_img_rsp.rvalid, o_reg_img_rsp.rvalid, o_ra_img_rsp.rvalid, o_fuse_img_rsp.rvalid
  };

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    a_gnt_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_gnt[port] |-> port_req[port].valid);

    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_req[port].valid && !rsp_gnt[port] |=> port_req[port].valid && $stable(
        port_req[port]
    ));

    a_id_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_req[port].valid |-> (int'(port_req[port].id) < NUM_IMG_WORDS));

    a_read_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_gnt[port] && !port_req[port].write |-> ##IMG_RD_LATENCY rsp_rvalid[port]);

    a_rvalid_after_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_rvalid[port] |-> $past(
        rsp_gnt[port] && !port_req[port].write, IMG_RD_LATENCY
    ));
  end

  // One image writer at a time
  a_onl_read_fuse_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) onl_read_gnt |-> !i_prog_busy);

  // Commands
  a_no_clear_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !clearing_r && !running_r);

  a_no_load_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !clearing_r && !running_r);

  a_clear_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear_done |=> !o_clear_done);

  a_load_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_done |=> !o_load_done);

  // The next segment is always ready before the current one runs out
  a_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    streaming_r && cur_final_bit && !cur_last_r |-> nxt_valid_r);

  a_one_fetch_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_chain_r && !s2_fetch_map_r |-> !nxt_valid_r || (streaming_r && cur_final_bit));

  // A spare segment always carries the map word read just before its entry
  logic s2_spare;

  assign s2_spare = array_type(ARRAY_ID_W'(s2_id_r)) == ARR_SPARE;

  a_map_before_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_chain_r && s2_fetch_map_r |-> ##[1:8] s2_chain_r && !s2_fetch_map_r && s2_spare);

  // Exactly two chain lengths of shifts per load
  int unsigned shift_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_load && !running_r)) begin
      shift_count <= 0;
    end else if (shift_r) begin
      shift_count <= shift_count + 1;
    end
  end

  a_shift_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_done |-> (shift_count == 2 * CHAIN_LEN));
`endif

endmodule
