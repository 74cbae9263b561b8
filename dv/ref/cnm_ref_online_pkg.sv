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
  localparam int LOG_KIND_MIGRATED = 7;
  localparam int LOG_KIND_SPARE_BAD = 8;
  localparam int LOG_KIND_MIGRATE_REFUSED = 9;
  localparam int LOG_KIND_MIGRATE_STOPPED = 10;

  typedef struct {
    int kind;
    int id;
    int addr;
  } onl_log_t;

  function automatic string log_string(input onl_log_t entry);
    string names[11] = '{"none", "not-init", "transient", "unlocated", "lock-timeout",
                         "unrepairable", "repaired", "migrated", "spare-bad", "migrate-refused",
                         "migrate-stopped"};
    if (entry.kind < 0 || entry.kind > 10) return $sformatf("kind %0d array %0d addr %0d",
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
                                       output read_err_t errors[$], input bit pin_valid = 1'b0,
                                       input logic [DAT_BITS-1:0] pin_data = '0);
    /*verilator no_inline_task*/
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
    // a retest starts by writing the pinned word back, and predicts it
    if (only >= 0 && pin_valid) begin
      tick++;
      cnm_fault_pkg::sem_write(mem, faults, phys_row(entry, only), MAIN_MASK,
                               cnm_fault_pkg::word_t'(pin_data), tick);
    end
    for (int r = 0; r < DAT_ROWS; r++) begin
      predicted[r] = DAT_BITS'(cnm_fault_pkg::sem_read(mem, faults, phys_row(entry, r), tick));
      inverted[r] = 1'b0;
    end
    if (only >= 0 && pin_valid) predicted[only] = pin_data;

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

  // The same for a slice whose main run pins the located word after a failed
  // read-back, with its true value pin_data, which each retest writes back
  // first and predicts
  function automatic slice_outcome_t predict_pinned_slice(input int id, input img_entry_t entry,
                                                          input int alg,
                                                          input logic [DAT_BITS-1:0] pin_data);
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
    simulate_run(mem, faults, entry, alg, out.located, retest1, 1'b1, pin_data);
    simulate_run(mem, faults, entry, alg, out.located, retest2, 1'b1, pin_data);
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


  // Migration to the shared spare arrays
  // The map words, the spare arrays' image entries and their tested flags
  // are those of the offline model (img_map, img, tested), which a migration
  // changes as the registers then show them.

  localparam int MIG_STEP_IMAGE = 0;
  localparam int MIG_STEP_SPARE_TEST = 1;
  localparam int MIG_STEP_COPY = 2;
  localparam int MIG_STEP_SWITCH = 3;

  // ONL_STATUS state codes of steps 1 to 3
  localparam int STATE_SPARE_TEST = 12;
  localparam int STATE_COPY = 13;
  localparam int STATE_SWITCH = 14;

  // Addresses of MIGRATE_REFUSED and SPARE_BAD entries
  localparam int REFUSED_MAP_VALID = 1;
  localparam int REFUSED_BAD = 2;
  localparam int REFUSED_NOT_FREE = 3;
  localparam int SPARE_BAD_TEST = 1;
  localparam int SPARE_BAD_READBACK = 2;

  function automatic int pair_of_bank(input int bank);
    return bank / 2;
  endfunction

  // Why step 0 refuses a migration to spare p, 0 when it goes on
  function automatic int migrate_refusal(input int pair);
    if (img_map[pair].map.valid) return REFUSED_MAP_VALID;
    if (img_map[pair].bad) return REFUSED_BAD;
    if (!spare_free(pair)) return REFUSED_NOT_FREE;
    return 0;
  endfunction

  // Logical word of a physical one and back, under the I/O shift of an entry
  function automatic logic [DAT_BITS-1:0] from_phys(input img_entry_t entry,
                                                    input cnm_fault_pkg::word_t word);
    logic [DAT_BITS-1:0] data;
    int k;
    if (!entry.col.valid || entry.spio_retired) return word[DAT_BITS-1:0];
    k = int'(entry.col.idx);
    for (int j = 0; j < DAT_BITS; j++) data[j] = (j < k) ? word[j] : word[j+1];
    return data;
  endfunction

  function automatic cnm_fault_pkg::word_t to_phys(input img_entry_t entry,
                                                   input logic [DAT_BITS-1:0] data,
                                                   output cnm_fault_pkg::word_t mask);
    cnm_fault_pkg::word_t word;
    int k;
    word = '0;
    mask = '1;
    if (!entry.col.valid || entry.spio_retired) return {1'b0, data};
    k = int'(entry.col.idx);
    for (int j = 0; j < DAT_BITS; j++) word[(j < k) ? j : j + 1] = data[j];
    mask[k] = 1'b0;
    return word;
  endfunction

  // Logical access of an array through its repair. A fault-free array holds
  // its functional content, kept in `plain`.
  function automatic logic [DAT_BITS-1:0] logical_read(ref cnm_fault_pkg::word_t mem[],
                                                       ref cnm_fault_pkg::fault_q_t faults,
                                                       ref logic [DAT_BITS-1:0] plain[DAT_ROWS],
                                                       input img_entry_t entry, input int row,
                                                       input longint unsigned tick);
    if (mem.size() == 0) return plain[row];
    return from_phys(entry, cnm_fault_pkg::sem_read(mem, faults, phys_row(entry, row), tick));
  endfunction

  function automatic void logical_write(ref cnm_fault_pkg::word_t mem[],
                                        ref cnm_fault_pkg::fault_q_t faults,
                                        ref logic [DAT_BITS-1:0] plain[DAT_ROWS],
                                        input img_entry_t entry, input int row,
                                        input logic [DAT_BITS-1:0] data,
                                        input longint unsigned tick);
    cnm_fault_pkg::word_t mask;
    cnm_fault_pkg::word_t word;
    if (mem.size() == 0) begin
      plain[row] = data;
      return;
    end
    word = to_phys(entry, data, mask);
    cnm_fault_pkg::sem_write(mem, faults, phys_row(entry, row), mask, word, tick);
  endfunction

  function automatic logic [31:0] online_misr(input logic [31:0] q, input logic [DAT_BITS-1:0] word);
    return misr_step(32, cnm_online_pkg::ONL_MISR_POLY, q, cnm_online_pkg::misr_fold(word));
  endfunction

  // Outcome of the spare test and the copy
  typedef struct {
    int failed_step;  // 0 none, SPARE_BAD_TEST or SPARE_BAD_READBACK
    logic [31:0] test_misr;  // spare test signature, 0 when it passes
    logic [31:0] source_misr;  // copy: words read from the source or the pin
    logic [31:0] spare_misr;  // copy: words read back from the spare
    logic [DAT_BITS-1:0] copied[DAT_ROWS];  // what the switch leaves in the spare
  } mig_outcome_t;

  // The spare test is a destructive March C- in the logical domain with the
  // solid background, each read XORed with its expected word and folded into
  // one MISR. The copy reads the source in ascending order, writes each word
  // to the spare (the pinned word in place of its read) and then reads the
  // spare back in the same order. Words of a fault-free source come from the
  // functional model.
  function automatic mig_outcome_t predict_migration(input int source_id, input int pair,
                                                     input bit pin_valid, input int pin_row,
                                                     input logic [DAT_BITS-1:0] pin_data);
    mig_outcome_t out;
    cnm_fault_pkg::word_t src_mem[];
    cnm_fault_pkg::word_t spare_mem[];
    cnm_fault_pkg::fault_q_t src_faults;
    cnm_fault_pkg::fault_q_t spare_faults;
    logic [DAT_BITS-1:0] src_plain[DAT_ROWS];
    logic [DAT_BITS-1:0] spare_plain[DAT_ROWS];
    logic [DAT_BITS-1:0] expected;
    logic [DAT_BITS-1:0] word;
    img_entry_t spare_entry;
    slice_elem_t elems[MAX_ELEMS];
    int spare;
    int count;
    int row;
    longint unsigned tick;

    cnm_fault_pkg::commit();
    spare = spare_id(pair);
    spare_entry = img[spare];
    src_mem = cnm_fault_pkg::cells[source_id];
    src_faults = cnm_fault_pkg::get_faults(source_id);
    spare_mem = cnm_fault_pkg::cells[spare];
    spare_faults = cnm_fault_pkg::get_faults(spare);
    for (int r = 0; r < DAT_ROWS; r++) begin
      if (!func_read(source_id, r, src_plain[r])) src_plain[r] = 'x;
      spare_plain[r] = '0;
    end
    out.failed_step = 0;
    out.test_misr = '0;
    out.source_misr = '0;
    out.spare_misr = '0;
    tick = 0;

    // Spare test: the initial w0, then the transparent elements of March C-,
    // whose polarities are now the background's
    for (int r = 0; r < DAT_ROWS; r++) begin
      tick++;
      logical_write(spare_mem, spare_faults, spare_plain, spare_entry, r, '0, tick);
    end
    count = slice_elements(ALG_MARCH_CM, elems);
    for (int e = 0; e < count; e++) begin
      for (int step = 0; step < DAT_ROWS; step++) begin
        row = elems[e].down ? DAT_ROWS - 1 - step : step;
        for (int o = 0; o < elems[e].num_ops; o++) begin
          tick++;
          expected = elems[e].invert[o] ? '1 : '0;
          if (elems[e].write[o]) begin
            logical_write(spare_mem, spare_faults, spare_plain, spare_entry, row, expected, tick);
          end else begin
            word = logical_read(spare_mem, spare_faults, spare_plain, spare_entry, row, tick);
            out.test_misr = online_misr(out.test_misr, word ^ expected);
          end
        end
      end
    end
    if (out.test_misr != '0) begin
      out.failed_step = SPARE_BAD_TEST;
      return out;
    end

    // Copy and read-back
    for (int r = 0; r < DAT_ROWS; r++) begin
      tick++;
      word = logical_read(src_mem, src_faults, src_plain, img[source_id], r, tick);
      if (pin_valid && r == pin_row) word = pin_data;
      out.source_misr = online_misr(out.source_misr, word);
      tick++;
      logical_write(spare_mem, spare_faults, spare_plain, spare_entry, r, word, tick);
    end
    for (int r = 0; r < DAT_ROWS; r++) begin
      tick++;
      out.copied[r] = logical_read(spare_mem, spare_faults, spare_plain, spare_entry, r, tick);
      out.spare_misr = online_misr(out.spare_misr, out.copied[r]);
    end
    if (out.spare_misr !== out.source_misr) out.failed_step = SPARE_BAD_READBACK;
    return out;
  endfunction

  // Map word after a migration of (bank, way) that reached its end
  // (failed_step 0) or marked the spare bad. The map field is written back
  // unchanged when the spare is found bad.
  function automatic void migration_done(input int bank, input int way, input int failed_step);
    int p;
    p = pair_of_bank(bank);
    if (failed_step == 0) begin
      img_map[p].map.valid = 1'b1;
      img_map[p].map.bank = bank[0];
      img_map[p].map.way = WAY_W'(way);
      img_map[p].fused = 1'b0;
      img_map[p].cand = 1'b1;
    end else begin
      img_map[p].bad = 1'b1;
      img_map[p].cand = 1'b1;
    end
  endfunction

  // Stops by an offline command
  // RUN, RELOAD and a logic BIST session stop a migration the same way. What
  // counts is the step the engine is in during the cycle in which BUSY rises.

  localparam int STATE_MIGRATE_IMAGE = 15;

  // Step of a migration from the ONL_STATUS state it shows, -1 for a state
  // that no migration shows. State 3 is the copy's lock wait.
  function automatic int migration_step(input int state);
    case (state)
      STATE_MIGRATE_IMAGE: return MIG_STEP_IMAGE;
      STATE_SPARE_TEST: return MIG_STEP_SPARE_TEST;
      3, STATE_COPY: return MIG_STEP_COPY;
      STATE_SWITCH: return MIG_STEP_SWITCH;
      default: return -1;
    endcase
  endfunction

  typedef struct {
    onl_log_t entry;  // the one entry the migration writes
    bit completes;  // the switch is done and the map word changes
    bit spare_used;  // the spare test may have reached the spare's macros
    bit locks;  // the copy's lock request may have risen
  } mig_stop_t;

  // A stop in steps 0 to 2 writes MIGRATE_STOPPED with the step as address
  // and leaves the map word and both image entries as they were. From the
  // switch on the migration completes first, and migration_done() then
  // gives the map word.
  function automatic mig_stop_t predict_stop(input int bank, input int way, input int step);
    mig_stop_t out;
    out.completes = step >= MIG_STEP_SWITCH;
    out.entry.id = dat_id(bank, way);
    if (out.completes) begin
      out.entry.kind = LOG_KIND_MIGRATED;
      out.entry.addr = 0;
    end else begin
      out.entry.kind = LOG_KIND_MIGRATE_STOPPED;
      out.entry.addr = step;
    end
    out.spare_used = step >= MIG_STEP_SPARE_TEST;
    out.locks = step >= MIG_STEP_COPY;
    return out;
  endfunction

  // ONL_MIGRATE as read back: the running flag, the last step reached and
  // the way and bank of the last command
  function automatic logic [31:0] migrate_readback(input bit running, input int step,
                                                   input int bank, input int way);
    return 32'(running) | 32'(step) << 1 | 32'(way) << 4 | 32'(bank) << 8;
  endfunction

  // Records FUSE_PROG appends for the candidate map words, after those of
  // the arrays
  function automatic int expected_map_records(output logic [31:0] recs[$]);
    recs.delete();
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      if (!img_map[p].cand) continue;
      if (img_map[p].bad) recs.push_back(bad_record(p));
      else if (img_map[p].map.valid)
        recs.push_back(map_record(p, (2 * p + int'(img_map[p].map.bank)) * NUM_WAYS +
                                  int'(img_map[p].map.way)));
    end
    return recs.size();
  endfunction

endpackage
