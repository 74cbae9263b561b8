// Expected March operations at the macro pins of one array
package cnm_march_gen_pkg;
  import cnm_pkg::*;

  typedef logic [MAX_PHYS_BITS-1:0] word_t;

  // One array-level operation as the pins should show it
  typedef struct {
    bit write;
    int unsigned row;
    word_t data;  // writes only
    int unsigned bg;
    int unsigned elem;
    bit elem_first;  // first operation of a non-pause element
    bit bg_first;  // first operation of a background pass
    int unsigned pause_before;  // pause cycles programmed just ahead of this element
    int unsigned lv_before;  // low-voltage pauses just ahead of this element
  } exp_op_t;

  typedef exp_op_t exp_q_t[$];
  typedef march_elem_t elem_q_t[$];
  typedef int unsigned uint_q_t[$];

  // Geometry
  function automatic int unsigned depth(input arr_type_e kind);
    case (kind)
      ARR_DAT, ARR_SPARE: return 516;
      ARR_TAG: return 132;
      default: return 132;
    endcase
  endfunction

  function automatic int unsigned width(input arr_type_e kind);
    case (kind)
      ARR_DAT, ARR_SPARE: return 129;
      ARR_TAG: return 105;
      default: return 61;
    endcase
  endfunction

  function automatic arr_type_e kind_of(input int unsigned id);
    if (id < 128) return ARR_DAT;
    if (id < 160) return ARR_TAG;
    if (id < 176) return ARR_SF;
    return ARR_SPARE;
  endfunction

  function automatic word_t width_mask(input arr_type_e kind);
    word_t mask = '0;
    for (int unsigned j = 0; j < width(kind); j++) mask[j] = 1'b1;
    return mask;
  endfunction

  // Highest background code of a type: intra-word codes 4 to 4 + ceil(log2 W)
  function automatic int unsigned last_bg(input arr_type_e kind);
    return 4 + $clog2(width(kind));
  endfunction

  // Element builder, ops given as text such as "r0 w1 r1"
  function automatic march_elem_t element(input march_dir_e dir, input string ops);
    march_elem_t elem;
    int unsigned count;
    elem = '0;
    elem.dir = dir;
    count = 0;
    for (int i = 0; i + 1 < ops.len(); i++) begin
      if (ops[i] == "r" || ops[i] == "w") begin
        elem.ops[count] = march_op_e'({ops[i] == "w", ops[i+1] == "1"});
        count++;
      end
    end
    elem.num_ops = 3'(count);
    return elem;
  endfunction

  function automatic march_elem_t pause(input int unsigned cycles);
    march_elem_t elem;
    elem = '0;
    elem.pause = 1'b1;
    elem.num_ops = 3'd1;
    elem.pause_len = PAUSE_W'(cycles);
    return elem;
  endfunction

  // Low-voltage pause: bit 6, the low bit of op 0, set on a pause element
  function automatic march_elem_t lv_pause();
    march_elem_t elem;
    elem = pause(0);
    elem.ops[0] = march_op_e'(2'b01);
    return elem;
  endfunction

  function automatic bit is_lv(input march_elem_t elem);
    return elem.pause && elem.ops[0][0];
  endfunction

  // ROM algorithms in March notation
  function automatic elem_q_t rom_algorithm(input march_alg_e alg);
    elem_q_t elems;
    case (alg)
      ALG_MATS_PLUS: begin
        elems.push_back(element(DIR_EITHER, "w0"));
        elems.push_back(element(DIR_UP, "r0 w1"));
        elems.push_back(element(DIR_DOWN, "r1 w0"));
      end
      ALG_MARCH_X: begin
        elems.push_back(element(DIR_EITHER, "w0"));
        elems.push_back(element(DIR_UP, "r0 w1"));
        elems.push_back(element(DIR_DOWN, "r1 w0"));
        elems.push_back(element(DIR_EITHER, "r0"));
      end
      ALG_MARCH_CM: begin
        elems.push_back(element(DIR_EITHER, "w0"));
        elems.push_back(element(DIR_UP, "r0 w1"));
        elems.push_back(element(DIR_UP, "r1 w0"));
        elems.push_back(element(DIR_DOWN, "r0 w1"));
        elems.push_back(element(DIR_DOWN, "r1 w0"));
        elems.push_back(element(DIR_EITHER, "r0"));
      end
      ALG_MARCH_B: begin
        elems.push_back(element(DIR_EITHER, "w0"));
        elems.push_back(element(DIR_UP, "r0 w1 r1 w0 r0 w1"));
        elems.push_back(element(DIR_UP, "r1 w0 w1"));
        elems.push_back(element(DIR_DOWN, "r1 w0 w1 w0"));
        elems.push_back(element(DIR_DOWN, "r0 w1 w0"));
      end
      ALG_RETENTION: begin
        elems.push_back(element(DIR_UP, "w0"));
        elems.push_back(lv_pause());
        elems.push_back(element(DIR_UP, "r0 w1"));
        elems.push_back(lv_pause());
        elems.push_back(element(DIR_UP, "r1"));
      end
      default: begin
        elems.push_back(element(DIR_EITHER, "w0"));
      end
    endcase
    return elems;
  endfunction

  // Ascending address order. Row-fast order on a data array steps the row
  // field addr[9:2] fastest.
  function automatic uint_q_t address_order(input arr_type_e kind, input bit row_fast);
    uint_q_t order;
    int unsigned rows;
    if (kind inside {ARR_DAT, ARR_SPARE} && row_fast) begin
      rows = depth(kind) / 4;
      for (int unsigned col = 0; col < 4; col++) begin
        for (int unsigned row = 0; row < rows; row++) order.push_back(row * 4 + col);
      end
    end else begin
      for (int unsigned addr = 0; addr < depth(kind); addr++) order.push_back(addr);
    end
    return order;
  endfunction

  function automatic word_t background(input arr_type_e kind, input int unsigned code,
                                       input int unsigned addr);
    word_t word;
    logic [9:0] a;
    a = 10'(addr);
    word = '0;
    for (int unsigned j = 0; j < width(kind); j++) begin
      case (code)
        0: word[j] = 1'b0;
        1: word[j] = j[0] ^ a[0];
        2: word[j] = (kind inside {ARR_DAT, ARR_SPARE}) ? a[2] : a[0];
        3: word[j] = j[0];
        default: word[j] = j[code-4];
      endcase
    end
    return word;
  endfunction

  // Backgrounds a run applies to one type, in order
  function automatic uint_q_t backgrounds(input arr_type_e kind, input logic [12:0] bgsel);
    uint_q_t codes;
    for (int unsigned code = 0; code <= last_bg(kind); code++) begin
      if (bgsel[code]) codes.push_back(code);
    end
    if (codes.size() == 0) codes.push_back(0);
    return codes;
  endfunction

  // Full operation list of one array for a run
  function automatic exp_q_t expected_ops(input arr_type_e kind, input elem_q_t elems,
                                          input bit row_fast, input logic [12:0] bgsel);
    exp_q_t ops;
    uint_q_t codes;
    uint_q_t order;
    word_t mask;
    exp_op_t op;
    int unsigned pending_pause;
    int unsigned pending_lv;
    bit bg_first;
    bit elem_first;
    int unsigned addr;

    codes = backgrounds(kind, bgsel);
    order = address_order(kind, row_fast);
    mask = width_mask(kind);

    foreach (codes[c]) begin
      bg_first = 1'b1;
      pending_pause = 0;
      pending_lv = 0;
      foreach (elems[e]) begin
        if (is_lv(elems[e])) begin
          pending_lv++;
          continue;
        end
        if (elems[e].pause) begin
          pending_pause += elems[e].pause_len;
          continue;
        end
        elem_first = 1'b1;
        for (int unsigned step = 0; step < order.size(); step++) begin
          addr = (elems[e].dir == DIR_DOWN) ? order[order.size()-1-step] : order[step];
          for (int unsigned i = 0; i < elems[e].num_ops; i++) begin
            op.write = elems[e].ops[i][1];
            op.row = addr;
            op.data = op.write ? (background(kind, codes[c], addr) ^ (elems[e].ops[i][0] ? mask : '0)) : '0;
            op.bg = codes[c];
            op.elem = e;
            op.elem_first = elem_first;
            op.bg_first = bg_first;
            op.pause_before = elem_first ? pending_pause : 0;
            op.lv_before = elem_first ? pending_lv : 0;
            ops.push_back(op);
            elem_first = 1'b0;
            bg_first = 1'b0;
          end
        end
        pending_pause = 0;
        pending_lv = 0;
      end
    end
    return ops;
  endfunction

endpackage
