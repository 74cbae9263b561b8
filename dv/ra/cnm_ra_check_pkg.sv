// Fault maps and the independent repairability check of the RA testbench
package cnm_ra_check_pkg;
  import cnm_pkg::*;

  typedef logic [MAX_PHYS_BITS-1:0] word_t;

  // Failing cells of one array, one word of failing bits per physical row
  typedef struct {
    arr_type_e kind;
    word_t fails[DAT_PHYS_ROWS];
  } fault_map_t;

  // Fused state the analysis must keep
  typedef struct {
    bit row_valid[NUM_SPARE_ROWS];
    int row[NUM_SPARE_ROWS];
    bit retired[NUM_SPARE_ROWS];
    bit col_valid;
    int col;
    bit spio_retired;
  } fused_t;

  function automatic int main_rows(input arr_type_e t);
    /*verilator no_inline_task*/
    return (t == ARR_DAT || t == ARR_SPARE) ? DAT_ROWS : TAG_ROWS;
  endfunction

  function automatic int spio_index(input arr_type_e t);
    /*verilator no_inline_task*/
    return int'(phys_bits(t)) - 1;
  endfunction

  function automatic int popcount(input word_t w);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    for (int b = 0; b < MAX_PHYS_BITS; b++) n += int'(w[b]);
    return n;
  endfunction

  function automatic int lowest(input word_t w);
    /*verilator no_inline_task*/
    for (int b = 0; b < MAX_PHYS_BITS; b++) if (w[b]) return b;
    return -1;
  endfunction

  function automatic void fused_clear(output fused_t f);
    /*verilator no_inline_task*/
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      f.row_valid[i] = 0;
      f.row[i] = 0;
      f.retired[i] = 0;
    end
    f.col_valid = 0;
    f.col = 0;
    f.spio_retired = 0;
  endfunction

  // Fewest spares (rows plus the spare I/O) of any valid repair that keeps
  // the fused allocations, or -1. For a fixed excluded column the rows that
  // must be replaced are exactly the main rows with a fail in an included
  // column plus the fused rows, and the usable spares are those without a
  // fail in an included column, so we count both for every choice of column.
  function automatic int min_spares(input fault_map_t m, input fused_t f, output int best_col);
    /*verilator no_inline_task*/
    int rows;
    int spio;
    int best;
    int always_need;
    int single_need  [MAX_PHYS_BITS];
    int spare_single [MAX_PHYS_BITS];
    int spare_clean;
    int single_total;
    rows = main_rows(m.kind);
    spio = spio_index(m.kind);
    best = -1;
    best_col = spio;
    always_need = 0;
    single_total = 0;
    spare_clean = 0;
    for (int b = 0; b < MAX_PHYS_BITS; b++) begin
      single_need[b]  = 0;
      spare_single[b] = 0;
    end
    for (int r = 0; r < rows; r++) begin
      bit fused_row;
      int n;
      fused_row = 0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (f.row_valid[i] && !f.retired[i] && f.row[i] == r) fused_row = 1;
      end
      n = (m.fails[r] == '0) ? 0 : $countones(m.fails[r]);
      if (fused_row || n >= 2) begin
        always_need++;
      end else if (n == 1) begin
        single_need[lowest(m.fails[r])]++;
        single_total++;
      end
    end
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      int n;
      if (f.retired[i]) continue;
      n = $countones(m.fails[rows+i]);
      if (n == 0) spare_clean++;
      else if (n == 1) spare_single[lowest(m.fails[rows+i])]++;
    end
    for (int e = 0; e <= spio; e++) begin
      int need;
      int usable;
      int cost;
      if (f.spio_retired && e != spio) continue;
      if (!f.spio_retired && f.col_valid && e != f.col) continue;
      need   = always_need + single_total - single_need[e];
      usable = spare_clean + spare_single[e];
      if (need > usable) continue;
      cost = need + ((e != spio) ? 1 : 0);
      if (best < 0 || cost < best) begin
        best = cost;
        best_col = e;
      end
    end
    return best;
  endfunction

  // Whether an image entry is a valid repair of the map that keeps the fused
  // allocations; why not, in the message
  function automatic bit repair_valid(input fault_map_t m, input fused_t f, input img_entry_t img,
                                      output string why);
    int rows;
    int spio;
    int e;
    word_t keep;
    rows = main_rows(m.kind);
    spio = spio_index(m.kind);
    why = "";
    e = img.col.valid ? int'(img.col.idx) : spio;
    if (img.col.valid && (img.spio_retired || int'(img.col.idx) >= spio)) begin
      why = $sformatf("column entry %0d not usable", img.col.idx);
      return 0;
    end
    if (f.col_valid && !f.spio_retired && e != f.col) begin
      why = $sformatf("fused column %0d dropped", f.col);
      return 0;
    end
    keep = '1;
    keep[e] = 1'b0;
    for (int b = spio + 1; b < MAX_PHYS_BITS; b++) keep[b] = 1'b0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (!img.spare[i].valid) continue;
      if (img.retired[i]) begin
        why = $sformatf("spare %0d retired but valid", i);
        return 0;
      end
      if (int'(img.spare[i].row) >= rows) begin
        why = $sformatf("spare %0d row %0d out of range", i, img.spare[i].row);
        return 0;
      end
      if ((m.fails[rows+i] & keep) != '0) begin
        why = $sformatf("spare %0d in use fails in an included column", i);
        return 0;
      end
      for (int j = i + 1; j < NUM_SPARE_ROWS; j++) begin
        if (img.spare[j].valid && img.spare[j].row == img.spare[i].row) begin
          why = $sformatf("spares %0d and %0d both hold row %0d", i, j, img.spare[i].row);
          return 0;
        end
      end
    end
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      bit kept;
      if (!f.row_valid[i] || f.retired[i]) continue;
      kept = 0;
      for (int j = 0; j < NUM_SPARE_ROWS; j++) begin
        if (img.spare[j].valid && int'(img.spare[j].row) == f.row[i]) kept = 1;
      end
      if (!kept) begin
        why = $sformatf("fused row %0d dropped", f.row[i]);
        return 0;
      end
    end
    for (int r = 0; r < rows; r++) begin
      bit spared;
      if ((m.fails[r] & keep) == '0) continue;
      spared = 0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        if (img.spare[i].valid && int'(img.spare[i].row) == r) spared = 1;
      end
      if (!spared && (m.fails[r] & keep) != '0) begin
        why = $sformatf("row %0d uncovered (fails %h, excluded %0d)", r, m.fails[r], e);
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic int spares_used(input img_entry_t img);
    /*verilator no_inline_task*/
    int n;
    n = img.col.valid ? 1 : 0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) n += img.spare[i].valid ? 1 : 0;
    return n;
  endfunction

  // Whether the fuses hold a spare row for logical row r
  function automatic bit fused_row(input fused_t f, input int r);
    /*verilator no_inline_task*/
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (f.row_valid[i] && !f.retired[i] && f.row[i] == r) return 1;
    end
    return 0;
  endfunction

  // Excluded column of the analysis's choice: fewest spares, then the spare
  // I/O (no column repair), then the lowest column; -1 when none is feasible.
  // Unlike min_spares this needs the tie-breaks, because the repeat-run rule
  // looks for the first run's exact allocations.
  function automatic int chosen_column(input fault_map_t m, input fused_t f);
    /*verilator no_inline_task*/
    int rows;
    int spio;
    int best;
    int best_col;
    rows = main_rows(m.kind);
    spio = spio_index(m.kind);
    best = -1;
    best_col = -1;
    for (int k = 0; k <= spio; k++) begin
      int e;
      int need;
      int usable;
      int cost;
      e = (k == 0) ? spio : k - 1;
      if (f.spio_retired && e != spio) continue;
      if (!f.spio_retired && f.col_valid && e != f.col) continue;
      need = 0;
      for (int r = 0; r < rows; r++) begin
        word_t outside;
        outside = m.fails[r];
        outside[e] = 1'b0;
        if (fused_row(f, r) || outside != '0) need++;
      end
      usable = 0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        word_t outside;
        outside = m.fails[rows+i];
        outside[e] = 1'b0;
        if (!f.retired[i] && outside == '0) usable++;
      end
      if (need > usable) continue;
      cost = need + ((e != spio) ? 1 : 0);
      if (best < 0 || cost < best) begin
        best = cost;
        best_col = e;
      end
    end
    return best_col;
  endfunction

  // One line per failing row, for miss reports
  function automatic void print_map(input fault_map_t m, input string tag);
    int rows;
    rows = main_rows(m.kind);
    $display("%s map type %s", tag, m.kind.name());
    for (int r = 0; r < int'(phys_rows(m.kind)); r++) begin
      if (m.fails[r] != '0) begin
        $display("%s   %s row %0d fails %0d bits, lowest %0d: %h", tag,
                 (r >= rows) ? "spare" : "main", (r >= rows) ? r - rows : r, popcount(m.fails[r]),
                 lowest(m.fails[r]), m.fails[r]);
      end
    end
  endfunction

endpackage
