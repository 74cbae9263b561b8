// Behavioural March runs over a faulty array, for predicting what the engine finds
package cnm_march_sim_pkg;
  import cnm_pkg::*;
  import cnm_fault_pkg::*;

  typedef march_elem_t table_t[$];

  typedef struct {
    int unsigned row;
    int unsigned col;
  } cell_t;

  // Element table from March notation: U, D or E (either) with its
  // operations, and P(cycles) for a pause, e.g. "E(w0) U(r0,w1) P(100) D(r1)"
  function automatic table_t parse_table(input string text);
    table_t elems;
    march_elem_t elem;
    int i;
    int stop;
    string body;
    string op;
    i = 0;
    while (i < text.len()) begin
      if (text.getc(i) == " ") begin
        i++;
        continue;
      end
      elem = '0;
      case (text.getc(i))
        "U": elem.dir = DIR_UP;
        "D": elem.dir = DIR_DOWN;
        "E": elem.dir = DIR_EITHER;
        "P": elem.pause = 1'b1;
        default: $fatal(1, "cnm_march_sim_pkg: bad element in '%s'", text);
      endcase
      stop = i;
      while (stop < text.len() && text.getc(stop) != ")") stop++;
      body = text.substr(i + 2, stop - 1);
      if (elem.pause) begin
        elem.pause_len = PAUSE_W'(body.atoi());
        elem.num_ops = 1;
      end else begin
        for (int k = 0; k < body.len(); k += 3) begin
          op = body.substr(k, k + 1);
          elem.ops[elem.num_ops] = (op == "r0") ? OP_R0 : (op == "r1") ? OP_R1 :
                                   (op == "w0") ? OP_W0 : OP_W1;
          elem.num_ops++;
        end
      end
      elems.push_back(elem);
      i = stop + 1;
    end
    return elems;
  endfunction

  // The ROM algorithms, written from their March notation
  function automatic table_t rom_table(input march_alg_e alg);
    case (alg)
      ALG_MATS_PLUS: return parse_table("E(w0) U(r0,w1) D(r1,w0)");
      ALG_MARCH_X: return parse_table("E(w0) U(r0,w1) D(r1,w0) E(r0)");
      ALG_MARCH_CM: return parse_table("E(w0) U(r0,w1) U(r1,w0) D(r0,w1) D(r1,w0) E(r0)");
      ALG_MARCH_B:
      return parse_table("E(w0) U(r0,w1,r1,w0,r0,w1) U(r1,w0,w1) D(r1,w0,w1,w0) D(r0,w1,w0)");
      default: return parse_table("E(w0)");
    endcase
  endfunction

  function automatic int unsigned table_ops(input table_t elems);
    int unsigned count = 0;
    foreach (elems[e]) if (!elems[e].pause) count += elems[e].num_ops;
    return count;
  endfunction

  // Bit j of the background word at physical address a
  function automatic logic background_bit(input logic [BG_W-1:0] bg, input arr_type_e kind,
                                          input int unsigned addr, input int unsigned j);
    case (bg)
      BG_SOLID: return 1'b0;
      BG_CHECKER: return 1'(j) ^ 1'(addr);
      BG_ROW_STRIPE: return (kind inside {ARR_DAT, ARR_SPARE}) ? 1'(addr >> 2) : 1'(addr);
      BG_COL_STRIPE: return 1'(j);
      default: return 1'(j >> (bg - BG_INTRA));
    endcase
  endfunction

  function automatic word_t background(input logic [BG_W-1:0] bg, input arr_type_e kind,
                                       input int unsigned addr);
    word_t word = '0;
    for (int unsigned j = 0; j < phys_bits(kind); j++) word[j] = background_bit(bg, kind, addr, j);
    return word;
  endfunction

  // k-th address of an ascending pass. Row-fast order runs the row field
  // addr[9:2] of a data array fastest.
  function automatic int unsigned address(input arr_type_e kind, input bit row_fast,
                                          input int unsigned k);
    int unsigned row_fields;
    if (!row_fast || !(kind inside {ARR_DAT, ARR_SPARE})) return k;
    row_fields = DAT_PHYS_ROWS / 4;
    return (k % row_fields) * 4 + k / row_fields;
  endfunction

  // Runs a table over every selected background, one operation per cycle
  // from `cycle`. Returns the number of failing compared reads and appends
  // every failing cell once to `fails`.
  function automatic int unsigned run_table(ref word_t mem[], ref fault_q_t flist,
                                            input table_t elems, input arr_type_e kind,
                                            input logic [NUM_BG-1:0] bg_mask, input bit row_fast,
                                            ref longint unsigned cycle, ref cell_t fails[$]);
    int unsigned rows = phys_rows(kind);
    int unsigned bits = phys_bits(kind);
    int unsigned last_bg = BG_INTRA + num_intra_bg(kind) - 1;
    int unsigned fail_reads = 0;
    int unsigned addr;
    logic [NUM_BG-1:0] selected;
    bit written[];
    bit seen[int unsigned];
    word_t mask;
    word_t expect_word;
    word_t read_word;
    march_op_e op;

    mask = column_mask(0, bits);
    selected = bg_mask;
    for (int unsigned bg = last_bg + 1; bg < NUM_BG; bg++) selected[bg] = 1'b0;
    if (selected == '0) selected[BG_SOLID] = 1'b1;

    for (int unsigned bg = 0; bg <= last_bg; bg++) begin
      if (!selected[bg]) continue;
      written = new[rows];
      foreach (elems[e]) begin
        if (elems[e].pause) begin
          cycle += elems[e].pause_len;
          continue;
        end
        for (int unsigned k = 0; k < rows; k++) begin
          addr = address(kind, row_fast, (elems[e].dir == DIR_DOWN) ? rows - 1 - k : k);
          for (int unsigned o = 0; o < elems[e].num_ops; o++) begin
            op = elems[e].ops[o];
            expect_word = background(BG_W'(bg), kind, addr) ^ {MAX_PHYS_BITS{op[0]}};
            if (op[1]) begin
              sem_write(mem, flist, addr, mask, expect_word, cycle);
              written[addr] = 1'b1;
            end else begin
              read_word = sem_read(mem, flist, addr, cycle);
              if (written[addr] && ((read_word ^ expect_word) & mask) !== '0) begin
                fail_reads++;
                for (int unsigned c = 0; c < bits; c++) begin
                  if (read_word[c] !== expect_word[c] && !seen.exists(addr * 256 + c)) begin
                    seen[addr*256+c] = 1'b1;
                    fails.push_back('{addr, c});
                  end
                end
              end
            end
            cycle++;
          end
        end
      end
    end
    return fail_reads;
  endfunction

  // Fresh array with one fault list: the initialization sweep, then the
  // table; true when a compared read fails
  function automatic bit detects(input fault_q_t flist, input table_t elems,
                                 input arr_type_e kind);
    word_t mem[];
    cell_t fails[$];
    longint unsigned cycle = 0;
    mem = new[phys_rows(kind)];
    restamp(flist, 0);
    void'(run_table(mem, flist, rom_table(ALG_INIT), kind, '0, 1'b0, cycle, fails));
    fails.delete();
    return run_table(mem, flist, elems, kind, '0, 1'b0, cycle, fails) != 0;
  endfunction

endpackage
