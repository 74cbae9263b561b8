// Self-check of the reference model against the specification's examples and the fault generator
module tb_ref_check;
  import cnm_pkg::*;
  import cnm_ref_pkg::*;

  int unsigned errors;
  int unsigned maps;
  int unsigned escapes;
  int unsigned retests;

  function automatic void fail(input string msg);
    errors++;
    $error("ref_check: %s", msg);
  endfunction

  initial begin
    logic [31:0] slots[NUM_FUSE_RECORDS];
    logic [31:0] rec;
    march_elem_t none[MAX_ELEMS];
    march_elem_t elems[MAX_ELEMS];
    cnm_fault_pkg::word_t mem[];
    int num_seeds;
    int lengths[5];

    errors = 0;
    maps = 0;
    escapes = 0;
    retests = 0;
    if (!$value$plusargs("SEEDS=%d", num_seeds)) num_seeds = 1;
    for (int e = 0; e < MAX_ELEMS; e++) none[e] = '0;

    // LFSR worked example
    if (!signature_selftest()) fail("LFSR x^4 + x^3 + 1 from 1000 does not give the worked example");

    // ROM lengths 5n, 6n, 10n, 17n and 1n
    lengths = '{5, 6, 10, 17, 1};
    for (int alg = 0; alg < 5; alg++) begin
      int num;
      num = algorithm(alg, none, 0, elems);
      if (march_ops(0, elems, num) != lengths[alg] * DAT_PHYS_ROWS)
        fail($sformatf("algorithm %0d runs %0d operations", alg, march_ops(0, elems, num)));
    end

    // Row-fast order visits every data address once
    begin
      bit seen[DAT_PHYS_ROWS];
      for (int a = 0; a < DAT_PHYS_ROWS; a++) seen[a] = 0;
      for (int s = 0; s < DAT_PHYS_ROWS; s++) seen[march_addr(0, s, 1'b1)] = 1;
      for (int a = 0; a < DAT_PHYS_ROWS; a++) if (!seen[a]) fail($sformatf("row-fast misses %0d", a));
      if (march_addr(0, 1, 1'b1) != 4 || march_addr(0, 129, 1'b1) != 1)
        fail("row-fast order is not 0, 4, 8, ..., 1, 5, ...");
    end

    // Fuse records: every single-bit change of a good record is caught
    for (int kind = 1; kind <= 3; kind++) begin
      rec = fuse_record(kind, 171, 2, 300);
      if (!fuse_slot_good(rec)) fail($sformatf("record %08h does not check", rec));
      for (int b = 8; b <= 30; b++)
        if (fuse_slot_good(rec ^ (32'h1 << b))) fail($sformatf("flip of bit %0d of %08h checks", b, rec));
      if (fuse_slot_good(rec & ~32'h8000_0000)) fail("unsealed record checks");
    end
    if (fuse_slot_good('0)) fail("blank slot checks");

    // Fuse load: later row map for a held row clears the older entry, retire clears
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
    slots[0] = fuse_record(FREC_ROW, 21, 0, 300);
    slots[1] = fuse_record(FREC_ROW, 21, 1, 300);
    slots[2] = fuse_record(FREC_COL, 22, 0, 17);
    slots[3] = fuse_record(FREC_RETIRE, 22, 0, 256);
    slots[4] = fuse_record(FREC_ROW, 23, 3, 9) & ~32'h8000_0000;
    slots[5] = fuse_record(FREC_RETIRE, 24, 2, 0);
    fuse_load(slots);
    if (img[21].spare[0].valid || !img[21].spare[1].valid || img[21].spare[1].row != 300)
      fail($sformatf("row map override gives %016h", img[21]));
    if (img[22].col.valid || !img[22].spio_retired) fail($sformatf("spare I/O retire gives %016h", img[22]));
    if (img[23] != '0 || fuse_bad != 1 || fuse_used != 6)
      fail($sformatf("unsealed record: image %016h bad %0d used %0d", img[23], fuse_bad, fuse_used));
    if (!img[24].retired[2]) fail("spare row retire not applied");

    // Generator maps are repairable under March C- and the analysis rules
    for (int s = 0; s < NUM_FUSE_RECORDS; s++) slots[s] = '0;
    for (int seed = 1; seed <= num_seeds; seed++) begin
      void'(cnm_fault_pkg::populate(seed, 100));
      fuse_load(slots);
      clear_results();
      for (int id = 0; id < NUM_ARRAYS; id++) begin
        if (cnm_fault_pkg::faults[id].size() == 0) continue;
        mem = new[array_rows(id)];
        predict_array(id, mem, ALG_MARCH_CM, NUM_BG'(1), 1'b0, none, 0);
        maps++;
        if (retested[id]) retests++;
        if (!faults_detected(id)) escapes++;
        if (ra_min_cost(id, img_start[id]) < 0) begin
          fail($sformatf("seed %0d array %0d: generator map found unrepairable", seed, id));
          cnm_fault_pkg::print_faults(id);
        end
      end
    end
    $display("ref_check: %0d maps, %0d retested, %0d with a fault March C- misses", maps, retests,
             escapes);

    if (errors == 0) $display("PASS ref_check");
    else $display("FAIL ref_check: %0d errors", errors);
    $finish;
  end

endmodule
