// Fuse controller. A load reads all 128 eFuse words in slot order, checks
// each record's seal and CRC and applies the good ones to the repair image
// by read-modify-write, while the next word is already being read. A
// program command walks the image in word order, the 180 array entries and
// then the four spare-array map words, and appends one record per fuse
// candidate: data and CRC bits one at a time, read back, then the seal bit,
// read back, and only then is the image word marked as fused. Programming
// starts only while no online soft repair holds the image.
module cnm_fuse_ctrl
  import cnm_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    output efuse_req_t       o_efuse,
    input  efuse_rsp_t       i_efuse,
    input  logic             i_load,
    output logic             o_load_done,
    input  logic             i_prog,
    output logic             o_prog_busy,
    output logic             o_prog_done,
    output logic             o_prog_err,
    output logic             o_full,
    output logic       [7:0] o_used,
    output logic       [7:0] o_bad,
    output img_req_t         o_img_req,
    input  img_rsp_t         i_img_rsp,
    input  logic             i_img_hold
);

  localparam int unsigned ID_W = ARRAY_ID_W;
  localparam logic [ID_W-1:0] LAST_ID = ID_W'(NUM_IMG_WORDS - 1);
  localparam logic [ID_W-1:0] MAP_BASE = ID_W'(IMG_MAP_BASE);
  localparam int unsigned PAIR_LSB = WAY_W + 1;  // pair of a data array id
  localparam logic [ROW_W-1:0] MAP_BAD_ADDR = ROW_W'(1) << (ROW_W - 1);
  localparam int unsigned POS_W = FUSE_ADDR_W + 1;  // 0 to 128
  localparam logic [POS_W-1:0] NUM_SLOTS = POS_W'(NUM_FUSE_RECORDS);
  localparam int unsigned SEAL_BIT = 31;
  localparam int unsigned CRC_FIRST_BIT = 30;
  localparam int unsigned CRC_LAST_BIT = 8;
  localparam int unsigned CRC_W = 8;
  localparam int unsigned NUM_ELEMS = NUM_SPARE_ROWS + 2;
  localparam int unsigned ELEM_SPIO = NUM_SPARE_ROWS;
  localparam int unsigned ELEM_COL = NUM_SPARE_ROWS + 1;
  localparam int unsigned ELEM_W = $clog2(NUM_ELEMS);

  // The package gives the CRC polynomial in the usual CRC notation, with x^8
  // implied and bit k for x^k. The MISR takes bit k-1 for x^k, so the x^8
  // term is added and the constant term dropped.
  localparam logic [CRC_W-1:0] CRC_POLY = FUSE_CRC_POLY;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD_NEXT,
    ST_LOAD_CRC,
    ST_LOAD_CHECK,
    ST_APPLY_RD,
    ST_APPLY_WAIT,
    ST_APPLY_WR,
    ST_SCAN_RD,
    ST_SCAN_WAIT,
    ST_SCAN_PICK,
    ST_PROG_CRC,
    ST_PROG_SLOT,
    ST_PROG_BIT,
    ST_VERIFY,
    ST_SEAL,
    ST_SEAL_VERIFY,
    ST_UPD_RD,
    ST_UPD_WAIT,
    ST_UPD_WR,
    ST_PROG_FAIL
  } state_e;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_REQ,
    ACC_WAIT
  } acc_state_e;

  state_e state_r;
  state_e state_nxt;

  // eFuse access
  acc_state_e acc_state_r;
  efuse_req_t efuse_r;
  logic acc_want;
  logic acc_prog;
  logic [FUSE_ADDR_W-1:0] acc_addr;
  logic [FUSE_BIT_W-1:0] acc_bit;
  logic acc_start;
  logic acc_done;

  // Slot reader of the load
  logic loading_r;
  logic [POS_W-1:0] rd_slot_r;
  logic buf_valid_r;
  logic [31:0] buf_word_r;
  logic [FUSE_ADDR_W-1:0] buf_slot_r;
  logic rd_want;
  logic buf_take;

  // Record under work
  fuse_rec_t rec_r;
  logic [FUSE_ADDR_W-1:0] rec_slot_r;
  logic [4:0] crc_bit_r;
  logic crc_start;
  logic crc_run;
  logic [CRC_W-1:0] crc_state;
  logic crc_good;
  logic rec_good;

  // Programming
  logic prog_pending_r;
  logic prog_start;
  logic prog_active;
  logic loaded_r;
  logic [ID_W-1:0] scan_id_r;
  img_entry_t entry_r;
  logic [NUM_ELEMS-1:0] skip_r;
  logic [NUM_ELEMS-1:0] cand;
  logic [NUM_ELEMS-1:0] map_cand;
  logic scan_map;
  /* verilator lint_off UNUSEDSIGNAL */
  img_map_t map_entry;  // the scanned word as a map word, of which fused is not looked at
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ELEM_W-1:0] elem_r;
  logic [ELEM_W-1:0] elem_pick;
  fuse_rec_t cand_rec;
  logic retry_r;
  logic [SEAL_BIT-1:0] remaining_r;
  logic [FUSE_BIT_W-1:0] next_bit;

  logic [POS_W-1:0] used_r;
  logic [7:0] bad_r;
  logic load_done_r;
  logic prog_done_r;
  logic prog_err_r;
  logic full_r;

  img_req_t img_req;

  // Record kinds and ids. An array-map record names a data array of its
  // spare's pair with address 0, or id 0 with address 256 to mark the spare
  // bad. The other kinds name any of the 180 arrays.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic record_fits(input fuse_rec_t rec);
    if (rec.kind != FREC_MAP) begin
      return int'(rec.id) < NUM_ALL_ARRAYS;
    end
    if (rec.addr == MAP_BAD_ADDR) begin
      return rec.id == '0;
    end
    return (rec.addr == '0) && (int'(rec.id) < NUM_DAT_ARRAYS) &&
           (rec.id[PAIR_LSB+:PAIR_W] == rec.spare[PAIR_W-1:0]);
  endfunction

  // Image word a record applies to
  function automatic logic [ID_W-1:0] record_word(input fuse_rec_t rec);
    if (rec.kind == FREC_MAP) begin
      return MAP_BASE + ID_W'(rec.spare);
    end
    return rec.id;
  endfunction

  // A map record sets the whole map word, so a later one for the same spare
  // wins whatever came before
  function automatic img_map_t map_word(input fuse_rec_t rec);
    img_map_t word;
    word = '0;
    word.fused = 1'b1;
    if (rec.addr == MAP_BAD_ADDR) begin
      word.bad = 1'b1;
    end else begin
      word.map.valid = 1'b1;
      word.map.bank  = rec.id[WAY_W];
      word.map.way   = rec.id[WAY_W-1:0];
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Image updates. The record's id, seal and CRC were checked before. Tag
  // and snoop-filter arrays keep only the low SET_W bits of a row.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic img_entry_t apply_record(input img_entry_t entry, input fuse_rec_t rec);
    img_entry_t result;
    logic [ROW_W-1:0] row;
    result = entry;
    row = rec.addr;
    if (array_type(rec.id) inside {ARR_TAG, ARR_SF}) begin
      row[ROW_W-1:SET_W] = '0;
    end
    case (rec.kind)
      FREC_ROW: begin
        for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
          if (i != int'(rec.spare) && entry.spare[i].valid && (entry.spare[i].row == row)) begin
            result.spare[i] = '0;
          end
        end
        // A spare row retired except in one column takes a row only under
        // that column fused, so its map ends the retire
        if (entry.retired[rec.spare] && !entry.spare[rec.spare].valid &&
            entry.spare[rec.spare].row[RETIRE_COL_BIT]) begin
          result.retired[rec.spare] = 1'b0;
        end
        result.spare[rec.spare].valid = 1'b1;
        result.spare[rec.spare].row   = row;
        result.spare[rec.spare].fused = 1'b1;
        result.spare[rec.spare].cand  = 1'b0;
      end
      FREC_COL: begin
        result.col.valid = 1'b1;
        result.col.idx   = rec.addr[BIT_IDX_W-1:0];
        result.col.fused = 1'b1;
        result.col.cand  = 1'b0;
      end
      FREC_RETIRE: begin
        if (rec.addr[ROW_W-1]) begin
          result.spio_retired = 1'b1;
          result.col = '0;
        end else begin
          result.retired[rec.spare] = 1'b1;
          result.spare[rec.spare]   = '0;
          if (rec.addr[RETIRE_COL_BIT]) begin
            result.spare[rec.spare].row = ROW_W'(rec.addr[RETIRE_COL_BIT:0]);
          end
        end
      end
      default: result = img_entry_t'(IMG_W'(map_word(rec)));
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic img_entry_t mark_fused(input img_entry_t entry, input logic [ELEM_W-1:0] elem,
                                            input logic map);
    img_entry_t result;
    img_map_t word;
    logic [SPARE_W-1:0] spare;
    result = entry;
    word   = img_map_t'(entry);
    spare  = elem[SPARE_W-1:0];
    if (map) begin
      word.fused = 1'b1;
      word.cand = 1'b0;
      result = img_entry_t'(word);
    end else if (int'(elem) >= ELEM_SPIO) begin
      result.col.fused = 1'b1;
      result.col.cand  = 1'b0;
    end else begin
      result.spare[spare].fused = 1'b1;
      result.spare[spare].cand  = 1'b0;
    end
    return result;
  endfunction

  // Candidates of the scanned entry: a row map or retire for each spare, then
  // the spare I/O retire or the column map. The row maps and the column map
  // go first. A row map alone moves its row off an older spare, so a reset,
  // a full eFuse or a failed read-back between the two records never leaves
  // a retire without the map that replaced it. For the same reason retires
  // wait for the next command once a map of the array has failed twice.
  always_comb begin
    logic [SPARE_W-1:0] spare;
    logic map_failed;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      cand[i] = entry_r.spare[i].cand &&
                (entry_r.retired[i] || (entry_r.spare[i].valid && !entry_r.spare[i].fused));
      map_cand[i] = !entry_r.retired[i];
    end
    cand[ELEM_SPIO] = entry_r.spio_retired && entry_r.col.cand;
    cand[ELEM_COL] = entry_r.col.valid && entry_r.col.cand && !entry_r.col.fused &&
                     !entry_r.spio_retired;
    map_cand[ELEM_SPIO] = 1'b0;
    map_cand[ELEM_COL] = 1'b1;
    map_failed = (skip_r & map_cand) != '0;
    cand = cand & ~skip_r & (map_failed ? map_cand : '1);
    map_cand = map_cand & cand;

    elem_pick = '0;
    for (int i = NUM_ELEMS - 1; i >= 0; i--) begin
      if (map_cand != '0 ? map_cand[i] : cand[i]) begin
        elem_pick = ELEM_W'(i);
      end
    end

    spare = elem_pick[SPARE_W-1:0];
    cand_rec = '0;
    cand_rec.id = scan_id_r;
    if (int'(elem_pick) == ELEM_COL) begin
      cand_rec.kind = FREC_COL;
      cand_rec.addr = ROW_W'(entry_r.col.idx);
    end else if (int'(elem_pick) == ELEM_SPIO) begin
      cand_rec.kind = FREC_RETIRE;
      cand_rec.addr = ROW_W'(1) << (ROW_W - 1);
    end else if (entry_r.retired[spare]) begin
      cand_rec.kind  = FREC_RETIRE;
      cand_rec.spare = spare;
      if (!entry_r.spare[spare].valid && entry_r.spare[spare].row[RETIRE_COL_BIT]) begin
        cand_rec.addr = ROW_W'(entry_r.spare[spare].row[RETIRE_COL_BIT:0]);
      end
    end else begin
      cand_rec.kind  = FREC_ROW;
      cand_rec.spare = spare;
      cand_rec.addr  = entry_r.spare[spare].row;
    end

    // A map word has one candidate: its map, or the bad mark when bad is set
    if (scan_map) begin
      cand = '0;
      cand[0] = map_entry.cand && (map_entry.bad || map_entry.map.valid) && !skip_r[0];
      elem_pick = '0;
      cand_rec = '0;
      cand_rec.kind = FREC_MAP;
      cand_rec.spare = SPARE_W'(scan_id_r[PAIR_W-1:0]);
      if (map_entry.bad) begin
        cand_rec.addr = MAP_BAD_ADDR;
      end else begin
        cand_rec.id = {1'b0, scan_id_r[PAIR_W-1:0], map_entry.map.bank, map_entry.map.way};
      end
    end
  end

  assign scan_map  = (scan_id_r >= MAP_BASE);
  assign map_entry = img_map_t'(entry_r);

  // Lowest bit still to program
  always_comb begin
    next_bit = '0;
    for (int i = SEAL_BIT - 1; i >= 0; i--) begin
      if (remaining_r[i]) begin
        next_bit = FUSE_BIT_W'(i);
      end
    end
  end

  // CRC unit, fed one record bit per cycle from bit 30 down to bit 8
  cnm_misr #(
      .WIDTH(CRC_W),
      .POLY (CRC_POLY),
      .SEED (FUSE_CRC_INIT)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (crc_start),
      .i_seed (FUSE_CRC_INIT),
      .i_en   (crc_run),
      .i_data ({{(CRC_W - 1) {1'b0}}, rec_r[crc_bit_r]}),
      .o_state(crc_state)
  );

  assign crc_run  = (state_r == ST_LOAD_CRC) || (state_r == ST_PROG_CRC);
  assign crc_good = (crc_state == rec_r.crc);
  assign rec_good = rec_r.seal && crc_good && record_fits(rec_r);

  always_ff @(posedge i_clk) begin
    if (crc_start) begin
      crc_bit_r <= 5'(CRC_FIRST_BIT);
    end else if (crc_run) begin
      crc_bit_r <= crc_bit_r - 1'b1;
    end
  end

  // eFuse requester: the reader during a load, the main sequence otherwise.
  // A read carries bit 0, because remaining_r has no reset and its encode
  // would put an unknown bit select on the interface.
  always_comb begin
    acc_want = 1'b0;
    acc_prog = 1'b0;
    acc_addr = rec_slot_r;
    acc_bit  = '0;
    if (loading_r) begin
      acc_want = rd_want;
      acc_addr = rd_slot_r[FUSE_ADDR_W-1:0];
    end else begin
      case (state_r)
        ST_PROG_BIT: begin
          acc_want = (remaining_r != '0);
          acc_prog = 1'b1;
          acc_bit  = next_bit;
        end
        ST_SEAL: begin
          acc_want = 1'b1;
          acc_prog = 1'b1;
          acc_bit  = FUSE_BIT_W'(SEAL_BIT);
        end
        ST_VERIFY, ST_SEAL_VERIFY: acc_want = 1'b1;
        default: ;
      endcase
    end
  end

  assign acc_start = acc_want && (acc_state_r == ACC_IDLE) && !i_efuse.busy;
  assign acc_done  = (acc_state_r == ACC_WAIT) && !i_efuse.busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_state_r <= ACC_IDLE;
      efuse_r <= '0;
    end else begin
      efuse_r.req <= 1'b0;
      case (acc_state_r)
        ACC_IDLE: begin
          if (acc_start) begin
            acc_state_r <= ACC_REQ;
            efuse_r.req <= 1'b1;
            efuse_r.prog <= acc_prog;
            efuse_r.addr <= acc_addr;
            efuse_r.bit_sel <= acc_bit;
          end
        end
        ACC_REQ: acc_state_r <= ACC_WAIT;
        default: begin
          if (!i_efuse.busy) begin
            acc_state_r <= ACC_IDLE;
          end
        end
      endcase
    end
  end

  assign o_efuse  = efuse_r;

  // Slot reader
  assign rd_want  = (rd_slot_r != NUM_SLOTS) && (!buf_valid_r || buf_take);
  assign buf_take = (state_r == ST_LOAD_NEXT) && buf_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r   <= 1'b0;
      rd_slot_r   <= '0;
      buf_valid_r <= 1'b0;
    end else begin
      if (state_r == ST_IDLE && i_load) begin
        loading_r   <= 1'b1;
        rd_slot_r   <= '0;
        buf_valid_r <= 1'b0;
      end else if (loading_r) begin
        if (acc_done) begin
          rd_slot_r   <= rd_slot_r + 1'b1;
          buf_valid_r <= 1'b1;
        end else if (buf_take) begin
          buf_valid_r <= 1'b0;
        end
        if (state_nxt == ST_IDLE) begin
          loading_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (loading_r && acc_done) begin
      buf_word_r <= i_efuse.rdata;
      buf_slot_r <= rd_slot_r[FUSE_ADDR_W-1:0];
    end
  end

  // Main sequence
  always_comb begin
    state_nxt = state_r;
    crc_start = 1'b0;
    img_req = '0;
    img_req.id = (state_r inside {ST_APPLY_RD, ST_APPLY_WR}) ? record_word(rec_r) : scan_id_r;
    img_req.wdata = entry_r;
    case (state_r)
      ST_IDLE: begin
        if (i_load) begin
          state_nxt = ST_LOAD_NEXT;
        end else if ((i_prog || prog_pending_r) && loaded_r && !i_img_hold) begin
          state_nxt = ST_SCAN_RD;
        end
      end

      // Load
      ST_LOAD_NEXT: begin
        if (buf_valid_r) begin
          if (buf_word_r != '0) begin
            crc_start = 1'b1;
            state_nxt = ST_LOAD_CRC;
          end
        end else if (rd_slot_r == NUM_SLOTS && acc_state_r == ACC_IDLE) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_LOAD_CRC: begin
        if (crc_bit_r == 5'(CRC_LAST_BIT)) begin
          state_nxt = ST_LOAD_CHECK;
        end
      end
      ST_LOAD_CHECK: state_nxt = rec_good ? ST_APPLY_RD : ST_LOAD_NEXT;
      ST_APPLY_RD: begin
        img_req.valid = 1'b1;
        if (i_img_rsp.gnt) begin
          state_nxt = ST_APPLY_WAIT;
        end
      end
      ST_APPLY_WAIT: begin
        if (i_img_rsp.rvalid) begin
          state_nxt = ST_APPLY_WR;
        end
      end
      ST_APPLY_WR: begin
        img_req.valid = 1'b1;
        img_req.write = 1'b1;
        if (i_img_rsp.gnt) begin
          state_nxt = ST_LOAD_NEXT;
        end
      end

      // Candidate scan
      ST_SCAN_RD: begin
        img_req.valid = 1'b1;
        if (i_img_rsp.gnt) begin
          state_nxt = ST_SCAN_WAIT;
        end
      end
      ST_SCAN_WAIT: begin
        if (i_img_rsp.rvalid) begin
          state_nxt = ST_SCAN_PICK;
        end
      end
      ST_SCAN_PICK: begin
        if (cand != '0) begin
          crc_start = 1'b1;
          state_nxt = ST_PROG_CRC;
        end else if (scan_id_r == LAST_ID) begin
          state_nxt = ST_IDLE;
        end else begin
          state_nxt = ST_SCAN_RD;
        end
      end

      // Record programming
      ST_PROG_CRC: begin
        if (crc_bit_r == 5'(CRC_LAST_BIT)) begin
          state_nxt = ST_PROG_SLOT;
        end
      end
      ST_PROG_SLOT: state_nxt = (used_r == NUM_SLOTS) ? ST_IDLE : ST_PROG_BIT;
      ST_PROG_BIT: begin
        if (remaining_r == '0) begin
          state_nxt = ST_VERIFY;
        end
      end
      ST_VERIFY: begin
        if (acc_done) begin
          state_nxt = (i_efuse.rdata[SEAL_BIT-1:0] == rec_r[SEAL_BIT-1:0]) ? ST_SEAL : ST_PROG_FAIL;
        end
      end
      ST_SEAL: begin
        if (acc_done) begin
          state_nxt = ST_SEAL_VERIFY;
        end
      end
      ST_SEAL_VERIFY: begin
        if (acc_done) begin
          state_nxt = (i_efuse.rdata == {1'b1, rec_r[SEAL_BIT-1:0]}) ? ST_UPD_RD : ST_PROG_FAIL;
        end
      end
      ST_PROG_FAIL: state_nxt = retry_r ? ST_SCAN_RD : ST_PROG_SLOT;

      // Image update after the seal
      ST_UPD_RD: begin
        img_req.valid = 1'b1;
        if (i_img_rsp.gnt) begin
          state_nxt = ST_UPD_WAIT;
        end
      end
      ST_UPD_WAIT: begin
        if (i_img_rsp.rvalid) begin
          state_nxt = ST_UPD_WR;
        end
      end
      ST_UPD_WR: begin
        img_req.valid = 1'b1;
        img_req.write = 1'b1;
        if (i_img_rsp.gnt) begin
          state_nxt = ST_SCAN_RD;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  assign o_img_req = img_req;
  assign prog_start = (state_r == ST_IDLE) && (state_nxt == ST_SCAN_RD);
  assign prog_active = !(state_r inside {ST_IDLE, ST_LOAD_NEXT, ST_LOAD_CRC, ST_LOAD_CHECK,
                                         ST_APPLY_RD, ST_APPLY_WAIT, ST_APPLY_WR});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Record, entry and scan position
  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_LOAD_NEXT: begin
        if (buf_valid_r) begin
          rec_r <= fuse_rec_t'(buf_word_r);
          rec_slot_r <= buf_slot_r;
        end
      end
      ST_APPLY_WAIT: begin
        if (i_img_rsp.rvalid) begin
          entry_r <= apply_record(img_entry_t'(i_img_rsp.rdata), rec_r);
        end
      end
      ST_SCAN_WAIT: begin
        if (i_img_rsp.rvalid) begin
          entry_r <= img_entry_t'(i_img_rsp.rdata);
        end
      end
      ST_SCAN_PICK: begin
        rec_r  <= cand_rec;
        elem_r <= elem_pick;
      end
      ST_PROG_SLOT: begin
        rec_r.crc   <= crc_state;
        rec_slot_r  <= used_r[FUSE_ADDR_W-1:0];
        remaining_r <= {rec_r[SEAL_BIT-1:CRC_W], crc_state};
      end
      ST_PROG_BIT: begin
        if (acc_done) begin
          remaining_r[efuse_r.bit_sel] <= 1'b0;
        end
      end
      ST_UPD_WAIT: begin
        if (i_img_rsp.rvalid) begin
          entry_r <= mark_fused(img_entry_t'(i_img_rsp.rdata), elem_r, scan_map);
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_id_r <= '0;
      skip_r <= '0;
      retry_r <= 1'b0;
    end else begin
      if (state_r == ST_IDLE) begin
        scan_id_r <= '0;
        skip_r <= '0;
        retry_r <= 1'b0;
      end else if (state_r == ST_SCAN_PICK && cand == '0) begin
        scan_id_r <= scan_id_r + 1'b1;
        skip_r <= '0;
      end else if (state_r == ST_PROG_FAIL) begin
        retry_r <= !retry_r;
        if (retry_r) begin
          skip_r[elem_r] <= 1'b1;
        end
      end else if (state_r == ST_UPD_WR) begin
        retry_r <= 1'b0;
      end
    end
  end

  // Counters, status and command bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      bad_r <= '0;
      loaded_r <= 1'b0;
      prog_pending_r <= 1'b0;
      load_done_r <= 1'b0;
      prog_done_r <= 1'b0;
      prog_err_r <= 1'b0;
      full_r <= 1'b0;
    end else begin
      load_done_r <= 1'b0;
      prog_done_r <= 1'b0;
      prog_err_r <= 1'b0;
      full_r <= 1'b0;

      if (state_r == ST_IDLE && i_load) begin
        used_r <= '0;
        bad_r  <= '0;
      end
      if (buf_take && buf_word_r != '0) begin
        used_r <= POS_W'(buf_slot_r) + 1'b1;
      end
      if (state_r == ST_LOAD_CHECK && !rec_good) begin
        bad_r <= bad_r + 1'b1;
      end
      if (state_r == ST_LOAD_NEXT && state_nxt == ST_IDLE) begin
        load_done_r <= 1'b1;
        loaded_r <= 1'b1;
      end

      if (prog_start) begin
        prog_pending_r <= 1'b0;
      end else if (i_prog && !prog_active) begin
        prog_pending_r <= 1'b1;
      end
      if (state_r == ST_PROG_SLOT && used_r != NUM_SLOTS) begin
        used_r <= used_r + 1'b1;
      end
      if (state_r == ST_PROG_SLOT && used_r == NUM_SLOTS) begin
        full_r <= 1'b1;
      end
      if (state_r == ST_PROG_FAIL) begin
        bad_r <= bad_r + 1'b1;
        prog_err_r <= 1'b1;
      end
      if ((state_r == ST_PROG_SLOT && used_r == NUM_SLOTS) ||
          (state_r == ST_SCAN_PICK && cand == '0 && scan_id_r == LAST_ID)) begin
        prog_done_r <= 1'b1;
      end
    end
  end

  assign o_load_done = load_done_r;
  assign o_prog_done = prog_done_r;
  assign o_prog_err = prog_err_r;
  assign o_full = full_r;
  assign o_used = 8'(used_r);
  assign o_bad = bad_r;
  assign o_prog_busy = prog_pending_r || prog_active;

`ifndef SYNTHESIS
  // eFuse interface
  a_req_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_efuse.req |-> !i_efuse.busy);

  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_efuse.req |-> !$isunknown(o_efuse));

  a_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_efuse.req |=> !o_efuse.req);

  a_busy_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_efuse.req |=> i_efuse.busy);

  // Only one-bits of the record under work, in its own slot, seal last
  a_prog_record_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_efuse.req && o_efuse.prog |->
      (o_efuse.addr == rec_slot_r) && (rec_r[o_efuse.bit_sel] || (int'(o_efuse.bit_sel) == SEAL_BIT)));

  // Every record written is one that a load applies, and map records come
  // from map words only
  a_prog_record_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_PROG_SLOT |-> record_fits(
      rec_r
  ) && ((rec_r.kind == FREC_MAP) == scan_map));

  a_seal_after_verify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_efuse.req && o_efuse.prog && (int'(o_efuse.bit_sel) == SEAL_BIT) |-> $past(
      state_r == ST_SEAL
  ));

  a_no_prog_during_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prog_active |-> !i_img_hold);

  a_no_prog_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loading_r |-> !(o_efuse.req && o_efuse.prog));

  // Image port
  a_img_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_img_req.valid && !i_img_rsp.gnt |=> o_img_req.valid && $stable(
      o_img_req
  ));

  a_img_gnt_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_img_rsp.gnt |-> o_img_req.valid);

  a_img_rvalid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_img_rsp.rvalid |-> state_r inside {ST_APPLY_WAIT, ST_SCAN_WAIT, ST_UPD_WAIT});

  // Commands and counters
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (state_r == ST_IDLE));

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_r <= NUM_SLOTS) && (bad_r <= 8'(NUM_FUSE_RECORDS)));

  a_load_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_done |=> !o_load_done);

  a_prog_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prog_done |=> !o_prog_done);

  a_buffer_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loading_r && acc_done |-> !buf_valid_r);
`endif

endmodule
