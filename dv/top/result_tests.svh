// Retired spares in the result entry of the factory build

class result_tests;

  localparam int unsigned RETIRED_ID = 10;
  localparam int unsigned RETIRED_ROW = 1;

  static function void fail(input string msg);
    u_h.fail(msg);
  endfunction

  // Sealed retire records of spare row 1 (whole) and of the spare I/O, a
  // power-on without BIST, then a clean MATS+ RUN of the array alone. A
  // retired spare is not bad.
  static task test_retired_spares();
    march_elem_t none[MAX_ELEMS];
    result_t results[NUM_ALL_ARRAYS];
    img_entry_t images[NUM_ALL_ARRAYS];
    logic [31:0] data;
    int polls;
    string label;
    label = "retired spares";
    foreach (none[e]) none[e] = '0;
    cnm_fault_pkg::clear_all_faults();
    u_h.u_efuse.erase_all();
    top_tests::preset_record(0, FREC_RETIRE, RETIRED_ID, RETIRED_ROW, 0);
    top_tests::preset_record(1, FREC_RETIRE, RETIRED_ID, 0, 9'h100);
    top_tests::power_on(1'b0, "power-on from the retire records");
    if (!img_start[RETIRED_ID].retired[RETIRED_ROW] || !img_start[RETIRED_ID].spio_retired)
      fail("model: the retire records were not loaded");
    top_tests::check_arrays(RETIRED_ID, RETIRED_ID, {label, ", power-on"});

    // MATS+ of the array alone
    top_tests::reg_write(REG_BUDGET, 32'd1);
    top_tests::reg_write(REG_ALGO, 32'(ALG_MATS_PLUS));
    top_tests::reg_write(REG_BGSEL, 32'h1);
    top_tests::reg_write(REG_RANGE, 32'(RETIRED_ID << RANGE_LAST_LSB | RETIRED_ID << RANGE_FIRST_LSB));
    top_tests::run_first = RETIRED_ID;
    top_tests::run_last = RETIRED_ID;
    top_tests::set_session_params(RETIRED_ID, RETIRED_ID, 1, ALG_MATS_PLUS, NUM_BG'(1), 1'b0, none,
                                  0);
    top_tests::model_run();
    cnm_fault_pkg::activity_start();
    top_tests::reg_write(REG_CTRL, 32'h1 << CTRL_RUN);
    polls = 0;
    do begin
      top_tests::reg_read(REG_STATUS, data);
      polls++;
    end while (!data[ST_RUN_DONE] && polls < 200);
    cnm_fault_pkg::activity_stop($realtime);
    if (!data[ST_RUN_DONE] || data[ST_BUSY] || data[ST_CMD_ERR] || data[ST_UNREPAIRABLE])
      fail($sformatf("%s: STATUS %08h after the RUN", label, data));
    top_tests::check_session_log(label);

    top_tests::read_arrays(RETIRED_ID, RETIRED_ID, results, images);
    top_tests::judge_arrays(RETIRED_ID, RETIRED_ID, label, results, images);
    if (32'(results[RETIRED_ID]) !== 32'h0000_0001)
      fail($sformatf("%s: RESULT %08h, expected 00000001", label, results[RETIRED_ID]));
  endtask

  static task run(input string name);
    release_tests::begin_test();
    case (name)
      "result_retired_spares": test_retired_spares();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

endclass
