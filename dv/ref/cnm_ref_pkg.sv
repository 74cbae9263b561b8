// Reference model of the factory build at transaction level
package cnm_ref_pkg;
  import cnm_pkg::*;

  // Geometry. The spare arrays (ids 176 to 179) are data arrays in shape.
  function automatic bit data_shaped(input int id);
    return array_type(ARRAY_ID_W'(id)) inside {ARR_DAT, ARR_SPARE};
  endfunction

  function automatic int logical_rows(input int id);
    return data_shaped(id) ? DAT_ROWS : TAG_ROWS;
  endfunction

  function automatic int main_bits(input int id);
    case (array_type(ARRAY_ID_W'(id)))
      ARR_DAT, ARR_SPARE: return DAT_BITS;
      ARR_TAG: return TAG_BITS;
      default: return SF_BITS;
    endcase
  endfunction

  function automatic int array_rows(input int id);
    return phys_rows(array_type(ARRAY_ID_W'(id)));
  endfunction

  function automatic int array_bits(input int id);
    return phys_bits(array_type(ARRAY_ID_W'(id)));
  endfunction

  // Compare slots. Slot k of bank b is lane b*4 + k and serves data ways k,
  // k+4, k+8 and k+12, tag array k and snoop-filter array k of the bank.
  // Spare array p sits on slot 0 of bank 2p, lane 8p.
  function automatic int kind_of(input int id);
    /*verilator no_inline_task*/
    if (id < TAG_ID_BASE) return ARR_DAT;
    if (id < SF_ID_BASE) return ARR_TAG;
    if (id < SPARE_ID_BASE) return ARR_SF;
    return ARR_SPARE;
  endfunction

  function automatic int lane_of(input int id);
    case (kind_of(id))
      ARR_DAT: return (id / NUM_WAYS) * SLOTS_PER_BANK + (id % NUM_WAYS) % SLOTS_PER_BANK;
      ARR_TAG: return id - TAG_ID_BASE;
      ARR_SPARE: return 8 * (id - SPARE_ID_BASE);
      default: return ((id - SF_ID_BASE) / SFS_PER_BANK) * SLOTS_PER_BANK + (id - SF_ID_BASE) % SFS_PER_BANK;
    endcase
  endfunction

  // Session order. Data position p holds bank (p mod 32)/4, way
  // 4*(p/32) + p mod 4, so 32 consecutive positions cover 32 lanes. Spare,
  // tag and snoop-filter positions follow the ids.
  function automatic int array_at(input int kind, input int position);
    case (kind)
      ARR_DAT: return ((position % 32) / 4) * NUM_WAYS + 4 * (position / 32) + position % 4;
      ARR_TAG: return TAG_ID_BASE + position;
      ARR_SPARE: return SPARE_ID_BASE + position;
      default: return SF_ID_BASE + position;
    endcase
  endfunction

  function automatic int position_of(input int id);
    int bank;
    int way;
    case (kind_of(id))
      ARR_DAT: begin
        bank = id / NUM_WAYS;
        way = id % NUM_WAYS;
        return 32 * (way / 4) + 4 * bank + way % 4;
      end
      ARR_TAG: return id - TAG_ID_BASE;
      ARR_SPARE: return id - SPARE_ID_BASE;
      default: return id - SF_ID_BASE;
    endcase
  endfunction

  function automatic int arrays_of_kind(input int kind);
    case (kind)
      ARR_DAT: return NUM_DAT_ARRAYS;
      ARR_TAG: return NUM_TAG_ARRAYS;
      ARR_SPARE: return NUM_SPARE_ARRAYS;
      default: return NUM_SF_ARRAYS;
    endcase
  endfunction

  // Bits of the serial repair chain: a 52-bit register per data collar, 44
  // per tag or snoop-filter collar and 58 per spare collar (the map above a
  // data register), one segment per bank and type and one per spare, with a
  // pipeline flop between segments
  function automatic int chain_length();
    int bits;
    int segments;
    bits = NUM_DAT_ARRAYS * (NUM_SPARE_ROWS * (2 + 9) + 1 + 7) +
        (NUM_TAG_ARRAYS + NUM_SF_ARRAYS) * (NUM_SPARE_ROWS * (2 + 7) + 1 + 7) +
        NUM_SPARE_ARRAYS * (NUM_SPARE_ROWS * (2 + 9) + 1 + 7 + 6);
    segments = 3 * NUM_BANKS + NUM_SPARE_ARRAYS;
    return bits + segments - 1;
  endfunction

  // Types in the order a run walks them
  localparam int KIND_ORDER[4] = '{ARR_DAT, ARR_SPARE, ARR_TAG, ARR_SF};

  // Pair of a data array or of a spare array, and the spare of a pair
  function automatic int pair_of(input int id);
    /*verilator no_inline_task*/
    if (kind_of(id) == ARR_SPARE) return id - SPARE_ID_BASE;
    return (id / NUM_WAYS) / 2;
  endfunction

  function automatic int spare_id(input int pair);
    return SPARE_ID_BASE + pair;
  endfunction

  // Session plan of a run. First-run sessions take the arrays of the range
  // type by type (data, spare, tag, snoop filter) in session order: a session
  // starts at the first array not yet run and takes the following arrays of
  // the range while it holds fewer than `budget` and they lie within 32
  // positions of its first. The retest session of a first-run session
  // follows it at once and holds its arrays that need a retest, less those
  // that overflowed. Overflowed arrays run again after the pass, type by
  // type in session order, two at a time where the second has another lane,
  // and each such rerun is followed at once by its own retest. The arrays of
  // `pair_overflowed` overflow again in their rerun pair, and each then runs
  // alone, with its retest, before the next pair.
  typedef enum int {
    SESSION_FIRST,
    SESSION_RETEST,
    SESSION_RERUN
  } session_kind_e;

  typedef bit [NUM_ALL_ARRAYS-1:0] id_set_t;

  typedef struct {
    session_kind_e kind;
    id_set_t ids;
  } session_t;

  session_t plan[$];

  function automatic int set_size(input id_set_t ids);
    return $countones(ids);
  endfunction

  function automatic string set_string(input id_set_t ids);
    string text;
    text = "";
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (ids[id]) text = {text, (text == "") ? "" : " ", $sformatf("%0d", id)};
    return {"{", text, "}"};
  endfunction

  function automatic void plan_run(input int first, input int last, input int budget,
                                   input id_set_t needs_retest, input id_set_t overflowed,
                                   input id_set_t pair_overflowed = '0);
    id_set_t current;
    id_set_t retest;
    id_set_t left;
    int start;
    int count;
    int id;
    int pair;
    plan.delete();
    foreach (KIND_ORDER[k]) begin
      int kind;
      kind = KIND_ORDER[k];
      current = '0;
      count = 0;
      start = 0;
      for (int p = 0; p < arrays_of_kind(kind); p++) begin
        id = array_at(kind, p);
        if (id < first || id > last) continue;
        if (count != 0 && (count == budget || p - start >= 32)) begin
          add_session_pair(SESSION_FIRST, current, needs_retest & ~overflowed);
          current = '0;
          count = 0;
        end
        if (count == 0) start = p;
        current[id] = 1'b1;
        count++;
      end
      if (count != 0) add_session_pair(SESSION_FIRST, current, needs_retest & ~overflowed);
    end

    foreach (KIND_ORDER[k]) begin
      int kind;
      kind = KIND_ORDER[k];
      left = '0;
      for (int p = 0; p < arrays_of_kind(kind); p++) begin
        id = array_at(kind, p);
        if (overflowed[id] && id >= first && id <= last) left[id] = 1'b1;
      end
      for (int p = 0; p < arrays_of_kind(kind); p++) begin
        id = array_at(kind, p);
        if (!left[id]) continue;
        current = '0;
        current[id] = 1'b1;
        left[id] = 1'b0;
        if (budget > 1) begin
          for (int q = p + 1; q < arrays_of_kind(kind); q++) begin
            pair = array_at(kind, q);
            if (left[pair] && lane_of(pair) != lane_of(id)) begin
              current[pair] = 1'b1;
              left[pair] = 1'b0;
              break;
            end
          end
        end
        if (set_size(current) == 1) begin
          add_session_pair(SESSION_RERUN, current, needs_retest);
          continue;
        end
        add_session_pair(SESSION_RERUN, current, needs_retest & ~pair_overflowed);
        for (int q = p; q < arrays_of_kind(kind); q++) begin
          pair = array_at(kind, q);
          if (current[pair] && pair_overflowed[pair])
            add_session_pair(SESSION_RERUN, id_set_t'(1) << pair, needs_retest);
        end
      end
    end
  endfunction

  function automatic void add_session_pair(input session_kind_e kind, input id_set_t ids,
                                           input id_set_t needs_retest);
    id_set_t retest;
    plan.push_back('{kind, ids});
    retest = ids & needs_retest;
    if (retest != '0) plan.push_back('{SESSION_RETEST, retest});
  endfunction

  // Operations of one array in one session of a March run (pauses excluded)
  function automatic longint unsigned session_ops(input int id, input int alg,
                                                  input bit [NUM_BG-1:0] bgsel,
                                                  input march_elem_t table_elems[MAX_ELEMS],
                                                  input int table_len);
    march_elem_t elems[MAX_ELEMS];
    int num_elems;
    int codes;
    num_elems = algorithm(alg, table_elems, table_len, elems);
    codes = 0;
    for (int code = 0; code < NUM_BG; code++) if (bgsel[code] && code < num_backgrounds(id)) codes++;
    if (codes == 0) codes = 1;
    return longint'(codes) * longint'(march_ops(id, elems, num_elems));
  endfunction

  // Compares the sessions seen at the macros (runs of cycles with one set of
  // arrays, cnm_fault_pkg::activity) with the plan. Two planned sessions in a
  // row with the same arrays show as one run of twice the length. Returns ""
  // when they agree.
  function automatic string check_sessions(input cnm_fault_pkg::activity_t seen[$], input int alg,
                                           input bit [NUM_BG-1:0] bgsel,
                                           input march_elem_t table_elems[MAX_ELEMS],
                                           input int table_len);
    int next;
    longint unsigned ops;
    longint unsigned want;
    id_set_t ids;
    int first_id;
    next = 0;
    foreach (seen[i]) begin
      if (next >= plan.size())
        return $sformatf("session %0d %s beyond the %0d planned", i, set_string(seen[i].ids),
                         plan.size());
      ids = plan[next].ids;
      if (seen[i].ids != ids)
        return $sformatf("session %0d runs %s, planned %s (%s)", i, set_string(seen[i].ids),
                         set_string(ids), plan[next].kind.name());
      first_id = 0;
      while (!ids[first_id]) first_id++;
      ops = session_ops(first_id, alg, bgsel, table_elems, table_len);
      want = 0;
      while (next < plan.size() && plan[next].ids == ids) begin
        want += ops;
        next++;
      end
      if (seen[i].cycles != want)
        return $sformatf("session %0d %s ran %0d operations, planned %0d", i,
                         set_string(seen[i].ids), seen[i].cycles, want);
    end
    if (next != plan.size())
      return $sformatf("%0d sessions seen, %0d planned, next %s", seen.size(), plan.size(),
                       set_string(plan[next].ids));
    return "";
  endfunction

  // Arrays that ran more often than the plan without overflow allows: one
  // run, plus one when a retest is needed. One further run is an overflow
  // rerun, and `extra` = 2 or more marks an array whose rerun pair
  // overflowed again.
  function automatic id_set_t overflowed_arrays(input cnm_fault_pkg::activity_t seen[$],
                                                input int alg, input bit [NUM_BG-1:0] bgsel,
                                                input march_elem_t table_elems[MAX_ELEMS],
                                                input int table_len, input id_set_t needs_retest,
                                                input int extra = 1);
    longint unsigned ops[NUM_ALL_ARRAYS];
    id_set_t result;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) ops[id] = 0;
    foreach (seen[i])
      for (int id = 0; id < NUM_ALL_ARRAYS; id++) if (seen[i].ids[id]) ops[id] += seen[i].cycles;
    result = '0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (ops[id] >= (extra + (needs_retest[id] ? 2 : 1)) *
          session_ops(id, alg, bgsel, table_elems, table_len))
        result[id] = 1'b1;
    return result;
  endfunction

  function automatic int dat_id(input int bank, input int way);
    return bank * NUM_WAYS + way;
  endfunction

  function automatic int tag_id(input int bank, input int t);
    return TAG_ID_BASE + bank * TAGS_PER_BANK + t;
  endfunction

  function automatic int sf_id(input int bank, input int s);
    return SF_ID_BASE + bank * SFS_PER_BANK + s;
  endfunction

  // Signature unit
  // One step of the n-stage MISR, with q[k-1] holding stage qk and taps[k-1]
  // set for every term x^k of the polynomial.
  function automatic logic [31:0] misr_step(input int n, input logic [31:0] taps,
                                            input logic [31:0] q, input logic [31:0] y);
    /*verilator no_inline_task*/
    logic [31:0] next;
    logic feedback;
    feedback = y[0];
    for (int k = 1; k <= n; k++) if (taps[k-1]) feedback ^= q[k-1];
    next = '0;
    next[0] = feedback;
    for (int i = 2; i <= n; i++) next[i-1] = q[i-2] ^ y[i-1];
    return next;
  endfunction

  // Check bits of a fuse record, crc[i-1] holding stage qi
  function automatic logic [7:0] fuse_crc(input logic [31:0] rec);
    /*verilator no_inline_task*/
    logic [31:0] q;
    logic [31:0] taps;
    taps = 32'h0000_0083;  // x^8 + x^2 + x
    q = 32'h0000_00FF;
    for (int b = 30; b >= 8; b--) q = misr_step(8, taps, q, {31'b0, rec[b]});
    return q[7:0];
  endfunction

  // Worked example of the specification, run once at start
  function automatic bit signature_selftest();
    logic [31:0] q;
    logic [3:0] expect_seq[6];
    expect_seq = '{4'b1000, 4'b0100, 4'b0010, 4'b1001, 4'b1100, 4'b0110};
    q = 32'b0001;  // q1..q4 = 1000
    for (int s = 0; s < 6; s++) begin
      if ({q[0], q[1], q[2], q[3]} != expect_seq[s]) return 0;
      q = misr_step(4, 32'b1100, q, 0);
    end
    for (int s = 0; s < 9; s++) q = misr_step(4, 32'b1100, q, 0);
    return q[3:0] == 4'b0001;
  endfunction

  // Fuse records
  function automatic logic [31:0] fuse_record(input int kind, input int id, input int spare,
                                              input int addr);
    /*verilator no_inline_task*/
    logic [31:0] rec;
    rec = '0;
    rec[30:29] = 2'(kind);
    rec[28:21] = 8'(id);
    rec[20:19] = 2'(spare);
    rec[18:10] = 9'(addr);
    rec[7:0] = fuse_crc(rec);
    rec[31] = 1'b1;
    return rec;
  endfunction

  function automatic bit fuse_slot_good(input logic [31:0] word);
    return word[31] && (fuse_crc(word) == word[7:0]);
  endfunction

  // Array-map records (kind 0): a map of spare p to a data array of its
  // pair with address 0, or a bad mark with id 0 and address bit 8 set.
  // Returns 1 for a map, 2 for a bad mark and 0 for a bad record.
  function automatic int map_record_use(input logic [31:0] word);
    int id;
    int pair;
    id = int'(word[28:21]);
    pair = int'(word[20:19]);
    if (word[18:10] == 9'h100 && id == 0) return 2;
    if (word[18:10] == '0 && id < NUM_DAT_ARRAYS && pair_of(id) == pair) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] map_record(input int pair, input int id);
    return fuse_record(FREC_MAP, id, pair, 0);
  endfunction

  function automatic logic [31:0] bad_record(input int pair);
    return fuse_record(FREC_MAP, 0, pair, 9'h100);
  endfunction

  // Model state
  img_entry_t img[NUM_ALL_ARRAYS];
  img_entry_t img_start[NUM_ALL_ARRAYS];  // image after the fuse load
  int fuse_used;
  int fuse_bad;

  // Map words of the spare arrays (image words 180 to 183), as the image
  // holds them now and as the fuse load left them
  img_map_t img_map[NUM_SPARE_ARRAYS];
  img_map_t img_map_start[NUM_SPARE_ARRAYS];

  // Data arrays mapped on a need of their kept run only
  bit kept_only_map[NUM_ALL_ARRAYS];

  // Maps as the last pass with the analysis left them, which the result
  // entries show, and that pass's range. All clear after a power-on until
  // such a pass.
  img_map_t img_map_pass[NUM_SPARE_ARRAYS];
  bit pass_done;
  int pass_first;
  int pass_last;

  // Failing cells of the kept run and of both runs, one mask per physical row
  bit [MAX_PHYS_BITS-1:0] fail_map[NUM_ALL_ARRAYS][DAT_PHYS_ROWS];
  bit [MAX_PHYS_BITS-1:0] hard_map[NUM_ALL_ARRAYS][DAT_PHYS_ROWS];
  bit [MAX_PHYS_BITS-1:0] first_map[NUM_ALL_ARRAYS][DAT_PHYS_ROWS];  // first run of a retested array
  bit first_varies[NUM_ALL_ARRAYS];  // retention makes the first run depend on spacing
  int fail_count[NUM_ALL_ARRAYS];
  int fail_count_max[NUM_ALL_ARRAYS];
  bit timing_sensitive[NUM_ALL_ARRAYS];  // retention makes the kept map depend on spacing
  bit tested[NUM_ALL_ARRAYS];
  bit retested[NUM_ALL_ARRAYS];

  // Low-voltage retention screening. A run whose algorithm has a
  // low-voltage pause is a screen. With lv_supply set (field build) every
  // such pause takes the array supply to lv_level for lv_low_cycles cycles
  // at SUPPLY_LOW, as the cells see it; without it (factory build) the pause
  // is a plain pause of the pause length.
  bit screen_run;
  bit lv_supply = 1;
  int lv_level;
  longint unsigned lv_low_cycles;
  longint unsigned lv_pause_cycles;

  // Retired spares of a screen: the failing column of a spare row that
  // failed in one main column only, -1 for the whole row, per array and
  // spare. retired_keep holds the same for the retire records of the fuses.
  int retire_col[NUM_ALL_ARRAYS][NUM_SPARE_ROWS];
  int retired_keep[NUM_ALL_ARRAYS][NUM_SPARE_ROWS];

  // Scratch of one simulated run
  bit [MAX_PHYS_BITS-1:0] run_fails[DAT_PHYS_ROWS];
  int run_count;

  function automatic void clear_image();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      for (int s = 0; s < NUM_SPARE_ROWS; s++) retired_keep[id][s] = -1;
      img[id] = '0;
      img_start[id] = '0;
      kept_only_map[id] = 0;
    end
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      img_map[p] = '0;
      img_map_start[p] = '0;
      img_map_pass[p] = '0;
    end
    pass_done = 0;
    pass_first = 0;
    pass_last = -1;
  endfunction

  function automatic void clear_results();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      tested[id] = 0;
      retested[id] = 0;
      fail_count[id] = 0;
      fail_count_max[id] = 0;
      timing_sensitive[id] = 0;
      first_varies[id] = 0;
      for (int s = 0; s < NUM_SPARE_ROWS; s++) retire_col[id][s] = -1;
      for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
        fail_map[id][r] = '0;
        hard_map[id][r] = '0;
        first_map[id][r] = '0;
      end
    end
  endfunction

  function automatic logic [ROW_W-1:0] row_field(input int id, input int addr);
    return data_shaped(id) ? ROW_W'(addr) : ROW_W'(addr[SET_W-1:0]);
  endfunction

  // Power-on load of the fuse records into the image
  function automatic void fuse_load(input logic [31:0] slots[NUM_FUSE_RECORDS]);
    clear_image();
    fuse_used = 0;
    fuse_bad = 0;
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) begin
      logic [31:0] word;
      int id;
      int sp;
      int addr;
      word = slots[s];
      if (word == '0) continue;
      fuse_used = s + 1;
      id = int'(word[28:21]);
      sp = int'(word[20:19]);
      addr = int'(word[18:10]);
      if (!fuse_slot_good(word) || id >= NUM_ALL_ARRAYS) begin
        fuse_bad++;
        continue;
      end
      case (word[30:29])
        FREC_MAP: begin
          case (map_record_use(word))
            1: begin
              img_map[sp] = '0;
              img_map[sp].map.valid = 1'b1;
              img_map[sp].map.bank = 1'(id / NUM_WAYS);
              img_map[sp].map.way = WAY_W'(id % NUM_WAYS);
              img_map[sp].fused = 1'b1;
            end
            2: begin
              img_map[sp] = '0;
              img_map[sp].bad = 1'b1;
              img_map[sp].fused = 1'b1;
            end
            default: fuse_bad++;
          endcase
        end
        FREC_ROW: begin
          for (int i = 0; i < NUM_SPARE_ROWS; i++)
            if (i != sp && img[id].spare[i].valid && img[id].spare[i].row == row_field(id, addr))
              img[id].spare[i] = '0;
          // a row retired with its column comes back as an ordinary spare
          if (img[id].retired[sp] && !img[id].spare[sp].valid && img[id].spare[sp].row[7]) begin
            img[id].retired[sp] = 1'b0;
            retired_keep[id][sp] = -1;
          end
          img[id].spare[sp].valid = 1'b1;
          img[id].spare[sp].row = row_field(id, addr);
          img[id].spare[sp].fused = 1'b1;
          img[id].spare[sp].cand = 1'b0;
        end
        FREC_COL: begin
          img[id].col.valid = 1'b1;
          img[id].col.idx = BIT_IDX_W'(addr);
          img[id].col.fused = 1'b1;
          img[id].col.cand = 1'b0;
        end
        default: begin
          if (addr[8]) begin
            img[id].spio_retired = 1'b1;
            img[id].col = '0;
          end else begin
            img[id].retired[sp] = 1'b1;
            img[id].spare[sp] = '0;
            if (addr[7]) img[id].spare[sp].row = ROW_W'(addr[7:0]);
            retired_keep[id][sp] = addr[7] ? int'(addr[6:0]) : -1;
          end
        end
      endcase
    end
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) img_start[id] = img[id];
    img_map_start = img_map;
  endfunction

  // Backgrounds and March sequences
  function automatic bit bg_bit(input int id, input int code, input int addr, input int j);
    case (code)
      0: return 1'b0;
      1: return 1'(j) ^ 1'(addr);
      2: return data_shaped(id) ? addr[2] : addr[0];
      3: return 1'(j);
      default: return j[code-4];
    endcase
  endfunction

  function automatic bit [MAX_PHYS_BITS-1:0] bg_word(input int id, input int code,
                                                     input int addr);
    bit [MAX_PHYS_BITS-1:0] word;
    word = '0;
    for (int j = 0; j < array_bits(id); j++) word[j] = bg_bit(id, code, addr, j);
    return word;
  endfunction

  function automatic bit [MAX_PHYS_BITS-1:0] width_mask(input int id);
    bit [MAX_PHYS_BITS-1:0] mask;
    mask = '0;
    for (int j = 0; j < array_bits(id); j++) mask[j] = 1'b1;
    return mask;
  endfunction

  function automatic int num_backgrounds(input int id);
    return 4 + num_intra_bg(data_shaped(id) ? ARR_DAT : array_type(ARRAY_ID_W'(id)));
  endfunction

  function automatic march_elem_t elem(input int num_ops, input int dir, input march_op_e op0,
                                      input march_op_e op1 = OP_R0, input march_op_e op2 = OP_R0,
                                      input march_op_e op3 = OP_R0, input march_op_e op4 = OP_R0,
                                      input march_op_e op5 = OP_R0);
    /*verilator no_inline_task*/
    march_elem_t e;
    e = '0;
    e.num_ops = 3'(num_ops);
    e.dir = march_dir_e'(dir);
    e.ops[0] = op0;
    e.ops[1] = op1;
    e.ops[2] = op2;
    e.ops[3] = op3;
    e.ops[4] = op4;
    e.ops[5] = op5;
    return e;
  endfunction

  // Pause elements. Bit 6, the low bit of op 0, makes a pause low-voltage.
  function automatic march_elem_t plain_pause(input int cycles);
    march_elem_t e;
    e = '0;
    e.pause = 1'b1;
    e.num_ops = 3'd1;
    e.pause_len = PAUSE_W'(cycles);
    return e;
  endfunction

  function automatic march_elem_t lv_pause(input int cycles = 0);
    march_elem_t e;
    e = plain_pause(cycles);
    e.ops[0] = march_op_e'(2'b01);
    return e;
  endfunction

  function automatic bit is_lv_pause(input march_elem_t e);
    return e.pause && e.ops[0][0];
  endfunction

  // Whether a run of the algorithm is a screen: ALGO 4, or the table with a
  // low-voltage pause among its elements in use
  function automatic bit is_screen(input int code, input march_elem_t table_elems[MAX_ELEMS],
                                   input int table_len);
    if (code == ALG_RETENTION) return 1;
    if (code != ALG_TABLE) return 0;
    for (int e = 0; e < table_len && e < MAX_ELEMS; e++) if (is_lv_pause(table_elems[e])) return 1;
    return 0;
  endfunction

  function automatic int lv_pauses(input int code, input march_elem_t table_elems[MAX_ELEMS],
                                   input int table_len);
    march_elem_t elems[MAX_ELEMS];
    int count;
    int num_elems;
    num_elems = algorithm(code, table_elems, table_len, elems);
    count = 0;
    for (int e = 0; e < num_elems; e++) if (is_lv_pause(elems[e])) count++;
    return count;
  endfunction

  // Pause length P of a RET_PAUSE value: count x 16^prescale
  function automatic longint unsigned ret_pause_cycles(input logic [31:0] value);
    return longint'(value[RET_COUNT_W-1:0]) << (4 * int'(value[RET_COUNT_W+:RET_PRESCALE_W]));
  endfunction

  // Screen settings for the runs predicted next
  function automatic void set_screen(input bit on, input bit supply, input int level,
                                     input longint unsigned pause_cycles,
                                     input longint unsigned low_cycles);
    screen_run = on;
    lv_supply = supply;
    lv_level = level;
    lv_pause_cycles = pause_cycles;
    lv_low_cycles = low_cycles;
  endfunction

  // Element list of a ROM algorithm, or the table for code 7
  function automatic int algorithm(input int code, input march_elem_t table_elems[MAX_ELEMS],
                                   input int table_len, output march_elem_t elems[MAX_ELEMS]);
    /*verilator no_inline_task*/
    for (int e = 0; e < MAX_ELEMS; e++) elems[e] = '0;
    case (code)
      ALG_MATS_PLUS: begin
        elems[0] = elem(1, DIR_EITHER, OP_W0);
        elems[1] = elem(2, DIR_UP, OP_R0, OP_W1);
        elems[2] = elem(2, DIR_DOWN, OP_R1, OP_W0);
        return 3;
      end
      ALG_MARCH_X: begin
        elems[0] = elem(1, DIR_EITHER, OP_W0);
        elems[1] = elem(2, DIR_UP, OP_R0, OP_W1);
        elems[2] = elem(2, DIR_DOWN, OP_R1, OP_W0);
        elems[3] = elem(1, DIR_EITHER, OP_R0);
        return 4;
      end
      ALG_MARCH_CM: begin
        elems[0] = elem(1, DIR_EITHER, OP_W0);
        elems[1] = elem(2, DIR_UP, OP_R0, OP_W1);
        elems[2] = elem(2, DIR_UP, OP_R1, OP_W0);
        elems[3] = elem(2, DIR_DOWN, OP_R0, OP_W1);
        elems[4] = elem(2, DIR_DOWN, OP_R1, OP_W0);
        elems[5] = elem(1, DIR_EITHER, OP_R0);
        return 6;
      end
      ALG_MARCH_B: begin
        elems[0] = elem(1, DIR_EITHER, OP_W0);
        elems[1] = elem(6, DIR_UP, OP_R0, OP_W1, OP_R1, OP_W0, OP_R0, OP_W1);
        elems[2] = elem(3, DIR_UP, OP_R1, OP_W0, OP_W1);
        elems[3] = elem(4, DIR_DOWN, OP_R1, OP_W0, OP_W1, OP_W0);
        elems[4] = elem(3, DIR_DOWN, OP_R0, OP_W1, OP_W0);
        return 5;
      end
      ALG_RETENTION: begin
        elems[0] = elem(1, DIR_UP, OP_W0);
        elems[1] = lv_pause();
        elems[2] = elem(2, DIR_UP, OP_R0, OP_W1);
        elems[3] = lv_pause();
        elems[4] = elem(1, DIR_UP, OP_R1);
        return 5;
      end
      ALG_INIT: begin
        elems[0] = elem(1, DIR_EITHER, OP_W0);
        return 1;
      end
      default: begin
        for (int e = 0; e < MAX_ELEMS; e++) elems[e] = table_elems[e];
        return table_len;
      end
    endcase
  endfunction

  // Physical address of step s of an ascending pass
  function automatic int march_addr(input int id, input int step, input bit row_fast);
    if (row_fast && data_shaped(id)) begin
      int rows_per_col;
      rows_per_col = DAT_PHYS_ROWS / 4;  // row field 0 to 128
      return (step % rows_per_col) * 4 + step / rows_per_col;
    end
    return step;
  endfunction

  // Operation count of one background pass, pauses excluded
  function automatic int march_ops(input int id, input march_elem_t elems[MAX_ELEMS],
                                   input int num_elems);
    int ops;
    ops = 0;
    for (int e = 0; e < num_elems; e++)
      if (!elems[e].pause) ops += int'(elems[e].num_ops) * array_rows(id);
    return ops;
  endfunction

  // Offline run of one array on a behavioural copy of its physical cells, with
  // the fault semantics of the SRAM models. Every operation advances time by
  // op_time and every element boundary by elem_gap, so retention faults can be
  // judged at the shortest and at a very long spacing.
  function automatic void march_sim(input int id, ref cnm_fault_pkg::word_t mem[],
                                    ref cnm_fault_pkg::fault_q_t flist, input int alg,
                                    input bit [NUM_BG-1:0] bgsel, input bit row_fast,
                                    input march_elem_t table_elems[MAX_ELEMS],
                                    input int table_len, input longint unsigned op_time,
                                    input longint unsigned elem_gap,
                                    inout longint unsigned now);
    march_elem_t elems[MAX_ELEMS];
    int num_elems;
    int rows;
    bit [MAX_PHYS_BITS-1:0] mask;
    bit [NUM_BG-1:0] codes;
    bit written[DAT_PHYS_ROWS];
    cnm_fault_pkg::word_t expected;
    cnm_fault_pkg::word_t got;
    cnm_fault_pkg::word_t diff;
    cnm_fault_pkg::word_t full;

    num_elems = algorithm(alg, table_elems, table_len, elems);
    rows = array_rows(id);
    mask = width_mask(id);
    full = '1;
    run_count = 0;
    for (int r = 0; r < DAT_PHYS_ROWS; r++) run_fails[r] = '0;
    codes = '0;
    for (int code = 0; code < NUM_BG; code++) if (bgsel[code] && code < num_backgrounds(id)) codes[code] = 1;
    if (codes == '0) codes[0] = 1;

    for (int code = 0; code < NUM_BG; code++) begin
      if (!codes[code]) continue;
      for (int r = 0; r < DAT_PHYS_ROWS; r++) written[r] = 0;
      for (int e = 0; e < num_elems; e++) begin
        now += elem_gap;
        if (is_lv_pause(elems[e])) begin
          if (lv_supply) begin
            longint unsigned low[cnm_fault_pkg::NUM_LEVELS];
            foreach (low[l]) low[l] = 0;
            low[lv_level] = lv_low_cycles;
            void'(cnm_fault_pkg::sem_excursion(mem, flist, low));
          end
          now += lv_pause_cycles;
          continue;
        end
        if (elems[e].pause) begin
          now += longint'(elems[e].pause_len);
          continue;
        end
        for (int step = 0; step < rows; step++) begin
          int addr;
          addr = march_addr(id, (elems[e].dir == DIR_DOWN) ? rows - 1 - step : step, row_fast);
          for (int o = 0; o < int'(elems[e].num_ops); o++) begin
            march_op_e op;
            op = elems[e].ops[o];
            expected = bg_word(id, code, addr);
            if (op[0]) expected = expected ^ mask;
            if (op[1]) begin
              cnm_fault_pkg::sem_write(mem, flist, addr, full, expected, now);
              written[addr] = 1;
            end else begin
              got = cnm_fault_pkg::sem_read(mem, flist, addr, now);
              if (written[addr]) begin
                diff = '0;
                for (int j = 0; j < array_bits(id); j++) diff[j] = (got[j] !== expected[j]);
                if (diff != '0) begin
                  run_count++;
                  run_fails[addr] |= diff;
                end
              end
            end
            now += op_time;
          end
        end
      end
    end
  endfunction

  // Expected outcome of a run of one array from the given physical content:
  // the first run, the retest when the first run adds to the fused repair,
  // and the kept map, hard cells and fail count range
  function automatic void predict_array(input int id, input cnm_fault_pkg::word_t start_mem[],
                                        input int alg, input bit [NUM_BG-1:0] bgsel,
                                        input bit row_fast,
                                        input march_elem_t table_elems[MAX_ELEMS],
                                        input int table_len);
    cnm_fault_pkg::word_t mem[];
    cnm_fault_pkg::fault_q_t flist;
    bit [MAX_PHYS_BITS-1:0] first_run[DAT_PHYS_ROWS];
    bit [MAX_PHYS_BITS-1:0] fast_map[DAT_PHYS_ROWS];
    bit [MAX_PHYS_BITS-1:0] fast_first[DAT_PHYS_ROWS];
    int counts[2];
    bit retest;
    longint unsigned now;

    tested[id] = 1;
    retest = 0;
    timing_sensitive[id] = 0;
    first_varies[id] = 0;
    for (int variant = 0; variant < 2; variant++) begin
      mem = start_mem;
      flist = cnm_fault_pkg::get_faults(id);
      cnm_fault_pkg::restamp(flist, 0);
      now = 0;
      march_sim(id, mem, flist, alg, bgsel, row_fast, table_elems, table_len,
                (variant == 0) ? 1 : 4096, 0, now);
      for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
        first_run[r] = run_fails[r];
        fail_map[id][r] = run_fails[r];
      end
      if (variant == 0) for (int r = 0; r < DAT_PHYS_ROWS; r++) fast_first[r] = run_fails[r];
      counts[variant] = run_count;
      if (variant == 0) retest = needs_retest(id) || (screen_run && spare_failed(id));
      if (retest) begin
        march_sim(id, mem, flist, alg, bgsel, row_fast, table_elems, table_len,
                  (variant == 0) ? 1 : 4096, 0, now);
        counts[variant] = run_count;
        for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
          fail_map[id][r] = run_fails[r];
          hard_map[id][r] = run_fails[r] & first_run[r];
        end
      end else begin
        for (int r = 0; r < DAT_PHYS_ROWS; r++) hard_map[id][r] = first_run[r];
      end
      if (variant == 0) for (int r = 0; r < DAT_PHYS_ROWS; r++) fast_map[r] = fail_map[id][r];
    end
    for (int r = 0; r < DAT_PHYS_ROWS; r++) begin
      if (fast_map[r] != fail_map[id][r]) timing_sensitive[id] = 1;
      if (retest && fast_first[r] != first_run[r]) first_varies[id] = 1;
      first_map[id][r] = retest ? first_run[r] : '0;
    end
    retested[id] = retest;
    screen_retires(id);
    fail_count[id] = (counts[0] < counts[1]) ? counts[0] : counts[1];
    fail_count_max[id] = (counts[0] < counts[1]) ? counts[1] : counts[0];
  endfunction

  // Spare cells in a screen. After a first run (fail_map): a spare row that
  // fails in a column of the preferred allocation, or a failing spare I/O.
  function automatic bit spare_failed(input int id);
    int rows;
    int width;
    int column;
    bit [MAX_PHYS_BITS-1:0] included;
    rows = logical_rows(id);
    width = main_bits(id);
    if (ra_preferred(id, img_start[id], 0, column) < 0) return 1;
    included = width_mask(id);
    included[column] = 1'b0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (!img_start[id].retired[s] && (fail_map[id][rows+s] & included) != '0) return 1;
    if (!img_start[id].spio_retired)
      for (int r = 0; r < array_rows(id); r++) if (fail_map[id][r][width]) return 1;
    return 0;
  endfunction

  function automatic int ones(input bit [MAX_PHYS_BITS-1:0] cells);
    int count;
    count = 0;
    foreach (cells[j]) if (cells[j]) count++;
    return count;
  endfunction

  // Spares of a screened array that failed in both runs, and the column
  // their retire records name. A spare row whose only failing cells lie in
  // the spare I/O column fails in a run only when that run's repair uses the
  // spare I/O, as for the analysis. A main column counts always, because a
  // retire record can name it.
  function automatic bit [MAX_PHYS_BITS-1:0] spare_row_cells(input int id, input int s,
                                                             input bit first);
    int rows;
    int column;
    bit [MAX_PHYS_BITS-1:0] cells;
    rows = logical_rows(id);
    cells = run_row(id, rows + s, first);
    if (ra_preferred(id, img_start[id], first, column) < 0 || column == main_bits(id))
      cells[main_bits(id)] = 1'b0;
    return cells;
  endfunction

  function automatic bit spare_row_both(input int id, input int s);
    return screen_run && retested[id] && !img_start[id].retired[s] &&
        spare_row_cells(id, s, 1) != '0 && spare_row_cells(id, s, 0) != '0;
  endfunction

  // A spare I/O that replaces a column is never retired. Its failing cells
  // take spare rows of the kept repair instead.
  function automatic bit spio_both(input int id);
    bit first;
    bit kept;
    int width;
    int column;
    width = main_bits(id);
    first = 0;
    kept = 0;
    for (int r = 0; r < array_rows(id); r++) begin
      first |= first_map[id][r][width];
      kept |= fail_map[id][r][width];
    end
    if (ra_preferred(id, img_start[id], 0, column) >= 0 && column != width) return 0;
    return screen_run && retested[id] && !img_start[id].spio_retired && first && kept;
  endfunction

  function automatic void screen_retires(input int id);
    int rows;
    bit [MAX_PHYS_BITS-1:0] cells;
    rows = logical_rows(id);
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      retire_col[id][s] = -1;
      cells = first_map[id][rows+s] | fail_map[id][rows+s];
      if (spare_row_both(id, s) && ones(cells) == 1) begin
        for (int j = 0; j < main_bits(id); j++) if (cells[j]) retire_col[id][s] = j;
      end
    end
  endfunction

  // Repair analysis
  // Failing cells of a physical row in the kept run, or in the first run
  function automatic bit [MAX_PHYS_BITS-1:0] run_row(input int id, input int r, input bit first);
    return first ? first_map[id][r] : fail_map[id][r];
  endfunction

  // Cost of the best repair of an array that excludes column c (c = main
  // width means no column entry), -1 when none is valid under c.
  function automatic int ra_cost_for(input int id, input img_entry_t start, input int c,
                                     input bit use_hard = 0, input bit first = 0);
    int rows;
    int width;
    int kept;
    int need;
    int avail;
    bit [MAX_PHYS_BITS-1:0] included;
    bit held[DAT_ROWS];
    bit usable[NUM_SPARE_ROWS];
    rows = logical_rows(id);
    width = main_bits(id);
    if (start.col.valid && start.col.fused && c != int'(start.col.idx)) return -1;
    if (start.spio_retired && c != width) return -1;
    included = width_mask(id);
    included[c] = 1'b0;
    for (int r = 0; r < DAT_ROWS; r++) held[r] = 0;
    kept = 0;
    need = 0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      usable[s] = (!start.retired[s] ||
                   (retired_keep[id][s] == c && start.col.valid && start.col.fused)) &&
          ((run_row(id, rows + s, first) & included) == '0);
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      if (!start.spare[s].valid || !start.spare[s].fused || start.retired[s]) continue;
      if (usable[s]) begin
        held[start.spare[s].row] = 1;
        usable[s] = 0;
        kept++;
      end else if (!held[start.spare[s].row]) begin
        // a retired fused spare hands its row to another spare
        held[start.spare[s].row] = 1;
        need++;
      end
    end
    for (int r = 0; r < rows; r++)
      if (!held[r] && ((run_row(id, r, first) & included) != '0)) need++;
    avail = 0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++) if (usable[s]) avail++;
    if (need > avail) return -1;
    return kept + need + ((c != width) ? 1 : 0);
  endfunction

  // The same for the kept or the first run, with the column of the preferred
  // repair (none, then the lowest), the main width standing for none
  function automatic int ra_preferred(input int id, input img_entry_t start, input bit first,
                                      output int column);
    int width;
    int best;
    int cost;
    bit [MAX_PHYS_BITS-1:0] cols;
    width = main_bits(id);
    cols = '0;
    for (int r = 0; r < array_rows(id); r++) cols |= run_row(id, r, first);
    best = ra_cost_for(id, start, width, 0, first);
    column = width;
    for (int c = 0; c < width; c++) begin
      if (!cols[c] && !(start.col.valid && int'(start.col.idx) == c)) continue;
      cost = ra_cost_for(id, start, c, 0, first);
      if (cost >= 0 && (best < 0 || cost < best)) begin
        best = cost;
        column = c;
      end
    end
    return best;
  endfunction

  // Fewest spares of any valid repair, -1 for an unrepairable array
  function automatic int ra_min_cost(input int id, input img_entry_t start);
    int column;
    return ra_preferred(id, start, 0, column);
  endfunction

  // Whether an allocation that the first run made beyond the fused repair is
  // missing from the kept repair (rows held, excluded column). The first
  // run's allocation is taken as the preferred minimum repair of its map.
  function automatic bit first_alloc_dropped(input int id, input img_entry_t start,
                                             input bit held[DAT_ROWS], input int kept_column);
    int column;
    int rows;
    bit [MAX_PHYS_BITS-1:0] included;
    bit fused_row[DAT_ROWS];
    if (!retested[id] || ra_preferred(id, start, 1, column) < 0) return 0;
    rows = logical_rows(id);
    if (column != main_bits(id) && !(start.col.valid && start.col.fused) && column != kept_column)
      return 1;
    for (int r = 0; r < DAT_ROWS; r++) fused_row[r] = 0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (start.spare[s].valid && start.spare[s].fused && !start.retired[s])
        fused_row[start.spare[s].row] = 1;
    included = width_mask(id);
    included[column] = 1'b0;
    for (int r = 0; r < rows; r++)
      if (!fused_row[r] && !held[r] && ((first_map[id][r] & included) != '0)) return 1;
    return 0;
  endfunction

  function automatic bit any_fail(input int id);
    for (int r = 0; r < array_rows(id); r++) if (fail_map[id][r] != '0) return 1;
    return 0;
  endfunction

  // Whether the first run's minimum repair necessarily adds to the fused one
  function automatic bit needs_retest(input int id);
    return !fused_repair_valid(id, img_start[id]);
  endfunction

  function automatic int fused_cost(input img_entry_t start);
    int cost;
    cost = 0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (start.spare[s].valid && start.spare[s].fused && !start.retired[s]) cost++;
    if (start.col.valid && start.col.fused && !start.spio_retired) cost++;
    return cost;
  endfunction

  function automatic bit fused_repair_valid(input int id, input img_entry_t start);
    int rows;
    int c;
    bit [MAX_PHYS_BITS-1:0] included;
    bit held[DAT_ROWS];
    rows = logical_rows(id);
    c = (start.col.valid && !start.spio_retired) ? int'(start.col.idx) : main_bits(id);
    included = width_mask(id);
    included[c] = 1'b0;
    for (int r = 0; r < DAT_ROWS; r++) held[r] = 0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      if (!start.spare[s].valid || start.retired[s]) continue;
      if ((fail_map[id][rows+s] & included) != '0) return 0;
      held[start.spare[s].row] = 1;
    end
    for (int r = 0; r < rows; r++) if (!held[r] && ((fail_map[id][r] & included) != '0)) return 0;
    return 1;
  endfunction

  // Cells that a run counts as failing for the repeat-run rule: the cells
  // that failed, every cell of a row that failed in two or more columns, and
  // every cell of a new excluded column. A row that failed in the excluded
  // column and one other column may count either way, whole with `loose`.
  // Cells that the fused repair takes out of use take no part.
  function automatic bit multi_column(input int id, input bit [MAX_PHYS_BITS-1:0] cells);
    int count;
    count = 0;
    for (int j = 0; j < array_bits(id); j++) if (cells[j]) count++;
    return count >= 2;
  endfunction

  function automatic void counted_cells(input int id, input img_entry_t start, input bit first,
                                        input int excluded, input bit new_column,
                                        input bit loose,
                                        output bit [MAX_PHYS_BITS-1:0] cells[DAT_PHYS_ROWS]);
    int rows;
    int count;
    bit [MAX_PHYS_BITS-1:0] row;
    rows = logical_rows(id);
    for (int r = 0; r < DAT_PHYS_ROWS; r++) cells[r] = '0;
    for (int r = 0; r < array_rows(id); r++) begin
      row = run_row(id, r, first);
      count = 0;
      for (int j = 0; j < array_bits(id); j++) if (row[j]) count++;
      if (count >= 2 && (loose || count > 2 || !row[excluded])) cells[r] = width_mask(id);
      else cells[r] = row;
      if (new_column) cells[r][excluded] = 1'b1;
    end
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      if (start.retired[s]) cells[rows+s] = '0;
      else if (start.spare[s].valid && start.spare[s].fused) cells[start.spare[s].row] = '0;
    end
    if (start.col.valid && start.col.fused)
      for (int r = 0; r < DAT_PHYS_ROWS; r++) cells[r][start.col.idx] = 1'b0;
  endfunction

  // Check of one array's result and image entry against the failing cells.
  // Returns an empty string when they agree. Spare indices are free, so the
  // image is judged by validity, cost and the rows it holds.
  function automatic string check_array(input int id, input result_t res, input img_entry_t dut);
    img_entry_t start;
    int rows;
    int width;
    int c;
    int best;
    int in_use;
    int cost;
    bit col_used;
    bit [MAX_PHYS_BITS-1:0] included;
    bit held[DAT_ROWS];
    bit expect_cand;
    bit any_cand;
    bit any_transient;
    bit first_unrepairable;
    bit dropped;
    int first_column;
    bit spio_fail;
    logic [NUM_SPARE_ROWS-1:0] spare_bad;
    bit [MAX_PHYS_BITS-1:0] first_cells[2][DAT_PHYS_ROWS];
    bit [MAX_PHYS_BITS-1:0] kept_cells[2][DAT_PHYS_ROWS];
    bit hard_either[2];
    bit replaced;
    bit retire_hard[NUM_SPARE_ROWS];
    bit fused_col;
    bit mapped_out;
    string msg;
    int r;
    start = img_start[id];
    mapped_out = pass_replaced(id);
    rows = logical_rows(id);
    width = main_bits(id);

    if (!tested[id]) begin
      msg = check_untested_result(id, res);
      if (msg != "") return msg;
      if (dut != start) return $sformatf("untested array image %016h, fused %016h", dut, start);
      return "";
    end

    if (!res.tested) return "tested clear";
    if (res.failed != (fail_count[id] > 0)) return $sformatf("failed=%0d", res.failed);
    if (int'(res.fail_count) < ((fail_count[id] > 255) ? 255 : fail_count[id]) ||
        int'(res.fail_count) > ((fail_count_max[id] > 255) ? 255 : fail_count_max[id]))
      return $sformatf("fail_count=%0d expected %0d to %0d", res.fail_count, fail_count[id],
                       fail_count_max[id]);
    if (res.reserved != '0 || dut.reserved) return "reserved bits set";
    msg = check_map_fields(id, res);
    if (msg != "") return msg;

    // A replaced array's own allocations are never fuse candidates, and a
    // map on a need of the kept run only makes the array transient
    best = ra_min_cost(id, start);
    if (best < 0) begin
      if (!res.unrepairable) return "unrepairable map not flagged";
      if (mapped_out && (dut.col.cand || dut.spare[0].cand || dut.spare[1].cand ||
                         dut.spare[2].cand || dut.spare[3].cand))
        return $sformatf("replaced array holds fuse candidates, image %016h", dut);
      if (mapped_out && kept_only_map[id] && !res.transient)
        return "mapped on a kept-only need without the transient flag";
      return "";
    end
    if (res.unrepairable) return $sformatf("MISS repairable map (cost %0d) flagged unrepairable", best);
    if (res.overflow) return "overflow on a repairable map";

    // An unrepairable first run makes every allocation of the kept run hard
    first_unrepairable = retested[id] && ra_preferred(id, start, 1, first_column) < 0;

    // column choice
    col_used = dut.col.valid && !dut.spio_retired;
    c = col_used ? int'(dut.col.idx) : width;
    if (c > width) return $sformatf("column index %0d out of range", c);
    if (dut.spio_retired != (start.spio_retired || spio_both(id)))
      return $sformatf("spio_retired=%0d expected %0d", dut.spio_retired,
                       start.spio_retired || spio_both(id));
    if (spio_both(id)) begin
      if (dut.col.cand != !mapped_out)
        return $sformatf("retired spare I/O cand=%0d expected %0d", dut.col.cand, !mapped_out);
    end
    if (start.col.valid && start.col.fused) begin
      if (!dut.col.valid || dut.col.idx != start.col.idx || !dut.col.fused || dut.col.cand)
        return "fused column entry not kept";
    end
    included = width_mask(id);
    included[c] = 1'b0;

    // what each run counts as failing, both ways for the rows that may go either way
    fused_col = start.col.valid && start.col.fused;
    if (!retested[id] || ra_preferred(id, start, 1, first_column) < 0) first_column = width;
    for (int l = 0; l < 2; l++) begin
      counted_cells(id, start, 1, first_column, first_column != width && !fused_col, l[0],
                    first_cells[l]);
      counted_cells(id, start, 0, c, col_used && !fused_col, l[0], kept_cells[l]);
    end

    // A fused spare row that fails in both runs, in any cells, is a retire
    // candidate. One that fails in the kept run only is retired as a transient.
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      retire_hard[s] = (fail_map[id][rows+s] & included) != '0 &&
          (first_unrepairable || (retested[id] && (first_map[id][rows+s] & included) != '0));

    // spare rows in use
    for (int r = 0; r < DAT_ROWS; r++) held[r] = 0;
    in_use = 0;
    any_cand = 0;
    any_transient = 0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      bit bad;
      bit both;
      bad = (fail_map[id][rows+s] & included) != '0;
      spare_bad[s] = bad;
      if (start.retired[s] && !dut.retired[s]) return $sformatf("retired spare %0d reused", s);
      if (start.retired[s] && start.spare[s].cand && !dut.spare[s].cand)
        return $sformatf("retire candidate of spare %0d from an earlier pass dropped", s);

      // a spare failing in both runs of a screen, unless it may stay in use
      // under its one failing column, which must be the fused column
      both = spare_row_both(id, s) && !(start.spare[s].valid && start.spare[s].fused);
      if (both && !dut.retired[s] && !(retire_col[id][s] >= 0 && retire_col[id][s] == c && fused_col))
        return $sformatf("spare %0d failed in both runs of a screen and is not retired", s);
      if (both && dut.retired[s] && !dut.spare[s].valid &&
          int'(dut.spare[s].row) != ((retire_col[id][s] >= 0) ? 128 + retire_col[id][s] : 0))
        return $sformatf("retired spare %0d keeps row %03h, expected %03h", s, dut.spare[s].row,
                         (retire_col[id][s] >= 0) ? 128 + retire_col[id][s] : 0);
      if (both && dut.retired[s]) begin
        if (dut.spare[s].cand != !mapped_out)
          return $sformatf("retired spare %0d cand=%0d expected %0d", s, dut.spare[s].cand,
                           !mapped_out);
        if (!mapped_out) any_cand = 1;
        continue;
      end
      if (!start.retired[s] && start.spare[s].valid && start.spare[s].fused) begin
        if (bad) begin
          if (!dut.retired[s]) return $sformatf("failing fused spare %0d not retired", s);
          if (dut.spare[s].cand != (retire_hard[s] && !mapped_out))
            return $sformatf("retired fused spare %0d cand=%0d expected %0d", s, dut.spare[s].cand,
                             retire_hard[s] && !mapped_out);
          if (retire_hard[s]) any_cand = 1;
          else any_transient = 1;
        end else if (dut.retired[s] || !dut.spare[s].valid || !dut.spare[s].fused ||
                     dut.spare[s].cand || dut.spare[s].row != start.spare[s].row) begin
          return $sformatf("fused spare %0d not kept", s);
        end
      end else if (dut.retired[s] && !start.retired[s]) begin
        return $sformatf("spare %0d retired without a fused entry", s);
      end
      if (!dut.spare[s].valid && !dut.retired[s] && (dut.spare[s].fused || dut.spare[s].cand))
        return $sformatf("unused spare %0d marked fused or candidate", s);
      if (dut.spare[s].valid && !dut.retired[s]) begin
        if (bad) return $sformatf("spare %0d in use fails in an included column", s);
        if (int'(dut.spare[s].row) >= rows) return $sformatf("spare %0d row out of range", s);
        if (held[dut.spare[s].row]) return $sformatf("row %0d held twice", dut.spare[s].row);
        held[dut.spare[s].row] = 1;
        in_use++;
        if (!(start.spare[s].valid && start.spare[s].fused && !start.retired[s])) begin
          // new allocation
          if (dut.spare[s].fused) return $sformatf("new spare %0d marked fused", s);
          // a hard cell of the row outside the kept excluded column, or the
          // row of a fused spare retired now as a candidate
          r = int'(dut.spare[s].row);
          replaced = 0;
          for (int f = 0; f < NUM_SPARE_ROWS; f++)
            if (start.spare[f].valid && start.spare[f].fused && !start.retired[f] &&
                int'(start.spare[f].row) == r && dut.retired[f] && retire_hard[f])
              replaced = 1;
          for (int l = 0; l < 2; l++)
            hard_either[l] = ((first_cells[l][r] & kept_cells[l][r] & included) != '0);
          expect_cand = first_unrepairable || replaced || hard_either[0];
          if (!first_unrepairable && !replaced && hard_either[0] != hard_either[1])
            expect_cand = dut.spare[s].cand;
          if (dut.spare[s].cand != (expect_cand && !mapped_out))
            return $sformatf("spare %0d cand=%0d expected %0d", s, dut.spare[s].cand,
                             expect_cand && !mapped_out);
          if (expect_cand) any_cand = 1;
          else any_transient = 1;
        end
      end
    end
    for (int r = 0; r < rows; r++)
      if (!held[r] && ((fail_map[id][r] & included) != '0))
        return $sformatf("failing row %0d left in use", r);

    // new column entry
    if (col_used && !(start.col.valid && start.col.fused)) begin
      // a hard cell in the column. A first-run row that failed in two or
      // more columns is left out when the kept repair spares it or leaves
      // its spare row unused.
      for (int l = 0; l < 2; l++) begin
        hard_either[l] = 0;
        for (int q = 0; q < array_rows(id); q++) begin
          if (multi_column(id, first_map[id][q]) &&
              ((q < rows && held[q]) ||
               (q >= rows && !(dut.spare[q-rows].valid && !dut.retired[q-rows]))))
            continue;
          if (first_cells[l][q][c] && kept_cells[l][q][c]) hard_either[l] = 1;
        end
      end
      expect_cand = first_unrepairable || hard_either[0];
      if (!first_unrepairable && hard_either[0] != hard_either[1]) expect_cand = dut.col.cand;
      if (dut.col.fused) return "new column marked fused";
      if (dut.col.cand != (expect_cand && !mapped_out))
        return $sformatf("column cand=%0d expected %0d", dut.col.cand, expect_cand && !mapped_out);
      if (expect_cand) any_cand = 1;
      else any_transient = 1;
    end

    if (start.spio_retired && start.col.cand && !dut.col.cand)
      return "retire candidate of the spare I/O from an earlier pass dropped";
    if (!dut.col.valid && !spio_both(id) && !(start.spio_retired && start.col.cand) &&
        (dut.col.fused || dut.col.cand))
      return "unused column marked fused or candidate";
    if (spio_both(id) && !mapped_out) any_cand = 1;
    cost = in_use + (col_used ? 1 : 0);
    if (cost != best) return $sformatf("repair uses %0d spares, minimum %0d", cost, best);

    // result fields
    spio_fail = 0;
    for (int r = 0; r < array_rows(id); r++) if (fail_map[id][r][width]) spio_fail = 1;
    if (int'(res.rows_used) != in_use) return $sformatf("rows_used=%0d expected %0d", res.rows_used, in_use);
    if (res.spio_used != col_used) return $sformatf("spio_used=%0d", res.spio_used);
    if (res.repaired != (in_use > 0 || col_used)) return $sformatf("repaired=%0d", res.repaired);
    if (res.spare_bad != spare_bad)
      return $sformatf("spare_bad=%b expected %b", res.spare_bad, spare_bad);
    if (res.spio_bad != spio_fail) return $sformatf("spio_bad=%0d", res.spio_bad);
    if (res.hard != any_cand) return $sformatf("hard=%0d expected %0d", res.hard, any_cand);

    // A first-run allocation that the kept run does not repeat is transient
    // too. Where retention makes the first run depend on spacing, either
    // outcome of that part is taken.
    dropped = first_alloc_dropped(id, start, held, c);

    // So is a fused spare row that the first run retired and the kept run keeps
    included = width_mask(id);
    included[first_column] = 1'b0;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (retested[id] && start.spare[s].valid && start.spare[s].fused && !start.retired[s] &&
          !dut.retired[s] && (first_map[id][rows+s] & included) != '0)
        dropped = 1;
    // A spare that failed in the first run only changes nothing and leaves
    // the flag alone
    if (res.transient != (any_transient || dropped) && !(first_varies[id] && !any_transient))
      return $sformatf("transient=%0d expected %0d (%0d from the first run)", res.transient,
                       any_transient || dropped, dropped);
    return "";
  endfunction

  // Shared spare arrays
  // A kept result is unrepairable when the analysis finds no valid repair.
  // The need of such a data array is hard when its first run was
  // unrepairable too.
  // Retire candidates of a screen stay in the image through later passes
  // until the next power-on, so a later pass starts from them as retired
  // spares that are still candidates
  function automatic void carry_retires();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      if (!tested[id]) continue;
      for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
        if (!spare_row_both(id, s) || (img_start[id].spare[s].valid && img_start[id].spare[s].fused))
          continue;
        img_start[id].retired[s] = 1'b1;
        img_start[id].spare[s] = '0;
        img_start[id].spare[s].cand = !pass_replaced(id);
        if (retire_col[id][s] >= 0) img_start[id].spare[s].row = ROW_W'(128 + retire_col[id][s]);
        retired_keep[id][s] = retire_col[id][s];
      end
      if (spio_both(id)) begin
        img_start[id].spio_retired = 1'b1;
        img_start[id].col = '0;
        img_start[id].col.cand = !pass_replaced(id);
      end
    end
  endfunction

  function automatic bit kept_unrepairable(input int id);
    return tested[id] && ra_min_cost(id, img_start[id]) < 0;
  endfunction

  function automatic bit hard_need(input int id);
    int column;
    return !retested[id] || ra_preferred(id, img_start[id], 1, column) < 0;
  endfunction

  // Whether data array id is replaced by its pair's spare under the image's maps
  function automatic bit is_replaced(input int id);
    img_map_t word;
    if (kind_of(id) != ARR_DAT) return 0;
    word = img_map[pair_of(id)];
    return word.map.valid && !word.bad && int'(word.map.bank) == (id / NUM_WAYS) % 2 &&
        int'(word.map.way) == id % NUM_WAYS;
  endfunction

  // The array whose macros serve functional requests for array id
  function automatic int serving_id(input int id);
    return is_replaced(id) ? spare_id(pair_of(id)) : id;
  endfunction

  function automatic bit spare_free(input int pair);
    return !img_map[pair].map.valid && !img_map[pair].bad && tested[spare_id(pair)] &&
        ra_min_cost(spare_id(pair), img_start[spare_id(pair)]) >= 0;
  endfunction

  // Allocation at the end of a pass over the ids first to last. Each free
  // spare goes to the pair's array with the strongest need, a hard need
  // before a kept-only one and the lower id between equals.
  function automatic void allocate_spares(input int first, input int last);
    int best;
    bit best_hard;
    int id;
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      if (!spare_free(p)) continue;
      best = -1;
      best_hard = 0;
      for (int b = 2 * p; b < 2 * p + 2; b++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          id = dat_id(b, w);
          if (id < first || id > last || !kept_unrepairable(id)) continue;
          if (best < 0 || (hard_need(id) && !best_hard)) begin
            best = id;
            best_hard = hard_need(id);
          end
        end
      end
      if (best < 0) continue;
      img_map[p] = '0;
      img_map[p].map.valid = 1'b1;
      img_map[p].map.bank = 1'(best / NUM_WAYS);
      img_map[p].map.way = WAY_W'(best % NUM_WAYS);
      img_map[p].cand = best_hard;
      kept_only_map[best] = !best_hard;
    end
    img_map_pass = img_map;
    pass_done = 1;
    pass_first = first;
    pass_last = last;
  endfunction

  // Whether the result entries of the last pass show data array id replaced.
  // At the end of that pass its image entry also lost every candidate.
  function automatic bit pass_replaced(input int id);
    img_map_t word;
    if (kind_of(id) != ARR_DAT || !pass_done) return 0;
    word = img_map_pass[pair_of(id)];
    return word.map.valid && int'(word.map.bank) == (id / NUM_WAYS) % 2 &&
        int'(word.map.way) == id % NUM_WAYS;
  endfunction

  // STATUS.IN_USE_UNREP: an array of the last pass's range in use (a data
  // array not replaced, a mapped spare, any tag or snoop-filter array) is
  // unrepairable
  function automatic bit in_use_unrepairable();
    if (!pass_done) return 0;
    for (int id = pass_first; id <= pass_last; id++) begin
      if (!kept_unrepairable(id)) continue;
      case (kind_of(id))
        ARR_DAT: if (!is_replaced(id)) return 1;
        ARR_SPARE: if (img_map[pair_of(id)].map.valid) return 1;
        default: return 1;
      endcase
    end
    return 0;
  endfunction

  function automatic bit any_kept_only_map();
    for (int id = 0; id < NUM_DAT_ARRAYS; id++) if (kept_only_map[id] && is_replaced(id)) return 1;
    return 0;
  endfunction

  // Result fields of the spare arrays' maps, written for every valid map at
  // the end of each pass with the analysis
  function automatic string check_map_fields(input int id, input result_t res);
    result_t want;
    want = '0;
    if (pass_replaced(id)) begin
      want.replaced = 1'b1;
      want.spare = PAIR_W'(pair_of(id));
    end
    if (kind_of(id) == ARR_SPARE && pass_done) want.in_use = img_map_pass[pair_of(id)].map.valid;
    if (res.replaced != want.replaced || res.spare != want.spare || res.in_use != want.in_use)
      return $sformatf("replaced=%0d spare=%0d in_use=%0d, expected %0d %0d %0d", res.replaced,
                       res.spare, res.in_use, want.replaced, want.spare, want.in_use);
    return "";
  endfunction

  function automatic string check_untested_result(input int id, input result_t res);
    result_t map_only;
    map_only = res;
    map_only.replaced = 1'b0;
    map_only.spare = '0;
    map_only.in_use = 1'b0;
    if (map_only != '0) return $sformatf("untested array has result %08h", res);
    return check_map_fields(id, res);
  endfunction

  // Map word check against the model
  function automatic string check_map_word(input int pair, input img_map_t dut);
    if (dut != img_map[pair])
      return $sformatf("map word of spare %0d is %03h, expected %03h", pair, 9'(dut),
                       9'(img_map[pair]));
    return "";
  endfunction

  // Map words after FUSE_PROG: every candidate fused
  function automatic void maps_programmed();
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      if (!img_map[p].cand || !(img_map[p].bad || img_map[p].map.valid)) continue;
      img_map[p].cand = 1'b0;
      img_map[p].fused = 1'b1;
    end
  endfunction

  // SPARE_MAP register, byte p for spare p
  function automatic logic [31:0] spare_map_register();
    logic [31:0] value;
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++)
      value[8*p+:8] = {img_map[p].bad, img_map[p].cand, img_map[p].map.valid, img_map[p].map.bank,
                       img_map[p].map.way};
    return value;
  endfunction

  // Whether the run saw every injected fault, so that the repair keeps the
  // array's functional cells clear of it. Linked coupling faults can mask
  // each other and escape March C-, and the logical rows they sit in are
  // marked, so functional reads of them are not judged.
  bit escaped_row[NUM_ALL_ARRAYS][DAT_ROWS];

  function automatic bit faults_detected(input int id);
    cnm_fault_pkg::fault_q_t flist;
    bit all_seen;
    int rows;
    flist = cnm_fault_pkg::get_faults(id);
    rows = logical_rows(id);
    all_seen = 1;
    for (int r = 0; r < DAT_ROWS; r++) escaped_row[id][r] = 0;
    foreach (flist[i]) begin
      bit seen;
      seen = 1;
      case (flist[i].kind)
        cnm_fault_pkg::FLT_AF_MAP, cnm_fault_pkg::FLT_AF_MULTI:
          seen = fail_map[id][flist[i].row] != '0 || fail_map[id][flist[i].aggr_row] != '0;
        cnm_fault_pkg::FLT_BLOCK: begin
          // a block that a run sees anywhere leaves the array unrepairable or
          // under a repair that the analysis check judges
          seen = 0;
          for (int r = flist[i].row; r < flist[i].row + flist[i].rows; r++)
            if (fail_map[id][r] != '0) seen = 1;
        end
        default:
          if (flist[i].whole_column) begin
            seen = 0;
            for (int r = 0; r < array_rows(id); r++) if (fail_map[id][r][flist[i].col]) seen = 1;
          end else begin
            seen = fail_map[id][flist[i].row][flist[i].col];
          end
      endcase
      if (!seen) begin
        all_seen = 0;
        if (flist[i].row < rows) escaped_row[id][flist[i].row] = 1;
        if (flist[i].aggr_row < rows) escaped_row[id][flist[i].aggr_row] = 1;
      end
    end
    return all_seen;
  endfunction

  // Fuse records expected from programming, taken in order from image entries
  // that the analysis check has accepted. Within an array the row maps and
  // the column map come before the retire records.
  function automatic int program_records(input img_entry_t entries[NUM_ALL_ARRAYS],
                                         output logic [31:0] recs[NUM_FUSE_RECORDS]);
    int n;
    n = 0;
    for (int r = 0; r < NUM_FUSE_RECORDS; r++) recs[r] = '0;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
        if (!entries[id].spare[s].cand || entries[id].retired[s]) continue;
        recs[n] = fuse_record(FREC_ROW, id, s, int'(entries[id].spare[s].row));
        n++;
      end
      if (entries[id].col.cand && entries[id].col.valid && !entries[id].spio_retired) begin
        recs[n] = fuse_record(FREC_COL, id, 0, int'(entries[id].col.idx));
        n++;
      end
      for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
        if (!entries[id].spare[s].cand || !entries[id].retired[s]) continue;
        recs[n] = fuse_record(FREC_RETIRE, id, s,
                              (retire_col[id][s] >= 0) ? 128 + retire_col[id][s] : 0);
        n++;
      end
      if (entries[id].spio_retired && entries[id].col.cand) begin
        recs[n] = fuse_record(FREC_RETIRE, id, 0, 256);
        n++;
      end
    end
    return n;
  endfunction

  // Records of the candidate map words, appended after those of the arrays,
  // spare 0 first
  function automatic void program_map_records(input img_map_t maps[NUM_SPARE_ARRAYS],
                                              ref logic [31:0] recs[NUM_FUSE_RECORDS],
                                              inout int n);
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      if (!maps[p].cand || !(maps[p].bad || maps[p].map.valid)) continue;
      if (maps[p].bad) recs[n] = bad_record(p);
      else recs[n] = map_record(p, dat_id(2 * p + int'(maps[p].map.bank), int'(maps[p].map.way)));
      n++;
    end
  endfunction

  // Compares a programmed record with the expected one. A column map's spare
  // field and a row retire's low address bits carry no meaning.
  function automatic bit record_matches(input logic [31:0] got, input logic [31:0] expected);
    logic [31:0] mask;
    if (!fuse_slot_good(got)) return 0;
    mask = 32'hFFFF_FF00;
    if (expected[30:29] == FREC_COL) mask[20:19] = 2'b00;
    if (expected[30:29] == FREC_RETIRE && !expected[18] && !expected[17]) mask[16:10] = '0;
    if (expected[30:29] == FREC_RETIRE && expected[18]) mask[20:19] = '0;
    return (got & mask) == (expected & mask);
  endfunction

  // Functional memory, one logical word per key {id, row}. A word that is
  // absent reads as the array's default, which is 0 after a power-on flow and
  // unknown after an on-demand run or reload.
  logic [DAT_BITS-1:0] func_mem[int];
  bit func_default_known[NUM_ALL_ARRAYS];

  function automatic int func_key(input int id, input int row);
    /*verilator no_inline_task*/
    return id * 1024 + row;
  endfunction

  function automatic void func_power_on();
    func_mem.delete();
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) func_default_known[id] = 1;
  endfunction

  // Words of the arrays whose macros a run overwrote, a replaced way
  // following the spare that serves it
  function automatic void func_forget(input int first, input int last);
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      if (serving_id(id) < first || serving_id(id) > last) continue;
      func_default_known[id] = 0;
      for (int r = 0; r < DAT_ROWS; r++) if (func_mem.exists(func_key(id, r))) func_mem.delete(func_key(id, r));
    end
  endfunction

  function automatic void func_forget_way(input int id);
    func_default_known[id] = 0;
    for (int r = 0; r < DAT_ROWS; r++) if (func_mem.exists(func_key(id, r))) func_mem.delete(func_key(id, r));
  endfunction

  function automatic void func_write(input int id, input int row, input logic [DAT_BITS-1:0] data);
    func_mem[func_key(id, row)] = data;
  endfunction

  // Returns 0 when the word's content is not defined
  function automatic bit func_read(input int id, input int row, output logic [DAT_BITS-1:0] data);
    data = '0;
    if (func_mem.exists(func_key(id, row))) begin
      data = func_mem[func_key(id, row)];
      return 1;
    end
    return func_default_known[id];
  endfunction

endpackage
