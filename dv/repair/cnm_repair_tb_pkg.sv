// Reference functions for the repair testbenches, written from the record and chain formats
package cnm_repair_tb_pkg;
  import cnm_pkg::*;

  localparam int unsigned CRC_BITS = 8;

  // Record CRC as the register sequence s(t+1) = s(t) ^ s(t-1) ^ s(t-7) ^ d(t),
  // which is what x^8 + x^2 + x + 1 with feedback into stage 1 produces.
  // Stage k holds s(t-k+1), and the seed puts 1 in every stage.
  function automatic logic [7:0] sw_crc(input logic [31:0] word);
    bit history[$];
    logic [7:0] crc;
    for (int k = 0; k < CRC_BITS; k++) begin
      history.push_back(FUSE_CRC_INIT[CRC_BITS-1-k]);
    end
    // history[0] is the oldest value, history[$] the newest (stage 1)
    for (int b = 30; b >= 8; b--) begin
      int unsigned n;
      bit next;
      n = history.size();
      next = history[n-1] ^ history[n-2] ^ history[n-8] ^ word[b];
      history.push_back(next);
    end
    for (int k = 0; k < CRC_BITS; k++) begin
      crc[k] = history[history.size()-1-k];
    end
    return crc;
  endfunction

  function automatic logic [31:0] make_record(input fuse_kind_e kind, input int unsigned id,
                                              input int unsigned spare, input int unsigned addr,
                                              input bit sealed);
    fuse_rec_t rec;
    rec = '0;
    rec.kind = kind;
    rec.id = ARRAY_ID_W'(id);
    rec.spare = SPARE_W'(spare);
    rec.addr = ROW_W'(addr);
    rec.crc = sw_crc(32'(rec));
    rec.seal = sealed;
    return 32'(rec);
  endfunction

  // Power-on apply rules on a whole image: the 180 array entries, then the
  // map words of the four spare arrays
  typedef img_entry_t image_t[NUM_IMG_WORDS];

  localparam int unsigned WAYS_PER_PAIR = 2 * NUM_WAYS;
  localparam int unsigned MAP_BAD_ADDR = 256;

  // An array-map record names a data array of the banks of its spare, with
  // address 0, or marks the spare bad with id 0 and address 256
  function automatic bit record_good(input logic [31:0] word);
    fuse_rec_t rec;
    int unsigned id;
    rec = fuse_rec_t'(word);
    id = int'(rec.id);
    if (!rec.seal || rec.crc != sw_crc(word)) return 0;
    if (rec.kind != FREC_MAP) return id < NUM_ALL_ARRAYS;
    if (int'(rec.addr) == MAP_BAD_ADDR) return id == 0;
    return int'(rec.addr) == 0 && id < NUM_DAT_ARRAYS && id / WAYS_PER_PAIR == int'(rec.spare);
  endfunction

  function automatic img_entry_t map_word(input bit valid, input bit bad, input bit fused,
                                          input bit cand, input int unsigned id);
    img_map_t word;
    word = '0;
    word.map.valid = valid;
    word.map.bank = (id / NUM_WAYS) % 2;
    word.map.way = WAY_W'(id % NUM_WAYS);
    word.bad = bad;
    word.fused = fused;
    word.cand = cand;
    return img_entry_t'(word);
  endfunction

  function automatic bit is_narrow(input int unsigned id);
    return id >= TAG_ID_BASE && id < SPARE_ID_BASE;
  endfunction

  task automatic model_load(input logic [31:0] fuses[NUM_FUSE_RECORDS], output image_t image,
                            output int unsigned used, output int unsigned bad);
    foreach (image[id]) image[id] = '0;
    used = 0;
    bad = 0;
    for (int slot = 0; slot < NUM_FUSE_RECORDS; slot++) begin
      fuse_rec_t rec;
      int unsigned id;
      int unsigned sp;
      int unsigned row;
      if (fuses[slot] == '0) continue;
      used = slot + 1;
      if (!record_good(fuses[slot])) begin
        bad++;
        continue;
      end
      rec = fuse_rec_t'(fuses[slot]);
      id = int'(rec.id);
      sp = int'(rec.spare);
      row = int'(rec.addr);
      if (is_narrow(id)) row = row % (1 << SET_W);
      case (rec.kind)
        FREC_MAP: begin
          if (row == MAP_BAD_ADDR) image[IMG_MAP_BASE + sp] = map_word(0, 1, 1, 0, 0);
          else image[IMG_MAP_BASE + sp] = map_word(1, 0, 1, 0, id);
        end
        FREC_ROW: begin
          for (int other = 0; other < NUM_SPARE_ROWS; other++) begin
            if (other != sp && image[id].spare[other].valid && image[id].spare[other].row == row) begin
              image[id].spare[other] = '0;
            end
          end
          // A map on a spare row retired except in one column ends the retire
          if (image[id].retired[sp] && !image[id].spare[sp].valid && image[id].spare[sp].row[7]) begin
            image[id].retired[sp] = 0;
          end
          image[id].spare[sp].valid = 1;
          image[id].spare[sp].row = ROW_W'(row);
          image[id].spare[sp].fused = 1;
          image[id].spare[sp].cand = 0;
        end
        FREC_COL: begin
          image[id].col.valid = 1;
          image[id].col.idx = rec.addr[BIT_IDX_W-1:0];
          image[id].col.fused = 1;
          image[id].col.cand = 0;
        end
        default: begin
          if (rec.addr >= 256) begin
            image[id].spio_retired = 1;
            image[id].col = '0;
          end else begin
            image[id].retired[sp] = 1;
            image[id].spare[sp] = '0;
            if (rec.addr[7]) image[id].spare[sp].row = ROW_W'(rec.addr[7:0]);
          end
        end
      endcase
    end
  endtask

  // Records that programming must append for an image, in order. Within an
  // array the row maps and the column map come before the retire records.
  // Elements 0 to 3 are the spares (row map or retire), 4 the spare I/O
  // retire and 5 the column map, and 6 marks a map word's record. The map
  // words follow the arrays, spare 0 first.
  localparam int unsigned ELEM_SPIO = NUM_SPARE_ROWS;
  localparam int unsigned ELEM_COL = NUM_SPARE_ROWS + 1;
  localparam int unsigned ELEM_MAP = NUM_SPARE_ROWS + 2;

  task automatic model_candidates(input image_t image, ref logic [31:0] records[$],
                                  ref int unsigned ids[$], ref int unsigned elems[$]);
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      // Row maps and the column map
      for (int sp = 0; sp < NUM_SPARE_ROWS; sp++) begin
        if (image[id].spare[sp].cand && !image[id].retired[sp] && image[id].spare[sp].valid &&
            !image[id].spare[sp].fused) begin
          records.push_back(make_record(FREC_ROW, id, sp, int'(image[id].spare[sp].row), 1));
          ids.push_back(id);
          elems.push_back(sp);
        end
      end
      if (image[id].col.valid && image[id].col.cand && !image[id].col.fused &&
          !image[id].spio_retired) begin
        records.push_back(make_record(FREC_COL, id, 0, int'(image[id].col.idx), 1));
        ids.push_back(id);
        elems.push_back(ELEM_COL);
      end

      // Retire records
      for (int sp = 0; sp < NUM_SPARE_ROWS; sp++) begin
        if (image[id].spare[sp].cand && image[id].retired[sp]) begin
          int unsigned addr;
          addr = 0;
          if (!image[id].spare[sp].valid && image[id].spare[sp].row[7]) addr = image[id].spare[sp].row[7:0];
          records.push_back(make_record(FREC_RETIRE, id, sp, addr, 1));
          ids.push_back(id);
          elems.push_back(sp);
        end
      end
      if (image[id].spio_retired && image[id].col.cand) begin
        records.push_back(make_record(FREC_RETIRE, id, 0, 256, 1));
        ids.push_back(id);
        elems.push_back(ELEM_SPIO);
      end
    end

    // Map words: a bad mark for a bad word, else the map if it is valid
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      img_map_t word;
      int unsigned target;
      word = img_map_t'(image[IMG_MAP_BASE + p]);
      if (!word.cand) continue;
      target = (2 * p + int'(word.map.bank)) * NUM_WAYS + int'(word.map.way);
      if (word.bad) begin
        records.push_back(make_record(FREC_MAP, 0, p, MAP_BAD_ADDR, 1));
      end else if (word.map.valid) begin
        records.push_back(make_record(FREC_MAP, target, p, 0, 1));
      end else begin
        continue;
      end
      ids.push_back(IMG_MAP_BASE + p);
      elems.push_back(ELEM_MAP);
    end
  endtask

  // Collar repair register contents for an image entry, as bits R[0] upward
  function automatic int unsigned chain_bits(input int unsigned id);
    return (id < TAG_ID_BASE) ? DAT_CHAIN_BITS : NARROW_CHAIN_BITS;
  endfunction

  function automatic logic [DAT_CHAIN_BITS-1:0] collar_value(input int unsigned id,
                                                             input img_entry_t entry);
    logic [DAT_CHAIN_BITS-1:0] value;
    int unsigned row_bits;
    int unsigned pos;
    row_bits = (id < TAG_ID_BASE) ? ROW_W : SET_W;
    value = '0;
    for (int b = 0; b < BIT_IDX_W; b++) value[b] = entry.col.idx[b];
    value[BIT_IDX_W] = entry.col.valid && !entry.spio_retired;
    pos = BIT_IDX_W + 1;
    for (int sp = 0; sp < NUM_SPARE_ROWS; sp++) begin
      for (int b = 0; b < row_bits; b++) value[pos+b] = entry.spare[sp].row[b];
      value[pos+row_bits] = entry.retired[sp];
      value[pos+row_bits+1] = entry.spare[sp].valid && !entry.retired[sp];
      pos += row_bits + 2;
    end
    return value;
  endfunction

endpackage
