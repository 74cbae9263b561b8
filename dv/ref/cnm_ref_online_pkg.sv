// Reference model of what the online test shows at the ports and registers
package cnm_ref_online_pkg;
  import cnm_pkg::*;
  import cnm_ref_pkg::*;

  // Log kinds, as the registers report them
  localparam int LOG_KIND_NONE = 0;
  localparam int LOG_KIND_NOT_INIT = 1;
  localparam int LOG_KIND_TRANSIENT = 2;
  localparam int LOG_KIND_UNLOCATED = 3;
  localparam int LOG_KIND_LOCK_TIMEOUT = 4;
  localparam int LOG_KIND_UNREPAIRABLE = 5;
  localparam int LOG_KIND_REPAIRED = 6;

  typedef struct {
    int kind;
    int id;
    int addr;
  } onl_log_t;

  function automatic string log_string(input onl_log_t entry);
    string names[7] = '{"none", "not-init", "transient", "unlocated", "lock-timeout",
                        "unrepairable", "repaired"};
    if (entry.kind < 0 || entry.kind > 6) return $sformatf("kind %0d array %0d addr %0d",
                                                          entry.kind, entry.id, entry.addr);
    return $sformatf("%s array %0d addr %0d", names[entry.kind], entry.id, entry.addr);
  endfunction

  // Transparent elements
  // A ROM algorithm minus its first write element, with every r0/w0 taken
  // relative to the word's own content x and every r1/w1 to ~x. Either
  // direction runs ascending.
  typedef struct {
    bit down;
    int num_ops;
    bit write[MAX_OPS];
    bit invert[MAX_OPS];
  } slice_elem_t;

  function automatic int slice_elements(input int alg, output slice_elem_t elems[MAX_ELEMS]);
    march_elem_t table_elems[MAX_ELEMS];
    march_elem_t rom[MAX_ELEMS];
    int count;
    for (int e = 0; e < MAX_ELEMS; e++) table_elems[e] = '0;
    count = algorithm(alg, table_elems, 0, rom);
    for (int e = 1; e < count; e++) begin
      elems[e-1].down = rom[e].dir == DIR_DOWN;
      elems[e-1].num_ops = int'(rom[e].num_ops);
      for (int o = 0; o < MAX_OPS; o++) begin
        elems[e-1].write[o] = rom[e].ops[o][1];
        elems[e-1].invert[o] = rom[e].ops[o][0];
      end
    end
    return count - 1;
  endfunction

  // Reads and writes of one slice's test pass over the way
  function automatic void slice_op_counts(input int alg, output int reads, output int writes);
    slice_elem_t elems[MAX_ELEMS];
    int count;
    count = slice_elements(alg, elems);
    reads = 0;
    writes = 0;
    for (int e = 0; e < count; e++)
      for (int o = 0; o < elems[e].num_ops; o++)
        if (elems[e].write[o]) writes += DAT_ROWS;
        else reads += DAT_ROWS;
  endfunction

  // Physical row of a logical row under a repair image entry
  function automatic int phys_row(input img_entry_t entry, input int row);
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (entry.spare[s].valid && !entry.retired[s] && int'(entry.spare[s].row) == row)
        return DAT_ROWS + s;
    return row;
  endfunction

  localparam cnm_fault_pkg::word_t MAIN_MASK = {1'b0, {DAT_BITS{1'b1}}};

  // One run on a behavioural copy of the array's physical cells, with the
  // fault semantics of the SRAM models. The prediction pass reads every word
  // once. The test pass runs the transparent elements, holds the true word
  // from the first read of a word in an element, writes from it and reads
  // each write back. A main run (only < 0) records every read whose
  // polarity-corrected word differs from the prediction, and every read-back
  // that differs from the word written. A retest run (only >= 0) records the
  // compacted reads of that address only, read-backs excluded. The main run
  // stops the pass at the first read-back mismatch and restores the words it
  // had inverted.
  typedef struct {
    int addr;
    logic [DAT_BITS-1:0] diff;
  } read_err_t;

  function automatic void simulate_run(ref cnm_fault_pkg::word_t mem[],
                                       ref cnm_fault_pkg::fault_q_t faults,
                                       input img_entry_t entry, input int alg, input int only,
                                       output read_err_t errors[$]);
    slice_elem_t elems[MAX_ELEMS];
    int count;
    int row;
    int phys;
    logic [DAT_BITS-1:0] predicted[DAT_ROWS];
    logic [DAT_BITS-1:0] held;
    logic [DAT_BITS-1:0] word;
    logic [DAT_BITS-1:0] ones;
    bit pol;
    bit inverted[DAT_ROWS];
    longint unsigned tick;

    errors.delete();
    ones = '1;
    tick = 0;
    count = slice_elements(alg, elems);
    for (int r = 0; r < DAT_ROWS; r++) begin
      predicted[r] = DAT_BITS'(cnm_fault_pkg::sem_read(mem, faults, phys_row(entry, r), tick));
      inverted[r] = 1'b0;
    end

    for (int e = 0; e < count; e++) begin
      for (int step = 0; step < DAT_ROWS; step++) begin
        row = elems[e].down ? DAT_ROWS - 1 - step : step;
        phys = phys_row(entry, row);
        held = '0;
        for (int o = 0; o < elems[e].num_ops; o++) begin
          tick++;
          pol = elems[e].invert[o];
          if (!elems[e].write[o]) begin
            word = DAT_BITS'(cnm_fault_pkg::sem_read(mem, faults, phys, tick)) ^ (pol ? ones : '0);
            if (word !== predicted[row] && (only < 0 || only == row))
              errors.push_back('{row, word ^ predicted[row]});
            if (o == 0) held = word;
          end else begin
            cnm_fault_pkg::sem_write(mem, faults, phys, MAIN_MASK,
                                     cnm_fault_pkg::word_t'(held ^ (pol ? ones : '0)), tick);
            inverted[row] = pol;
            tick++;
            word = DAT_BITS'(cnm_fault_pkg::sem_read(mem, faults, phys, tick));
            if (only < 0 && word !== (held ^ (pol ? ones : '0))) begin
              errors.push_back('{row, word ^ held ^ (pol ? ones : '0)});
              // stop, and write the true word back where the pass left it inverted
              for (int r = 0; r < DAT_ROWS; r++) begin
                if (!inverted[r]) continue;
                tick++;
                if (r == row) word = held;
                else word = DAT_BITS'(cnm_fault_pkg::sem_read(mem, faults, phys_row(entry, r),
                                                              tick)) ^ ones;
                cnm_fault_pkg::sem_write(mem, faults, phys_row(entry, r), MAIN_MASK,
                                         cnm_fault_pkg::word_t'(word), tick);
              end
              return;
            end
          end
        end
      end
    end
  endfunction

  // Expected outcome of a slice of a faulty array: the main run, then the
  // two retests of the located address
  typedef struct {
    bit failed;
    int located;  // first failing address, -1 when none
    bit hard;
  } slice_outcome_t;

  function automatic bit same_errors(input read_err_t a[$], input read_err_t b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i].addr != b[i].addr || a[i].diff !== b[i].diff) return 0;
    return 1;
  endfunction

  function automatic slice_outcome_t predict_slice(input int id, input img_entry_t entry,
                                                   input int alg);
    slice_outcome_t out;
    cnm_fault_pkg::word_t mem[];
    cnm_fault_pkg::fault_q_t faults;
    read_err_t first[$];
    read_err_t retest1[$];
    read_err_t retest2[$];

    cnm_fault_pkg::commit();
    mem = cnm_fault_pkg::cells[id];
    faults = cnm_fault_pkg::get_faults(id);
    out.failed = 1'b0;
    out.located = -1;
    out.hard = 1'b0;
    if (mem.size() == 0) return out;

    simulate_run(mem, faults, entry, alg, -1, first);
    if (first.size() == 0) return out;
    out.failed = 1'b1;
    out.located = first[0].addr;

    simulate_run(mem, faults, entry, alg, out.located, retest1);
    simulate_run(mem, faults, entry, alg, out.located, retest2);
    out.hard = retest1.size() != 0 && same_errors(retest1, retest2);
    return out;
  endfunction

  // A spare row that the repair's write and read-back of ~x and x would pass
  function automatic bit spare_row_good(input int id, input int spare);
    int phys;
    cnm_fault_pkg::fault_q_t faults;
    phys = DAT_ROWS + spare;
    faults = cnm_fault_pkg::get_faults(id);
    foreach (faults[i]) begin
      if (faults[i].col >= DAT_BITS) continue;
      if (faults[i].kind == cnm_fault_pkg::FLT_STUCK_AT && faults[i].whole_column) return 0;
      if (int'(faults[i].row) == phys) return 0;
      if ((faults[i].kind == cnm_fault_pkg::FLT_AF_MAP ||
           faults[i].kind == cnm_fault_pkg::FLT_AF_MULTI) && int'(faults[i].aggr_row) == phys)
        return 0;
    end
    return 1;
  endfunction

  // Image entry after a soft repair of `row`: the lowest free spare that
  // passes its test takes the row, each free spare below it that failed is
  // retired, and the row's old spare is retired. Both retirements are fuse
  // candidates. Returns 0 when no free spare passes.
  function automatic bit soft_repair(input int id, input img_entry_t prior, input int row,
                                     output img_entry_t after);
    int holder;
    after = prior;
    holder = -1;
    for (int s = 0; s < NUM_SPARE_ROWS; s++)
      if (prior.spare[s].valid && !prior.retired[s] && int'(prior.spare[s].row) == row)
        holder = s;
    for (int s = 0; s < NUM_SPARE_ROWS; s++) begin
      if (prior.spare[s].valid || prior.retired[s]) continue;
      if (!spare_row_good(id, s)) begin
        after.retired[s] = 1'b1;
        after.spare[s].cand = 1'b1;
        continue;
      end
      after.spare[s].valid = 1'b1;
      after.spare[s].row = ROW_W'(row);
      after.spare[s].fused = 1'b0;
      after.spare[s].cand = 1'b1;
      if (holder >= 0) begin
        after.retired[holder] = 1'b1;
        after.spare[holder].cand = 1'b1;
      end
      return 1;
    end
    return 0;
  endfunction

  // Rows whose functional content a coupling or decoder fault may damage
  // prior the engine sees it. Reads of them are not judged until the next
  // functional write. Stuck-at and transition faults are placed so that
  // they leave the stored word intact, and their rows stay judged.
  function automatic void damaged_rows(input int id, input img_entry_t entry, output int rows[$]);
    cnm_fault_pkg::fault_q_t faults;
    rows.delete();
    faults = cnm_fault_pkg::get_faults(id);
    foreach (faults[i]) begin
      if (faults[i].kind == cnm_fault_pkg::FLT_STUCK_AT ||
          faults[i].kind == cnm_fault_pkg::FLT_TRANSITION)
        continue;
      for (int r = 0; r < DAT_ROWS; r++) begin
        if (phys_row(entry, r) == int'(faults[i].row) ||
            (faults[i].kind >= cnm_fault_pkg::FLT_AF_MAP &&
             faults[i].kind <= cnm_fault_pkg::FLT_AF_MULTI &&
             phys_row(entry, r) == int'(faults[i].aggr_row)))
          rows.push_back(r);
      end
    end
  endfunction

endpackage
