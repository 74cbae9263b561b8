// Fault injection for the protected arrays, shared by the SRAM models and the reference model
package cnm_fault_pkg;
  import cnm_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // Fault semantics
  //
  // Faults live in the physical coordinates of one array (row 0 to 515 or 0 to
  // 131, column 0 to 128, 104 or 60), never of one macro, so an aggressor in a
  // main row can disturb a victim in a spare row. Every clock cycle in which
  // an array is accessed is one word operation on one physical row: the
  // macros' writes of that cycle are merged into one write with a column mask,
  // and a read returns the whole physical word. The rules below are applied by
  // sem_write and sem_read, which are all the semantics there are: the SRAM
  // models call them on their own storage, and a reference model calls them on
  // a behavioural array of its own to predict what a March test sees.
  //
  // Settling a row applies, in this order:
  //   1. retention: a cell whose last write is at least `cycles` cycles old
  //      takes `value`,
  //   2. state coupling: a victim takes `value` while its aggressor holds
  //      `state`,
  //   3. stuck-at: the cell takes `value` (a whole-column fault does so in
  //      every row), and every cell of a block fault takes its value. A
  //      block covers `rows` rows from `row` and `cols` columns from `col`.
  //      Its value is `value` in every cell, or with `garbage` set a fixed
  //      pseudo-random bit of the cell, which is how a dead macro is
  //      modelled: its outputs never follow the writes.
  //
  // A write of row r with (mask, data):
  //   1. Decoder. A FLT_AF_MAP fault on r sends the access to its other row
  //      instead. Every FLT_AF_MULTI fault on r adds its other row, written
  //      with the same mask and data. The written rows are settled first.
  //   2. Store. The masked bits take the data. A cell with a transition fault
  //      that cannot rise (up = 1) keeps 0 when 1 is written over 0, and one
  //      that cannot fall keeps 1 when 0 is written over 1. Writes over X
  //      succeed. A retention cell that is written restarts its count.
  //   3. Coupling. For every inversion or idempotent coupling fault whose
  //      aggressor was written, a transition of the aggressor from 0 to 1
  //      (up = 1) or 1 to 0 (up = 0) inverts the victim or sets it to
  //      `value`. X is never a transition. Effects come after the store, so a
  //      victim written in the same operation takes the effect, and they are
  //      applied in list order, so the later of two linked faults wins.
  //      Effects never trigger further coupling.
  //   4. The written rows and the rows of victims whose aggressor was written
  //      are settled again.
  //
  // A read of row r settles the decoded row (FLT_AF_MAP applies, FLT_AF_MULTI
  // does not) and returns it. A fault-free access is a plain RAM access.
  //
  // Cycles count rising edges of the macro clock, so a retention fault keeps
  // time only while the clock runs.
  //
  // A low-voltage retention fault (FLT_LV_RETENTION) acts only when the
  // array supply comes back to nominal. If the supply sat at SUPPLY_LOW at
  // `level` or deeper (a higher code) for at least `cycles` cycles in all
  // during the excursion, a cell holding `value` flips to its inverse. Ramp
  // cycles (SUPPLY_MOVING) do not count. With first_only set, the fault is
  // spent once a read finds its cell still flipped, so it shows in the
  // first run of a screen and not in its retest.
  //
  // A fault with a write window (live_until != 0) acts only while its row
  // has taken at least live_from and fewer than live_until writes since the
  // fault was added. That makes a fault that shows in one run only: a March
  // C- run writes every row five times, so a stuck-at with window [0, 6)
  // fails in the first run of an array and is gone in its retest, and one
  // with window [6, 11) fails in the retest only. A transition fault checks
  // the window against the writes before the one it would spoil.

  typedef logic [MAX_PHYS_BITS-1:0] word_t;

  localparam int unsigned NUM_LEVELS = 1 << RET_LEVEL_W;

  typedef enum int unsigned {
    FLT_STUCK_AT,
    FLT_TRANSITION,
    FLT_CF_INV,
    FLT_CF_ID,
    FLT_CF_ST,
    FLT_AF_MAP,
    FLT_AF_MULTI,
    FLT_RETENTION,
    FLT_BLOCK,
    FLT_LV_RETENTION
  } fault_kind_e;

  // Fault record. (row, col) is the faulty cell or the victim, and for a
  // decoder fault row is the addressed row and aggr_row the other row.
  typedef struct {
    fault_kind_e kind;
    int unsigned row;
    int unsigned col;
    int unsigned aggr_row;
    int unsigned aggr_col;
    logic up;  // transition: failing direction; coupling: aggressor transition
    logic state;  // state coupling: aggressor state
    logic value;  // stuck, forced or decayed value
    logic whole_column;  // stuck-at only: every row of col
    longint unsigned cycles;  // retention time
    longint unsigned stamp;  // retention: cycle of the last write of the cell
    int unsigned link;  // linked pair number, 0 when unlinked
    int unsigned live_from;  // write window, see above
    int unsigned live_until;
    int unsigned row_writes;
    int unsigned rows;  // block: rows and columns covered
    int unsigned cols;
    logic garbage;  // block: a fixed pseudo-random value per cell
    int unsigned level;  // low-voltage retention: lowest failing level code
    bit first_only;  // low-voltage retention: spent after its first observed flip
    bit flipped;  // low-voltage retention: the cell holds its flipped value
    bit spent;
  } fault_t;

  typedef fault_t fault_q_t[$];

  // Place of one macro in its array
  typedef struct {
    bit mapped;
    int unsigned id;
    int unsigned row_base;
    int unsigned rows;
    int unsigned col_base;
    int unsigned cols;
  } macro_map_t;

  typedef struct {
    int unsigned id;
    int unsigned row;
    word_t mask;
    word_t data;
    longint unsigned cycle;
  } pending_t;

  // Array state. An array's cells are held here only while it has faults
  // (array_faulty), from the first falling clock edge after its first fault
  // is added to the first one after its faults are cleared.
  word_t cells[NUM_ALL_ARRAYS][];
  fault_q_t faults[NUM_ALL_ARRAYS];
  bit array_faulty[NUM_ALL_ARRAYS];
  int unsigned macros_found[NUM_ALL_ARRAYS];
  pending_t pending[$];
  longint unsigned last_cycle;
  int unsigned next_link = 1;

  // Geometry helpers
  function automatic int unsigned rows_of(input int unsigned id);
    return phys_rows(array_type(ARRAY_ID_W'(id)));
  endfunction

  function automatic int unsigned bits_of(input int unsigned id);
    return phys_bits(array_type(ARRAY_ID_W'(id)));
  endfunction

  function automatic word_t column_mask(input int unsigned base, input int unsigned count);
    word_t mask;
    mask = '0;
    for (int unsigned c = base; c < base + count && c < MAX_PHYS_BITS; c++) mask[c] = 1'b1;
    return mask;
  endfunction

  function automatic bit is_coupling(input fault_kind_e kind);
    return kind inside {FLT_CF_INV, FLT_CF_ID, FLT_CF_ST};
  endfunction

  function automatic bit is_decoder(input fault_kind_e kind);
    return kind inside {FLT_AF_MAP, FLT_AF_MULTI};
  endfunction

  // Semantics on a behavioural array

  function automatic bit live(input fault_t f);
    if (f.spent) return 0;
    return f.live_until == 0 || (f.row_writes >= f.live_from && f.row_writes < f.live_until);
  endfunction

  function automatic int unsigned decode_row(ref fault_q_t flist, input int unsigned row);
    foreach (flist[i]) begin
      if (flist[i].kind == FLT_AF_MAP && flist[i].row == row && live(flist[i])) return flist[i].aggr_row;
    end
    return row;
  endfunction

  function automatic void settle(ref word_t mem[], ref fault_q_t flist, input int unsigned row,
                                 input longint unsigned cycle);
    foreach (flist[i]) begin
      if (!live(flist[i])) continue;
      if (flist[i].kind == FLT_RETENTION && flist[i].row == row &&
          cycle >= flist[i].stamp + flist[i].cycles) begin
        mem[row][flist[i].col] = flist[i].value;
      end
    end
    foreach (flist[i]) begin
      if (!live(flist[i])) continue;
      if (flist[i].kind == FLT_CF_ST && flist[i].row == row &&
          mem[flist[i].aggr_row][flist[i].aggr_col] === flist[i].state) begin
        mem[row][flist[i].col] = flist[i].value;
      end
    end
    foreach (flist[i]) begin
      if (!live(flist[i])) continue;
      if (flist[i].kind == FLT_STUCK_AT && (flist[i].whole_column || flist[i].row == row)) begin
        mem[row][flist[i].col] = flist[i].value;
      end
      if (flist[i].kind == FLT_BLOCK && row >= flist[i].row && row < flist[i].row + flist[i].rows) begin
        for (int unsigned c = flist[i].col; c < flist[i].col + flist[i].cols; c++)
          mem[row][c] = flist[i].garbage ? garbage_bit(row, c) : flist[i].value;
      end
    end
  endfunction

  // Fixed output bit of a dead macro's cell
  function automatic logic garbage_bit(input int unsigned row, input int unsigned col);
    int unsigned h;
    h = (row * 32'h9E37_79B1) ^ (col * 32'h85EB_CA77);
    h ^= h >> 15;
    return h[3];
  endfunction

  function automatic void sem_write(ref word_t mem[], ref fault_q_t flist, input int unsigned row,
                                    input word_t mask, input word_t data,
                                    input longint unsigned cycle);
    int unsigned written[$];
    int unsigned touched[$];
    word_t old_words[$];
    word_t new_words[$];
    word_t word;
    int found[$];
    int unsigned k;
    logic rise;
    logic fall;

    if (flist.size() == 0) begin
      mem[row] = (mem[row] & ~mask) | (data & mask);
      return;
    end

    // Decoder
    written.push_back(decode_row(flist, row));
    foreach (flist[i]) begin
      if (flist[i].kind == FLT_AF_MULTI && flist[i].row == row && live(flist[i])) begin
        found = written.find_first_index(x) with (x == flist[i].aggr_row);
        if (found.size() == 0) written.push_back(flist[i].aggr_row);
      end
    end
    foreach (written[w]) begin
      settle(mem, flist, written[w], cycle);
      old_words.push_back(mem[written[w]]);
    end

    // Store
    foreach (written[w]) begin
      word = (old_words[w] & ~mask) | (data & mask);
      foreach (flist[i]) begin
        if (flist[i].row != written[w] || !mask[flist[i].col]) continue;
        if (flist[i].kind == FLT_TRANSITION && live(flist[i])) begin
          if (flist[i].up && word[flist[i].col] === 1'b1 && old_words[w][flist[i].col] === 1'b0)
            word[flist[i].col] = 1'b0;
          if (!flist[i].up && word[flist[i].col] === 1'b0 && old_words[w][flist[i].col] === 1'b1)
            word[flist[i].col] = 1'b1;
        end
        if (flist[i].kind == FLT_RETENTION) flist[i].stamp = cycle;
        if (flist[i].kind == FLT_LV_RETENTION) flist[i].flipped = 0;
      end
      mem[written[w]] = word;
      new_words.push_back(word);
    end
    foreach (flist[i]) begin
      found = written.find_first_index(x) with (x == flist[i].row);
      if (found.size() != 0) flist[i].row_writes++;
    end

    // Coupling
    foreach (flist[i]) begin
      if (!is_coupling(flist[i].kind) || !mask[flist[i].aggr_col] || !live(flist[i])) continue;
      found = written.find_first_index(x) with (x == flist[i].aggr_row);
      if (found.size() == 0) continue;
      k = found[0];
      touched.push_back(flist[i].row);
      rise = old_words[k][flist[i].aggr_col] === 1'b0 && new_words[k][flist[i].aggr_col] === 1'b1;
      fall = old_words[k][flist[i].aggr_col] === 1'b1 && new_words[k][flist[i].aggr_col] === 1'b0;
      if (flist[i].kind == FLT_CF_ST || !(flist[i].up ? rise : fall)) continue;
      if (flist[i].kind == FLT_CF_INV) mem[flist[i].row][flist[i].col] = ~mem[flist[i].row][flist[i].col];
      else mem[flist[i].row][flist[i].col] = flist[i].value;
    end

    foreach (written[w]) settle(mem, flist, written[w], cycle);
    foreach (touched[t]) settle(mem, flist, touched[t], cycle);
  endfunction

  function automatic word_t sem_read(ref word_t mem[], ref fault_q_t flist, input int unsigned row,
                                     input longint unsigned cycle);
    int unsigned target;
    if (flist.size() == 0) return mem[row];
    target = decode_row(flist, row);
    settle(mem, flist, target, cycle);
    foreach (flist[i]) begin
      if (flist[i].kind == FLT_LV_RETENTION && flist[i].row == target && flist[i].flipped &&
          flist[i].first_only)
        flist[i].spent = 1;
    end
    return mem[target];
  endfunction

  // Supply excursion ending now. low_cycles[l] holds the cycles the supply
  // spent at SUPPLY_LOW with level code l. Returns the number of cells flipped.
  function automatic int unsigned sem_excursion(ref word_t mem[], ref fault_q_t flist,
                                                input longint unsigned low_cycles[NUM_LEVELS]);
    longint unsigned exposure;
    int unsigned flips;
    flips = 0;
    foreach (flist[i]) begin
      if (flist[i].kind != FLT_LV_RETENTION || !live(flist[i])) continue;
      exposure = 0;
      for (int unsigned l = flist[i].level; l < NUM_LEVELS; l++) exposure += low_cycles[l];
      if (exposure < flist[i].cycles) continue;
      if (mem[flist[i].row][flist[i].col] !== flist[i].value) continue;
      mem[flist[i].row][flist[i].col] = ~flist[i].value;
      flist[i].flipped = 1;
      flips++;
    end
    return flips;
  endfunction

  // Start the retention counts of a copied fault list at a cycle of the
  // caller's own time base
  function automatic void restamp(ref fault_q_t flist, input longint unsigned cycle);
    foreach (flist[i]) flist[i].stamp = cycle;
  endfunction

  // Fault list

  function automatic string fault_string(input fault_t f);
    if (f.live_until == 0) return plain_fault_string(f);
    return $sformatf("%s while row writes in [%0d, %0d)", plain_fault_string(f), f.live_from,
                     f.live_until);
  endfunction

  function automatic string plain_fault_string(input fault_t f);
    /*verilator no_inline_task*/
    case (f.kind)
      FLT_STUCK_AT:
        if (f.whole_column) return $sformatf("SA%0d column %0d", f.value, f.col);
        else return $sformatf("SA%0d (%0d,%0d)", f.value, f.row, f.col);
      FLT_TRANSITION: return $sformatf("TF%s (%0d,%0d)", f.up ? "up" : "down", f.row, f.col);
      FLT_CF_INV:
        return $sformatf("CFin <%s;~> (%0d,%0d)->(%0d,%0d)%s", f.up ? "up" : "down", f.aggr_row,
                         f.aggr_col, f.row, f.col, f.link != 0 ? $sformatf(" link %0d", f.link) : "");
      FLT_CF_ID:
        return $sformatf("CFid <%s;%0d> (%0d,%0d)->(%0d,%0d)%s", f.up ? "up" : "down", f.value,
                         f.aggr_row, f.aggr_col, f.row, f.col,
                         f.link != 0 ? $sformatf(" link %0d", f.link) : "");
      FLT_CF_ST:
        return $sformatf("CFst <%0d;%0d> (%0d,%0d)->(%0d,%0d)%s", f.state, f.value, f.aggr_row,
                         f.aggr_col, f.row, f.col,
                         f.link != 0 ? $sformatf(" link %0d", f.link) : "");
      FLT_AF_MAP: return $sformatf("AF row %0d reaches row %0d", f.row, f.aggr_row);
      FLT_AF_MULTI: return $sformatf("AF row %0d also writes row %0d", f.row, f.aggr_row);
      FLT_LV_RETENTION:
        return $sformatf("LV-DRF%0d (%0d,%0d) at level %0d after %0d low cycles%s", f.value, f.row,
                         f.col, f.level, f.cycles, f.first_only ? ", first screen only" : "");
      FLT_BLOCK:
        return $sformatf("block rows %0d to %0d, columns %0d to %0d %s", f.row, f.row + f.rows - 1,
                         f.col, f.col + f.cols - 1,
                         f.garbage ? "garbage" : $sformatf("stuck at %0d", f.value));
      default:
        return $sformatf("DRF%0d (%0d,%0d) after %0d cycles", f.value, f.row, f.col, f.cycles);
    endcase
  endfunction

  function automatic bit cell_ok(input int unsigned id, input int unsigned row,
                                 input int unsigned col);
    /*verilator no_inline_task*/
    return row < rows_of(id) && col < bits_of(id);
  endfunction

  function automatic fault_t new_fault(input fault_kind_e kind);
    /*verilator no_inline_task*/
    fault_t f;
    f.kind = kind;
    f.row = 0;
    f.col = 0;
    f.aggr_row = 0;
    f.aggr_col = 0;
    f.up = 1'b0;
    f.state = 1'b0;
    f.value = 1'b0;
    f.whole_column = 1'b0;
    f.cycles = 0;
    f.stamp = 0;
    f.link = 0;
    f.live_from = 0;
    f.live_until = 0;
    f.row_writes = 0;
    f.rows = 1;
    f.cols = 1;
    f.garbage = 1'b0;
    f.level = 0;
    f.first_only = 1'b0;
    f.flipped = 1'b0;
    f.spent = 1'b0;
    return f;
  endfunction

  // Adds one fault; returns 0 and reports an error for impossible coordinates
  function automatic bit add_fault(input int unsigned id, input fault_t f);
    bit ok;
    if (id >= NUM_ALL_ARRAYS) begin
      $error("cnm_fault_pkg: no array %0d", id);
      return 0;
    end
    commit();
    ok = cell_ok(id, f.whole_column ? 0 : f.row, is_decoder(f.kind) ? 0 : f.col);
    if (is_coupling(f.kind) || is_decoder(f.kind)) ok &= cell_ok(id, f.aggr_row, 0);
    if (is_coupling(f.kind)) begin
      ok &= cell_ok(id, f.aggr_row, f.aggr_col);
      ok &= !(f.aggr_row == f.row && f.aggr_col == f.col);
    end
    if (is_decoder(f.kind)) ok &= f.aggr_row != f.row;
    if (f.kind == FLT_RETENTION) ok &= f.cycles != 0;
    if (f.kind == FLT_LV_RETENTION) ok &= f.level < NUM_LEVELS && f.live_until == 0;
    if (f.kind == FLT_BLOCK)
      ok &= f.rows != 0 && f.cols != 0 && f.row + f.rows <= rows_of(id) &&
          f.col + f.cols <= bits_of(id);
    if (f.live_until != 0) ok &= f.live_from < f.live_until && !f.whole_column;
    if (!ok) begin
      $error("cnm_fault_pkg: array %0d cannot hold %s", id, fault_string(f));
      return 0;
    end
    f.stamp = last_cycle;
    f.row_writes = 0;
    f.flipped = 0;
    f.spent = 0;
    faults[id].push_back(f);
    array_faulty[id] = 1'b1;
    return 1;
  endfunction

  function automatic bit add_stuck_at(input int unsigned id, input int unsigned row,
                                      input int unsigned col, input logic value);
    fault_t f = new_fault(FLT_STUCK_AT);
    f.row = row;
    f.col = col;
    f.value = value;
    return add_fault(id, f);
  endfunction

  function automatic bit add_stuck_column(input int unsigned id, input int unsigned col,
                                          input logic value);
    fault_t f = new_fault(FLT_STUCK_AT);
    f.col = col;
    f.value = value;
    f.whole_column = 1'b1;
    return add_fault(id, f);
  endfunction

  // up = 1: the cell cannot rise; up = 0: it cannot fall
  function automatic bit add_transition(input int unsigned id, input int unsigned row,
                                        input int unsigned col, input logic up);
    fault_t f = new_fault(FLT_TRANSITION);
    f.row = row;
    f.col = col;
    f.up = up;
    return add_fault(id, f);
  endfunction

  function automatic fault_t coupling(input fault_kind_e kind, input int unsigned aggr_row,
                                      input int unsigned aggr_col, input logic trigger,
                                      input int unsigned row, input int unsigned col,
                                      input logic value);
    fault_t f = new_fault(kind);
    f.aggr_row = aggr_row;
    f.aggr_col = aggr_col;
    f.row = row;
    f.col = col;
    f.value = value;
    if (kind == FLT_CF_ST) f.state = trigger;
    else f.up = trigger;
    return f;
  endfunction

  function automatic bit add_cf_inv(input int unsigned id, input int unsigned aggr_row,
                                    input int unsigned aggr_col, input logic up,
                                    input int unsigned row, input int unsigned col);
    return add_fault(id, coupling(FLT_CF_INV, aggr_row, aggr_col, up, row, col, 1'b0));
  endfunction

  function automatic bit add_cf_id(input int unsigned id, input int unsigned aggr_row,
                                   input int unsigned aggr_col, input logic up,
                                   input int unsigned row, input int unsigned col,
                                   input logic value);
    return add_fault(id, coupling(FLT_CF_ID, aggr_row, aggr_col, up, row, col, value));
  endfunction

  function automatic bit add_cf_st(input int unsigned id, input int unsigned aggr_row,
                                   input int unsigned aggr_col, input logic state,
                                   input int unsigned row, input int unsigned col,
                                   input logic value);
    return add_fault(id, coupling(FLT_CF_ST, aggr_row, aggr_col, state, row, col, value));
  endfunction

  // Two coupling faults on one victim; the second is applied after the first
  function automatic bit add_linked(input int unsigned id, input fault_t first,
                                    input fault_t second);
    if (!is_coupling(first.kind) || !is_coupling(second.kind) || first.row != second.row ||
        first.col != second.col) begin
      $error("cnm_fault_pkg: a linked pair needs two coupling faults on one victim");
      return 0;
    end
    first.link = next_link;
    second.link = next_link;
    next_link++;
    return add_fault(id, first) && add_fault(id, second);
  endfunction

  function automatic bit add_af_map(input int unsigned id, input int unsigned row,
                                    input int unsigned other_row);
    fault_t f = new_fault(FLT_AF_MAP);
    f.row = row;
    f.aggr_row = other_row;
    return add_fault(id, f);
  endfunction

  function automatic bit add_af_multi(input int unsigned id, input int unsigned row,
                                      input int unsigned other_row);
    fault_t f = new_fault(FLT_AF_MULTI);
    f.row = row;
    f.aggr_row = other_row;
    return add_fault(id, f);
  endfunction

  function automatic bit add_retention(input int unsigned id, input int unsigned row,
                                       input int unsigned col, input logic value,
                                       input longint unsigned cycles);
    fault_t f = new_fault(FLT_RETENTION);
    f.row = row;
    f.col = col;
    f.value = value;
    f.cycles = cycles;
    return add_fault(id, f);
  endfunction

  // A cell that loses `value` after `cycles` cycles at supply level `level`
  // or deeper
  function automatic bit add_lv_retention(input int unsigned id, input int unsigned row,
                                          input int unsigned col, input logic value,
                                          input int unsigned level,
                                          input longint unsigned cycles,
                                          input bit first_only = 1'b0);
    fault_t f = new_fault(FLT_LV_RETENTION);
    f.row = row;
    f.col = col;
    f.value = value;
    f.level = level;
    f.cycles = cycles;
    f.first_only = first_only;
    return add_fault(id, f);
  endfunction

  // A stuck-at that acts only within a window of writes of its row
  function automatic bit add_windowed_stuck_at(input int unsigned id, input int unsigned row,
                                               input int unsigned col, input logic value,
                                               input int unsigned live_from,
                                               input int unsigned live_until);
    fault_t f = new_fault(FLT_STUCK_AT);
    f.row = row;
    f.col = col;
    f.value = value;
    f.live_from = live_from;
    f.live_until = live_until;
    return add_fault(id, f);
  endfunction

  // A cluster: every cell of `rows` rows from `row` and `cols` columns from
  // `col` stuck at `value`
  function automatic bit add_block(input int unsigned id, input int unsigned row,
                                   input int unsigned rows, input int unsigned col,
                                   input int unsigned cols, input logic value);
    fault_t f = new_fault(FLT_BLOCK);
    f.row = row;
    f.rows = rows;
    f.col = col;
    f.cols = cols;
    f.value = value;
    return add_fault(id, f);
  endfunction

  // Place of macro m of an array in its physical rows and columns. A data
  // or spare array has 0 and 1 for the two main macros (rows 0 to 255 and
  // 256 to 511), 2 for the one of bit 128 and 3 to 5 for the three of the
  // spare rows. A tag or snoop-filter array has its one macro, 0.
  function automatic bit macro_region(input int unsigned id, input int unsigned m,
                                      output int unsigned row, output int unsigned rows,
                                      output int unsigned col, output int unsigned cols);
    row = 0;
    rows = rows_of(id);
    col = 0;
    cols = bits_of(id);
    if (array_type(ARRAY_ID_W'(id)) inside {ARR_TAG, ARR_SF}) return m == 0;
    case (m)
      0: begin
        rows = 256;
        cols = DAT_BITS;
      end
      1: begin
        row = 256;
        rows = 256;
        cols = DAT_BITS;
      end
      2: begin
        rows = DAT_ROWS;
        col = DAT_BITS;
        cols = 1;
      end
      3, 4, 5: begin
        row = DAT_ROWS;
        rows = NUM_SPARE_ROWS;
        col = 46 * (m - 3);
        cols = (m == 5) ? DAT_PHYS_BITS - 92 : 46;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // A dead macro: its outputs hold a fixed pseudo-random word per row, or
  // `value` in every bit with `garbage` clear, whatever is written
  function automatic bit add_dead_macro(input int unsigned id, input int unsigned m,
                                        input bit garbage = 1'b1, input logic value = 1'b0);
    fault_t f = new_fault(FLT_BLOCK);
    if (!macro_region(id, m, f.row, f.rows, f.col, f.cols)) begin
      $error("cnm_fault_pkg: array %0d has no macro %0d", id, m);
      return 0;
    end
    f.garbage = garbage;
    f.value = value;
    return add_fault(id, f);
  endfunction

  function automatic void clear_faults(input int unsigned id);
    commit();
    faults[id].delete();
    array_faulty[id] = 1'b0;
  endfunction

  function automatic void clear_all_faults();
    commit();
    foreach (faults[id]) begin
      faults[id].delete();
      array_faulty[id] = 1'b0;
    end
  endfunction

  // A copy of the fault list of one array
  function automatic fault_q_t get_faults(input int unsigned id);
    return faults[id];
  endfunction

  function automatic int unsigned num_faulty_arrays();
    int unsigned count = 0;
    foreach (faults[id]) if (faults[id].size() != 0) count++;
    return count;
  endfunction

  function automatic void print_faults(input int unsigned id);
    for (int i = 0; i < faults[id].size(); i++) begin
      $display("  array %0d: %s", id, fault_string(faults[id][i]));
    end
  endfunction

  // Stored word of a faulty array, without settling; for checks only
  function automatic word_t peek_word(input int unsigned id, input int unsigned row);
    commit();
    if (cells[id].size() == 0) return 'x;
    return cells[id][row];
  endfunction

  // Macro interface

  function automatic void allocate(input int unsigned id);
    if (cells[id].size() == 0) cells[id] = new[rows_of(id)];
  endfunction

  // Index in "<prefix>[N]", or -1
  function automatic int index_of(input string part, input string prefix);
    string digits;
    if (part.len() <= prefix.len() + 1) return -1;
    if (part.substr(0, prefix.len() - 1) != prefix) return -1;
    if (part.getc(prefix.len()) != "[" || part.getc(part.len() - 1) != "]") return -1;
    digits = part.substr(prefix.len() + 1, part.len() - 2);
    foreach (digits[i]) if (digits[i] < "0" || digits[i] > "9") return -1;
    return digits.atoi();
  endfunction

  function automatic bit has_spare(input string part);
    for (int i = 0; i + 5 <= part.len(); i++) if (part.substr(i, i + 4) == "spare") return 1;
    return 0;
  endfunction

  // Index of a spare array's collar level, "<name with spare>[p]", or -1.
  // The data arrays' spare-row macros (g_spare[k] inside u_ram) never reach
  // this, because it is asked only for the levels above u_collar.
  function automatic int spare_array_index(input string part);
    int bracket;
    string name;
    bracket = -1;
    for (int i = 0; i < part.len(); i++) if (part.getc(i) == "[") begin
      bracket = i;
      break;
    end
    if (bracket <= 0) return -1;
    name = part.substr(0, bracket - 1);
    if (has_spare(name)) return index_of(part, name);
    return -1;
  endfunction

  // Finds the place of a macro from its hierarchical name. Anything outside
  // <..>.g_{dat,tag,sf}[s].u_collar.u_ram.<..> or a spare array's collar
  // (g_spare[p].u_spare.u_collar.u_ram.<..> or
  // g_pair[p].u_pair.u_spare.u_collar.u_ram.<..>) is a plain RAM.
  function automatic macro_map_t find_place(input string path, input string macro);
    macro_map_t map;
    string parts[$];
    int start;
    int pair_base;
    int bank;
    int slot;
    int spare;
    int level;
    arr_type_e kind;
    string role;

    map.mapped = 0;
    map.id = 0;
    map.row_base = 0;
    map.rows = 0;
    map.col_base = 0;
    map.cols = 0;

    start = 0;
    for (int i = 0; i <= path.len(); i++) begin
      if (i == path.len() || path.getc(i) == ".") begin
        parts.push_back(path.substr(start, i - 1));
        start = i + 1;
      end
    end

    // Type slot, u_collar, u_ram, then the role. The bank comes from a
    // g_bank[b].u_bank_port just above, counted from the first bank of a
    // g_pair[p].u_pair above that; a bank port tested alone is bank 0.
    pair_base = 0;
    bank = 0;
    slot = -1;
    spare = -1;
    level = 0;
    role = "";
    for (int i = 0; i < parts.size(); i++) begin
      if (level < 3) begin
        if (i + 1 < parts.size() && index_of(parts[i], "g_pair") >= 0 &&
            parts[i+1] == "u_pair") begin
          pair_base = 2 * index_of(parts[i], "g_pair");
        end
        if (i + 1 < parts.size() && index_of(parts[i], "g_bank") >= 0 &&
            parts[i+1] == "u_bank_port") begin
          bank = pair_base + index_of(parts[i], "g_bank");
        end
        if (i + 2 < parts.size() && parts[i+1] == "u_collar" && parts[i+2] == "u_ram") begin
          level = 3;
          if (index_of(parts[i], "g_dat") >= 0) begin
            kind = ARR_DAT;
            slot = index_of(parts[i], "g_dat");
          end else if (index_of(parts[i], "g_tag") >= 0) begin
            kind = ARR_TAG;
            slot = index_of(parts[i], "g_tag");
          end else if (index_of(parts[i], "g_sf") >= 0) begin
            kind = ARR_SF;
            slot = index_of(parts[i], "g_sf");
          end else if (spare_array_index(parts[i]) >= 0) begin
            kind = ARR_SPARE;
            slot = spare_array_index(parts[i]);
          end else if (i > 0 && has_spare(parts[i]) && spare_array_index(parts[i-1]) >= 0) begin
            // g_spare[p].u_spare.u_collar: the index sits one level up
            kind = ARR_SPARE;
            slot = spare_array_index(parts[i-1]);
          end else if (i > 1 && has_spare(parts[i]) && parts[i-1] == "u_pair" &&
                       index_of(parts[i-2], "g_pair") >= 0) begin
            // g_pair[p].u_pair.u_spare.u_collar: the pair is the spare's index
            kind = ARR_SPARE;
            slot = index_of(parts[i-2], "g_pair");
          end else begin
            level = 0;
          end
          if (level == 3) i += 2;
        end
      end else if (role == "") begin
        if (parts[i] inside {"u_main_lo", "u_main_hi", "u_main_top", "u_main"}) role = parts[i];
        else if (index_of(parts[i], "g_spare") >= 0) begin
          spare = index_of(parts[i], "g_spare");
          role = "g_spare";
        end
      end
    end
    if (level < 3) return map;

    case (kind)
      ARR_DAT, ARR_SPARE: begin
        if (kind == ARR_DAT && (bank >= NUM_BANKS || slot >= NUM_WAYS)) role = "";
        if (kind == ARR_SPARE && slot >= NUM_SPARE_ARRAYS) role = "";
        map.id = (kind == ARR_SPARE) ? SPARE_ID_BASE + slot : bank * NUM_WAYS + slot;
        if (role == "u_main_lo" && macro == "fakeram_256x128") begin
          map.rows = 256;
          map.cols = DAT_BITS;
        end else if (role == "u_main_hi" && macro == "fakeram_256x128") begin
          map.row_base = 256;
          map.rows = 256;
          map.cols = DAT_BITS;
        end else if (role == "u_main_top" && macro == "fakeram_512x8") begin
          map.rows = DAT_ROWS;
          map.col_base = DAT_BITS;
          map.cols = 1;
        end else if (role == "g_spare" && spare < 3 && macro == "fakeram_32x46") begin
          map.row_base = DAT_ROWS;
          map.rows = NUM_SPARE_ROWS;
          map.col_base = 46 * spare;
          map.cols = (46 * spare + 46 > DAT_PHYS_BITS) ? DAT_PHYS_BITS - 46 * spare : 46;
        end
      end
      ARR_TAG: begin
        map.id = TAG_ID_BASE + bank * TAGS_PER_BANK + slot;
        if (role == "u_main" && macro == "fakeram_256x128" && bank < NUM_BANKS &&
            slot < TAGS_PER_BANK) begin
          map.rows = TAG_PHYS_ROWS;
          map.cols = TAG_PHYS_BITS;
        end
      end
      default: begin
        map.id = SF_ID_BASE + bank * SFS_PER_BANK + slot;
        if (role == "u_main" && macro == "fakeram_256x64" && bank < NUM_BANKS &&
            slot < SFS_PER_BANK) begin
          map.rows = SF_PHYS_ROWS;
          map.cols = SF_PHYS_BITS;
        end
      end
    endcase

    if (map.rows == 0) begin
      $error("cnm_fault_pkg: %s (%s) sits in an array collar but fits no place of it", path,
             macro);
      return map;
    end
    map.mapped = 1;
    return map;
  endfunction

  // Array supply
  // The power-controller model calls supply_change at a rising clock edge
  // whenever the supply of the cache arrays changes. Every access of a cache
  // array's macro while the supply is not nominal is reported and counted.
  typedef enum int {
    SUPPLY_NOMINAL,
    SUPPLY_MOVING,
    SUPPLY_LOW
  } supply_e;

  realtime supply_clock_period = 2.5ns;
  supply_e supply_state = SUPPLY_NOMINAL;
  int unsigned supply_level = 0;
  realtime supply_since = 0;
  longint unsigned excursion_low[NUM_LEVELS];
  int unsigned off_nominal_accesses = 0;
  realtime last_access_time = 0;  // edge that took the latest cache array access
  int unsigned excursions = 0;
  int unsigned lv_flips = 0;

  function automatic longint unsigned supply_cycles(input realtime from, input realtime to);
    return longint'((to - from) / supply_clock_period + 0.5);
  endfunction

  function automatic void supply_change(input supply_e state, input int unsigned level);
    realtime now = $realtime;
    if (state == supply_state && level == supply_level) return;
    if (supply_state == SUPPLY_LOW && supply_level < NUM_LEVELS)
      excursion_low[supply_level] += supply_cycles(supply_since, now);
    if (supply_state == SUPPLY_NOMINAL && state != SUPPLY_NOMINAL) begin
      foreach (excursion_low[l]) excursion_low[l] = 0;
    end
    if (supply_state != SUPPLY_NOMINAL && state == SUPPLY_NOMINAL) begin
      commit();
      excursions++;
      for (int unsigned id = 0; id < NUM_ALL_ARRAYS; id++) begin
        if (faults[id].size() == 0 || cells[id].size() == 0) continue;
        lv_flips += sem_excursion(cells[id], faults[id], excursion_low);
      end
    end
    supply_state = state;
    supply_level = level;
    supply_since = now;
  endfunction

  function automatic void supply_reset_counts();
    off_nominal_accesses = 0;
    excursions = 0;
    lv_flips = 0;
  endfunction

  // Every macro model, by instance path
  macro_map_t places[string];

  // Number of arrays whose every macro model has registered
  function automatic int unsigned arrays_registered();
    int unsigned count = 0;
    for (int unsigned id = 0; id < NUM_ALL_ARRAYS; id++) begin
      if (macros_found[id] == ((array_type(ARRAY_ID_W'(id)) inside {ARR_DAT, ARR_SPARE}) ? 6 : 1))
        count++;
    end
    return count;
  endfunction

  // Arrays accessed together, as seen at the macros: runs of active cycles
  // with the same set of arrays, kept while activity_on is set. A session of
  // a March run shows as one run whose length is its operation count. Idle
  // cycles between two runs with the same set do not split them.
  typedef bit [NUM_ALL_ARRAYS-1:0] id_set_t;

  typedef struct {
    id_set_t ids;
    longint unsigned cycles;
  } activity_t;

  activity_t activity[$];
  bit activity_on = 1'b0;
  id_set_t cycle_set = '0;
  realtime cycle_time = 0;

  function automatic void activity_close_cycle();
    if (cycle_set == '0) return;
    if (activity.size() != 0 && activity[$].ids == cycle_set) activity[$].cycles++;
    else activity.push_back('{cycle_set, 1});
    cycle_set = '0;
  endfunction

  function automatic void activity_start();
    activity.delete();
    cycle_set = '0;
    activity_on = 1'b1;
  endfunction

  // Accesses at `cutoff` or later are left out, so that functional traffic
  // right after a flow does not join its last session
  function automatic void activity_stop(input realtime cutoff);
    if (cycle_time < cutoff) activity_close_cycle();
    cycle_set = '0;
    activity_on = 1'b0;
  endfunction

  // Operations of one watched array as its macros see them, one per rising
  // edge at which any of them is enabled, for the online monitor
  typedef struct {
    realtime at;
    int unsigned row;
    bit write;
  } array_op_t;

  int watch_id = -1;
  array_op_t watch_ops[$];

  // Macro pins of the arrays marked in pins_wanted, merged per array into
  // one operation at each falling edge, where they hold what the next rising
  // edge takes. A reader takes the sample at the rising edge and clears it.
  typedef struct packed {
    logic valid;
    logic write;
    logic unknown;  // an X on an enable or address
    logic mixed;  // read and write in one cycle
    logic two_rows;  // macros of one array on different rows
    logic [9:0] row;
    word_t covered;
    word_t data;
  } pin_sample_t;

  bit pins_wanted[NUM_ALL_ARRAYS];
  pin_sample_t pin_sample[NUM_ALL_ARRAYS];

  // Entry points of the macro models. They sit in a class so that a
  // simulator that copies functions into every caller builds them once.
  class macro_port;

    static function macro_map_t register(input string path, input string macro);
      macro_map_t map = find_place(path, macro);
      places[path] = map;
      if (map.mapped) begin
        macros_found[map.id]++;
        allocate(map.id);
      end
      return map;
    endfunction

    static function void write(input macro_map_t map, input logic [127:0] addr,
                               input logic [127:0] data, input longint unsigned cycle);
      word_t mask;
      word_t word;
      int unsigned row;
      int found[$];
      if (cycle > last_cycle) last_cycle = cycle;
      if ($isunknown(addr) || addr >= map.rows) return;
      row = map.row_base + int'(addr);
      mask = column_mask(map.col_base, map.cols);
      word = word_t'(data) << map.col_base;
      found = pending.find_first_index(p) with (p.id == map.id && p.row == row);
      if (found.size() != 0) begin
        pending[found[0]].mask |= mask;
        pending[found[0]].data = (pending[found[0]].data & ~mask) | (word & mask);
      end else begin
        pending.push_back('{map.id, row, mask, word & mask, cycle});
      end
    endfunction

    // Local word with the array's bits put in
    static function logic [127:0] read(input macro_map_t map, input logic [127:0] addr,
                                       input logic [127:0] local_word,
                                       input longint unsigned cycle);
      word_t word;
      logic [127:0] result;
      if (cycle > last_cycle) last_cycle = cycle;
      if ($isunknown(addr)) return 'x;
      if (addr >= map.rows) return local_word;
      word = sem_read(cells[map.id], faults[map.id], map.row_base + int'(addr), cycle);
      result = local_word;
      for (int unsigned c = 0; c < map.cols; c++) result[c] = word[map.col_base+c];
      return result;
    endfunction

    // Moving an array's bits between a macro and the package
    static function void store(input macro_map_t map, input int unsigned addr,
                               input logic [127:0] local_word);
      if (addr >= map.rows) return;
      for (int unsigned c = 0; c < map.cols; c++) begin
        cells[map.id][map.row_base+addr][map.col_base+c] = local_word[c];
      end
    endfunction

    static function logic [127:0] fetch(input macro_map_t map, input int unsigned addr,
                                        input logic [127:0] local_word);
      logic [127:0] result = local_word;
      if (addr >= map.rows) return result;
      for (int unsigned c = 0; c < map.cols; c++) begin
        result[c] = cells[map.id][map.row_base+addr][map.col_base+c];
      end
      return result;
    endfunction

    // Any access of a macro of an array at a rising edge
    static function void note(input macro_map_t map, input logic write, input logic [127:0] addr);
      if (map.mapped) last_access_time = $realtime;
      if (map.mapped && int'(map.id) == watch_id && !$isunknown({write, addr}) && addr < map.rows &&
          (watch_ops.size() == 0 || watch_ops[$].at != $realtime))
        watch_ops.push_back('{$realtime, map.row_base + int'(addr), write});
      if (!activity_on || !map.mapped) return;
      if ($realtime != cycle_time) begin
        activity_close_cycle();
        cycle_time = $realtime;
      end
      cycle_set[map.id] = 1'b1;
    endfunction

    // A chip enable that is not low while the supply is away from nominal.
    // An unknown enable counts, because it may be an access.
    static function void supply_check(input macro_map_t map, input logic ce, input logic we,
                                      input logic [127:0] addr);
      if (!map.mapped || ce === 1'b0 || supply_state == SUPPLY_NOMINAL) return;
      off_nominal_accesses++;
      $error("cnm_fault_pkg: array %0d accessed (ce %b we %b row %0h) with the supply %s at level %0d",
             map.id, ce, we, addr, supply_state.name(), supply_level);
    endfunction

    static function void pins(input macro_map_t map, input logic ce, input logic we,
                              input logic [127:0] addr, input logic [127:0] wd);
      pin_pkg_merge(map, ce, we, addr, wd);
    endfunction

    // Applies the writes of the last clock edge, merged per row
    static function void commit();
      foreach (pending[p]) begin
        sem_write(cells[pending[p].id], faults[pending[p].id], pending[p].row, pending[p].mask,
                  pending[p].data, pending[p].cycle);
      end
      pending.delete();
    endfunction

  endclass

  function automatic void commit();
    macro_port::commit();
  endfunction

  function automatic void pin_pkg_merge(input macro_map_t map, input logic ce, input logic we,
                                        input logic [127:0] addr, input logic [127:0] wd);
    pin_sample_t op;
    int unsigned row;
    if (ce === 1'b0) return;
    op = pin_sample[map.id];
    if (ce !== 1'b1 || $isunknown(we) || $isunknown(addr)) begin
      op.unknown = 1'b1;
    end else begin
      row = map.row_base + int'(addr);
      if (!op.valid) begin
        op.valid = 1'b1;
        op.write = we;
        op.row = 10'(row);
      end else begin
        if (op.write != we) op.mixed = 1'b1;
        if (int'(op.row) != row) op.two_rows = 1'b1;
      end
      for (int unsigned c = 0; c < map.cols; c++) begin
        op.covered[map.col_base+c] = 1'b1;
        op.data[map.col_base+c] = wd[c];
      end
    end
    pin_sample[map.id] = op;
  endfunction

  // Takes and clears the pin sample of an array
  function automatic pin_sample_t take_pins(input int unsigned id);
    pin_sample_t op;
    op = pin_sample[id];
    pin_sample[id] = '0;
    return op;
  endfunction

  // Fault populations

  int unsigned rng_state = 1;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

  // xorshift32, so a seed draws the same population in every simulator
  function automatic int unsigned rng_below(input int unsigned limit);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return (limit == 0) ? 0 : rng_state % limit;
  endfunction

  function automatic int unsigned rng_other(input int unsigned limit, input int unsigned not_this);
    int unsigned pick;
    do pick = rng_below(limit); while (pick == not_this);
    return pick;
  endfunction

  // One faulty cell of a random class whose failing cell is (row, col); a
  // coupling aggressor goes to a cell in another row
  function automatic void add_random_cell_fault(input int unsigned id, input int unsigned row,
                                                input int unsigned col);
    int unsigned rows = rows_of(id);
    int unsigned bits = bits_of(id);
    int unsigned aggr_row = rng_other(rows, row);
    int unsigned aggr_col = rng_below(bits);
    fault_t first;
    fault_t second;
    case (rng_below(8))
      0, 1: void'(add_stuck_at(id, row, col, 1'(rng_below(2))));
      2: void'(add_transition(id, row, col, 1'(rng_below(2))));
      3: void'(add_cf_inv(id, aggr_row, aggr_col, 1'(rng_below(2)), row, col));
      4: void'(add_cf_id(id, aggr_row, aggr_col, 1'(rng_below(2)), row, col, 1'(rng_below(2))));
      5: void'(add_cf_st(id, aggr_row, aggr_col, 1'(rng_below(2)), row, col, 1'(rng_below(2))));
      6: begin
        first = coupling(FLT_CF_ID, aggr_row, aggr_col, 1'b1, row, col, 1'b1);
        second = coupling(FLT_CF_ID, rng_other(rows, row), rng_below(bits), 1'b1, row, col, 1'b0);
        void'(add_linked(id, first, second));
      end
      default: void'(add_retention(id, row, col, 1'(rng_below(2)), 2 + rng_below(30)));
    endcase
  endfunction

  // A map that a repair with at most four spare rows and one spare I/O
  // covers. Failing cells are kept inside the rows given a spare, the spare
  // rows declared bad, and the excluded column, which is a main column or
  // else the spare I/O.
  function automatic void add_repairable_map(input int unsigned id);
    int unsigned rows = rows_of(id);
    int unsigned bits = bits_of(id);
    int unsigned main_rows = rows - NUM_SPARE_ROWS;
    int unsigned spare_io = bits - 1;
    int unsigned excluded;
    int unsigned bad_spares;
    int unsigned free_rows;
    int unsigned repaired[$];
    int unsigned row;
    int unsigned other;
    int found[$];

    excluded = (rng_below(3) == 0) ? rng_below(spare_io) : spare_io;
    bad_spares = (rng_below(4) == 0) ? 1 : 0;
    free_rows = NUM_SPARE_ROWS - bad_spares;

    // Rows given a spare
    while (repaired.size() < free_rows && (repaired.size() == 0 || rng_below(3) != 0)) begin
      row = rng_below(main_rows);
      found = repaired.find_first_index(x) with (x == row);
      if (found.size() != 0) continue;
      if (repaired.size() + 2 <= free_rows && rng_below(6) == 0) begin
        other = rng_other(main_rows, row);
        found = repaired.find_first_index(x) with (x == other);
        if (found.size() != 0) continue;
        repaired.push_back(row);
        repaired.push_back(other);
        if (rng_below(2) != 0) void'(add_af_map(id, row, other));
        else void'(add_af_multi(id, row, other));
      end else begin
        repaired.push_back(row);
        add_random_cell_fault(id, row, rng_below(bits));
      end
    end

    // Bad spare rows, failing in any column
    for (int unsigned s = 0; s < bad_spares; s++) begin
      void'(add_stuck_at(id, main_rows + rng_below(NUM_SPARE_ROWS), rng_below(bits),
                         1'(rng_below(2))));
    end

    // Excluded column: a whole column, cells in any row, or nothing
    case (rng_below(3))
      0: void'(add_stuck_column(id, excluded, 1'(rng_below(2))));
      1: begin
        for (int unsigned n = 1 + rng_below(6); n > 0; n--) begin
          if (rng_below(2) != 0) void'(add_stuck_at(id, rng_below(rows), excluded, 1'(rng_below(2))));
          else void'(add_transition(id, rng_below(rows), excluded, 1'(rng_below(2))));
        end
      end
      default: ;
    endcase

    // A spare I/O cell in a repaired row
    if (excluded != spare_io && repaired.size() != 0 && rng_below(4) == 0) begin
      void'(add_stuck_at(id, repaired[rng_below(repaired.size())], spare_io, 1'(rng_below(2))));
    end
  endfunction

  // Makes `percent` of the arrays faulty, each with a repairable map, and
  // returns how many
  function automatic int unsigned populate(input int unsigned seed, input int unsigned percent);
    int unsigned order[NUM_ALL_ARRAYS];
    int unsigned count;
    int unsigned pick;
    int unsigned swap;
    clear_all_faults();
    rng_seed(seed);
    count = (NUM_ALL_ARRAYS * percent + 50) / 100;
    foreach (order[i]) order[i] = i;
    for (int unsigned i = 0; i < count; i++) begin
      pick = i + rng_below(NUM_ALL_ARRAYS - i);
      swap = order[i];
      order[i] = order[pick];
      order[pick] = swap;
      add_repairable_map(order[i]);
    end
    return count;
  endfunction

  // The population above, plus `per_bank` data arrays of each of `banks`
  // banks given a whole stuck column, so that they fail in lockstep in one
  // session; returns the number of faulty arrays
  function automatic int unsigned populate_column_heavy(input int unsigned seed,
                                                        input int unsigned percent,
                                                        input int unsigned banks,
                                                        input int unsigned per_bank);
    int unsigned first_bank;
    int unsigned id;
    void'(populate(seed, percent));
    first_bank = rng_below(NUM_BANKS);
    for (int unsigned b = 0; b < banks && b < NUM_BANKS; b++) begin
      for (int unsigned w = 0; w < per_bank && w < NUM_WAYS; w++) begin
        id = ((first_bank + b) % NUM_BANKS) * NUM_WAYS + w;
        faults[id].delete();
        void'(add_stuck_column(id, rng_below(DAT_BITS), 1'(rng_below(2))));
      end
    end
    return num_faulty_arrays();
  endfunction

endpackage
