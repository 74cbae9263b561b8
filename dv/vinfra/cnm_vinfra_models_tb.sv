// Self-test of the fault-injecting SRAM models and the fault package
module cnm_vinfra_models_tb;

  import cnm_pkg::*;
  import cnm_fault_pkg::*;
  import cnm_march_sim_pkg::*;

  // Test name for the result line, from +name=
  string test_name = "cnm_vinfra_models_tb";

  initial begin
    void'($value$plusargs("name=%s", test_name));
  end

  // Macro slots: data array of bank 2 way 5 (id 37), tag array of bank 1 t 3
  // (id 135), snoop-filter array of bank 6 s 1 (id 173), then plain macros
  localparam int unsigned M_LO = 0;
  localparam int unsigned M_HI = 1;
  localparam int unsigned M_TOP = 2;
  localparam int unsigned M_SPARE = 3;  // 3 to 5
  localparam int unsigned M_TAG = 6;
  localparam int unsigned M_SF = 7;
  localparam int unsigned M_PLAIN = 8;  // 8 to 12
  localparam int unsigned NUM_MACROS = 13;

  localparam int unsigned DAT_ID = 2 * NUM_WAYS + 5;
  localparam int unsigned TAG_ID = TAG_ID_BASE + 1 * TAGS_PER_BANK + 3;
  localparam int unsigned SF_ID = SF_ID_BASE + 6 * SFS_PER_BANK + 1;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  localparam int unsigned DEPTH[NUM_MACROS] = '{256, 256, 512, 32, 32, 32, 256, 256, 256, 512, 32,
                                               256, 256};
  localparam int unsigned WIDTH[NUM_MACROS] = '{128, 128, 8, 46, 46, 46, 128, 64, 128, 8, 46, 64,
                                               128};

  logic clk;
  logic ce[NUM_MACROS];
  logic we[NUM_MACROS];
  logic [8:0] addr[NUM_MACROS];
  logic [127:0] wd[NUM_MACROS];
  logic [127:0] rd[NUM_MACROS];
  longint unsigned cycle;
  int unsigned errors;
  bit four_state;

  // Array paths as the core builds them
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    if (b == 2) begin : u_bank_port
      for (genvar w = 5; w < 6; w++) begin : g_dat
        if (1) begin : u_collar
          if (1) begin : u_ram
            fakeram_256x128 u_main_lo (
              .clk    (clk),
              .ce_in  (ce[M_LO]),
              .we_in  (we[M_LO]),
              .addr_in(addr[M_LO][7:0]),
              .wd_in  (wd[M_LO]),
              .rd_out (rd[M_LO])
            );
            fakeram_256x128 u_main_hi (
              .clk    (clk),
              .ce_in  (ce[M_HI]),
              .we_in  (we[M_HI]),
              .addr_in(addr[M_HI][7:0]),
              .wd_in  (wd[M_HI]),
              .rd_out (rd[M_HI])
            );
            fakeram_512x8 u_main_top (
              .clk    (clk),
              .ce_in  (ce[M_TOP]),
              .we_in  (we[M_TOP]),
              .addr_in(addr[M_TOP]),
              .wd_in  (wd[M_TOP][7:0]),
              .rd_out (rd[M_TOP][7:0])
            );
            for (genvar k = 0; k < 3; k++) begin : g_spare
              fakeram_32x46 u_spare (
                .clk    (clk),
                .ce_in  (ce[M_SPARE+k]),
                .we_in  (we[M_SPARE+k]),
                .addr_in(addr[M_SPARE+k][4:0]),
                .wd_in  (wd[M_SPARE+k][45:0]),
                .rd_out (rd[M_SPARE+k][45:0])
              );
            end
          end
        end
      end
    end else if (b == 1) begin : u_bank_port
      for (genvar t = 3; t < 4; t++) begin : g_tag
        if (1) begin : u_collar
          if (1) begin : u_ram
            fakeram_256x128 u_main (
              .clk    (clk),
              .ce_in  (ce[M_TAG]),
              .we_in  (we[M_TAG]),
              .addr_in(addr[M_TAG][7:0]),
              .wd_in  (wd[M_TAG]),
              .rd_out (rd[M_TAG])
            );
          end
        end
      end
    end else if (b == 6) begin : u_bank_port
      for (genvar s = 1; s < 2; s++) begin : g_sf
        if (1) begin : u_collar
          if (1) begin : u_ram
            fakeram_256x64 u_main (
              .clk    (clk),
              .ce_in  (ce[M_SF]),
              .we_in  (we[M_SF]),
              .addr_in(addr[M_SF][7:0]),
              .wd_in  (wd[M_SF][63:0]),
              .rd_out (rd[M_SF][63:0])
            );
          end
        end
      end
    end
  end

  // Plain macros, one under a path that is almost a collar's
  fakeram_256x128 u_plain_256x128 (
    .clk    (clk),
    .ce_in  (ce[M_PLAIN]),
    .we_in  (we[M_PLAIN]),
    .addr_in(addr[M_PLAIN][7:0]),
    .wd_in  (wd[M_PLAIN]),
    .rd_out (rd[M_PLAIN])
  );
  fakeram_512x8 u_plain_512x8 (
    .clk    (clk),
    .ce_in  (ce[M_PLAIN+1]),
    .we_in  (we[M_PLAIN+1]),
    .addr_in(addr[M_PLAIN+1]),
    .wd_in  (wd[M_PLAIN+1][7:0]),
    .rd_out (rd[M_PLAIN+1][7:0])
  );
  fakeram_32x46 u_plain_32x46 (
    .clk    (clk),
    .ce_in  (ce[M_PLAIN+2]),
    .we_in  (we[M_PLAIN+2]),
    .addr_in(addr[M_PLAIN+2][4:0]),
    .wd_in  (wd[M_PLAIN+2][45:0]),
    .rd_out (rd[M_PLAIN+2][45:0])
  );
  fakeram_256x64 u_plain_256x64 (
    .clk    (clk),
    .ce_in  (ce[M_PLAIN+3]),
    .we_in  (we[M_PLAIN+3]),
    .addr_in(addr[M_PLAIN+3][7:0]),
    .wd_in  (wd[M_PLAIN+3][63:0]),
    .rd_out (rd[M_PLAIN+3][63:0])
  );
  // A spare array's macro as the core places it, never enabled
  logic [127:0] spare_rd;
  for (genvar p = 1; p < 2; p++) begin : g_spare
    if (1) begin : u_spare
      if (1) begin : u_collar
        if (1) begin : u_ram
          if (1) begin : g_split
            fakeram_256x128 u_main_hi (
              .clk    (clk),
              .ce_in  (1'b0),
              .we_in  (1'b0),
              .addr_in(8'd0),
              .wd_in  ('0),
              .rd_out (spare_rd)
            );
          end
        end
      end
    end
  end

  for (genvar b = 2; b < 3; b++) begin : g_decoy
    if (1) begin : g_bank_0
      for (genvar w = 5; w < 6; w++) begin : g_dat
        if (1) begin : u_ram
          fakeram_256x128 u_main_lo (
            .clk    (clk),
            .ce_in  (ce[M_PLAIN+4]),
            .we_in  (we[M_PLAIN+4]),
            .addr_in(addr[M_PLAIN+4][7:0]),
            .wd_in  (wd[M_PLAIN+4]),
            .rd_out (rd[M_PLAIN+4])
          );
        end
      end
    end
  end

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $error("watchdog");
      $finish;
    end
  end

  // Errors are counted and reported at the end, because some simulators
  // stop at the first $error
  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %t: %s", $time, what);
  endfunction

  function automatic void idle_pins();
    for (int m = 0; m < NUM_MACROS; m++) begin
      ce[m] = 1'b0;
      we[m] = 1'b0;
      addr[m] = '0;
      wd[m] = '0;
    end
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < MAX_PHYS_BITS; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  // Physical word access, split over the macros of an array as the RAM
  // wrapper does it

  function automatic int unsigned id_of(input arr_type_e kind);
    return (kind == ARR_DAT) ? DAT_ID : (kind == ARR_TAG) ? TAG_ID : SF_ID;
  endfunction

  function automatic void drive_row(input arr_type_e kind, input int unsigned row,
                                    input logic write, input word_t data);
    case (kind)
      ARR_DAT: begin
        if (row < DAT_ROWS) begin
          ce[row < 256 ? M_LO : M_HI] = 1'b1;
          we[row < 256 ? M_LO : M_HI] = write;
          addr[row < 256 ? M_LO : M_HI] = 9'(row % 256);
          wd[row < 256 ? M_LO : M_HI] = data[127:0];
          ce[M_TOP] = 1'b1;
          we[M_TOP] = write;
          addr[M_TOP] = 9'(row);
          wd[M_TOP] = {127'b0, data[128]};
        end else begin
          for (int k = 0; k < 3; k++) begin
            ce[M_SPARE+k] = 1'b1;
            we[M_SPARE+k] = write;
            addr[M_SPARE+k] = 9'(row - DAT_ROWS);
            wd[M_SPARE+k] = 128'(data >> (46 * k)) & {82'b0, {46{1'b1}}};
          end
        end
      end
      // Unused macro bits carry junk that must come back unchanged
      ARR_TAG: begin
        ce[M_TAG] = 1'b1;
        we[M_TAG] = write;
        addr[M_TAG] = 9'(row);
        wd[M_TAG] = {23'h5A5A5A, data[104:0]};
      end
      default: begin
        ce[M_SF] = 1'b1;
        we[M_SF] = write;
        addr[M_SF] = 9'(row);
        wd[M_SF] = {64'b0, 3'b101, data[60:0]};
      end
    endcase
  endfunction

  function automatic word_t collect_row(input arr_type_e kind, input int unsigned row);
    word_t word = 'x;
    case (kind)
      ARR_DAT: begin
        if (row < DAT_ROWS) begin
          word[127:0] = rd[row < 256 ? M_LO : M_HI];
          word[128] = rd[M_TOP][0];
        end else begin
          for (int c = 0; c < DAT_PHYS_BITS; c++) word[c] = rd[M_SPARE+c/46][c%46];
        end
      end
      ARR_TAG: begin
        word[TAG_PHYS_BITS-1:0] = rd[M_TAG][TAG_PHYS_BITS-1:0];
        if (rd[M_TAG][127:105] !== 23'h5A5A5A) fail($sformatf("tag row %0d junk bits lost", row));
      end
      default: begin
        word[SF_PHYS_BITS-1:0] = rd[M_SF][SF_PHYS_BITS-1:0];
        if (rd[M_SF][63:61] !== 3'b101) fail($sformatf("SF row %0d junk bits lost", row));
      end
    endcase
    return word;
  endfunction

  // Test script. Checks are built as a list of actions in zero time and
  // run by one task, which keeps the compiled testbench small.
  typedef enum int unsigned {
    ACT_WRITE,
    ACT_EXPECT,
    ACT_IDLE,
    ACT_FAULT,
    ACT_CLEAR,
    ACT_TRACK,
    ACT_PLAIN
  } action_e;

  typedef struct {
    action_e act;
    arr_type_e kind;
    int unsigned row;
    word_t data;
    int unsigned count;
    bit flag;
    fault_t fault;
    string what;
  } action_t;

  action_t script[$];

  // Behavioural copy of the array under a tracked script
  bit tracking;
  word_t track_mem[];
  fault_q_t track_faults;

  function automatic action_t action(input action_e act, input arr_type_e kind);
    action_t a;
    a.act = act;
    a.kind = kind;
    a.row = 0;
    a.data = '0;
    a.count = 0;
    a.flag = 1'b0;
    a.fault = new_fault(FLT_STUCK_AT);
    a.what = "";
    return a;
  endfunction

  function automatic void do_write(input arr_type_e kind, input int unsigned row,
                                   input word_t data);
    action_t a = action(ACT_WRITE, kind);
    a.row = row;
    a.data = data;
    script.push_back(a);
  endfunction

  function automatic void do_expect(input arr_type_e kind, input int unsigned row,
                                    input word_t data, input string what);
    action_t a = action(ACT_EXPECT, kind);
    a.row = row;
    a.data = data;
    a.what = what;
    script.push_back(a);
  endfunction

  function automatic void do_idle(input int unsigned cycles);
    action_t a = action(ACT_IDLE, ARR_DAT);
    a.count = cycles;
    script.push_back(a);
  endfunction

  function automatic void do_fault(input arr_type_e kind, input fault_t f);
    action_t a = action(ACT_FAULT, kind);
    a.fault = f;
    script.push_back(a);
  endfunction

  function automatic void do_clear();
    script.push_back(action(ACT_CLEAR, ARR_DAT));
  endfunction

  // Reads of the array are then checked against the package semantics
  function automatic void do_track(input arr_type_e kind, input bit on);
    action_t a = action(ACT_TRACK, kind);
    a.flag = on;
    script.push_back(a);
  endfunction

  function automatic void do_plain(input int unsigned cycles, input bit all_macros);
    action_t a = action(ACT_PLAIN, ARR_DAT);
    a.count = cycles;
    a.flag = all_macros;
    script.push_back(a);
  endfunction

  // Plain behaviour: random traffic on the macros, checked against a plain
  // RAM per macro. Array macros take part only with all_macros, so that
  // plain macros can be checked while faults are set.
  task automatic check_plain(input int unsigned cycles, input bit all_macros);
    logic [127:0] model[NUM_MACROS][512];
    bit written[NUM_MACROS][512];
    logic [127:0] expected[NUM_MACROS];
    bit check_data[NUM_MACROS];
    bit check_x[NUM_MACROS];
    logic [127:0] width_mask;

    foreach (written[m, a]) written[m][a] = 1'b0;
    foreach (check_data[m]) begin
      check_data[m] = 1'b0;
      check_x[m] = 1'b0;
    end
    repeat (cycles) begin
      @(negedge clk);
      for (int m = 0; m < NUM_MACROS; m++) begin
        width_mask = (WIDTH[m] == 128) ? '1 : (128'(1) << WIDTH[m]) - 1;
        if (check_data[m] && (rd[m] & width_mask) !== expected[m]) begin
          fail($sformatf("plain: macro %0d read %h, expected %h", m, rd[m], expected[m]));
        end
        if (check_x[m] && four_state && (rd[m] & width_mask) !== ('x & width_mask)) begin
          fail($sformatf("plain: macro %0d read %h, expected X", m, rd[m]));
        end
        ce[m] = (all_macros || m >= M_PLAIN) && $urandom_range(3) != 0;
        we[m] = $urandom_range(1);
        addr[m] = 9'($urandom_range(DEPTH[m] - 1));
        wd[m] = {$urandom, $urandom, $urandom, $urandom} & width_mask;
        check_data[m] = ce[m] && !we[m] && written[m][addr[m]];
        check_x[m] = !ce[m] || we[m];
        expected[m] = model[m][addr[m]];
        if (ce[m] && we[m]) begin
          model[m][addr[m]] = wd[m];
          written[m][addr[m]] = 1'b1;
        end
      end
    end
    @(negedge clk);
    idle_pins();
  endtask

  // Each access is driven after a falling edge and sampled at the next
  // rising edge, in cycle `cycle`
  task automatic run_script();
    action_t a;
    word_t got;
    word_t mask;
    while (script.size() != 0) begin
      a = script.pop_front();
      mask = column_mask(0, phys_bits(a.kind));
      case (a.act)
        ACT_WRITE: begin
          @(negedge clk);
          if (tracking) sem_write(track_mem, track_faults, a.row, mask, a.data, cycle);
          drive_row(a.kind, a.row, 1'b1, a.data);
          @(negedge clk);
          idle_pins();
        end
        ACT_EXPECT: begin
          @(negedge clk);
          if (tracking) a.data = sem_read(track_mem, track_faults, a.row, cycle);
          drive_row(a.kind, a.row, 1'b0, '0);
          @(negedge clk);
          idle_pins();
          got = collect_row(a.kind, a.row);
          if (((got ^ a.data) & mask) !== '0) begin
            if (tracking && errors == 0) print_faults(id_of(a.kind));
            fail($sformatf("%s: array %0d row %0d read %h, expected %h", a.what, id_of(a.kind),
                           a.row, got & mask, a.data & mask));
          end
        end
        ACT_IDLE: repeat (a.count) @(negedge clk);
        ACT_FAULT: void'(add_fault(id_of(a.kind), a.fault));
        ACT_CLEAR: clear_all_faults();
        ACT_TRACK: begin
          tracking = a.flag;
          track_faults = get_faults(id_of(a.kind));
          track_mem = new[phys_rows(a.kind)];
          foreach (track_mem[r]) track_mem[r] = peek_word(id_of(a.kind), r);
        end
        default: check_plain(a.count, a.flag);
      endcase
    end
  endtask

  function automatic fault_t stuck(input int unsigned row, input int unsigned col,
                                   input logic value, input bit whole_column = 1'b0);
    fault_t f = new_fault(FLT_STUCK_AT);
    f.row = row;
    f.col = col;
    f.value = value;
    f.whole_column = whole_column;
    return f;
  endfunction

  function automatic fault_t transition(input int unsigned row, input int unsigned col,
                                        input logic up);
    fault_t f = new_fault(FLT_TRANSITION);
    f.row = row;
    f.col = col;
    f.up = up;
    return f;
  endfunction

  function automatic fault_t decoder(input fault_kind_e kind, input int unsigned row,
                                     input int unsigned other_row);
    fault_t f = new_fault(kind);
    f.row = row;
    f.aggr_row = other_row;
    return f;
  endfunction

  function automatic fault_t retention(input int unsigned row, input int unsigned col,
                                       input logic value, input longint unsigned cycles);
    fault_t f = new_fault(FLT_RETENTION);
    f.row = row;
    f.col = col;
    f.value = value;
    f.cycles = cycles;
    return f;
  endfunction

  // Directed checks of every fault class, on one array. Coordinates are
  // placed so that aggressor and victim sit in different macros of a data
  // array wherever they can.
  function automatic void check_classes(input arr_type_e kind);
    int unsigned rows = phys_rows(kind);
    int unsigned bits = phys_bits(kind);
    int unsigned spare_io = bits - 1;
    int unsigned spare1 = rows - 3;
    int unsigned last = rows - 1;
    int unsigned high = (kind == ARR_DAT) ? 300 : 100;
    word_t ones;
    word_t word;
    fault_t f;

    ones = column_mask(0, bits);
    do_clear();

    // Stuck-at in a spare row on the spare I/O
    do_fault(kind, stuck(spare1, spare_io, 1'b0));
    do_write(kind, spare1, ones);
    word = ones;
    word[spare_io] = 1'b0;
    do_expect(kind, spare1, word, "SA0 spare I/O");
    do_clear();
    do_fault(kind, stuck(3, 7, 1'b1));
    do_write(kind, 3, '0);
    word = '0;
    word[7] = 1'b1;
    do_expect(kind, 3, word, "SA1");
    do_clear();
    do_write(kind, 3, '0);
    do_expect(kind, 3, '0, "SA1 cleared");

    // Whole stuck column, main and spare rows
    do_fault(kind, stuck(0, 11, 1'b1, 1'b1));
    do_write(kind, 4, '0);
    do_write(kind, last, '0);
    word = '0;
    word[11] = 1'b1;
    do_expect(kind, 4, word, "stuck column, main row");
    do_expect(kind, last, word, "stuck column, spare row");
    do_clear();

    // Transition faults
    do_fault(kind, transition(10, 5, 1'b1));
    do_write(kind, 10, '0);
    do_expect(kind, 10, '0, "TF up, write 0");
    do_write(kind, 10, ones);
    word = ones;
    word[5] = 1'b0;
    do_expect(kind, 10, word, "TF up, cannot rise");
    do_clear();
    do_fault(kind, transition(high, spare_io, 1'b0));
    do_write(kind, high, ones);
    do_expect(kind, high, ones, "TF down, write 1");
    do_write(kind, high, '0);
    word = '0;
    word[spare_io] = 1'b1;
    do_expect(kind, high, word, "TF down, cannot fall");
    do_clear();

    // Cluster: a block of rows and columns stuck at 1
    begin
      fault_t block = new_fault(FLT_BLOCK);
      block.row = 20;
      block.rows = 3;
      block.col = 7;
      block.cols = 3;
      block.value = 1'b1;
      do_fault(kind, block);
      do_write(kind, 21, '0);
      word = '0;
      word[9:7] = 3'b111;
      do_expect(kind, 21, word, "block stuck at 1");
      do_write(kind, 23, '0);
      do_expect(kind, 23, '0, "row below the block");
      do_clear();
    end

    // Dead macro: the first macro of the array (and, for data, one of the
    // spare-row macros) holds a fixed word whatever is written
    begin
      fault_t dead = new_fault(FLT_BLOCK);
      void'(macro_region(id_of(kind), 0, dead.row, dead.rows, dead.col, dead.cols));
      dead.garbage = 1'b1;
      do_fault(kind, dead);
      for (int pass = 0; pass < 2; pass++) begin
        do_write(kind, 5, pass ? ones : '0);
        word = pass ? ones : '0;
        for (int unsigned c = dead.col; c < dead.col + dead.cols; c++) word[c] = garbage_bit(5, c);
        do_expect(kind, 5, word, pass ? "dead macro after ones" : "dead macro after zeros");
      end
      do_clear();
      if (kind == ARR_DAT) begin
        void'(macro_region(id_of(kind), 4, dead.row, dead.rows, dead.col, dead.cols));
        do_fault(kind, dead);
        do_write(kind, spare1, ones);
        word = ones;
        for (int unsigned c = 46; c < 92; c++) word[c] = garbage_bit(spare1, c);
        do_expect(kind, spare1, word, "dead spare-row macro");
        do_write(kind, 300, ones);
        do_expect(kind, 300, ones, "main row beside a dead spare-row macro");
        do_clear();
      end
    end

    // Inversion coupling, main aggressor, victim in the last spare row
    do_fault(kind, coupling(FLT_CF_INV, 12, 0, 1'b1, last, 40, 1'b0));
    do_write(kind, last, '0);
    do_write(kind, 12, '0);
    do_write(kind, 12, 129'd1);
    word = '0;
    word[40] = 1'b1;
    do_expect(kind, last, word, "CFin up, rise inverts");
    do_write(kind, 12, 129'd1);
    do_expect(kind, last, word, "CFin up, no transition");
    do_write(kind, 12, '0);
    do_expect(kind, last, word, "CFin up, fall ignored");
    do_write(kind, 12, 129'd1);
    do_expect(kind, last, '0, "CFin up, second rise");
    do_clear();

    // Idempotent coupling, aggressor on the spare I/O of a spare row
    do_fault(kind, coupling(FLT_CF_ID, spare1, spare_io, 1'b0, 0, 33, 1'b1));
    do_write(kind, 0, '0);
    do_write(kind, spare1, ones);
    do_expect(kind, 0, '0, "CFid down, rise ignored");
    do_write(kind, spare1, '0);
    word = '0;
    word[33] = 1'b1;
    do_expect(kind, 0, word, "CFid down, fall sets victim");
    do_write(kind, spare1, ones);
    do_write(kind, spare1, '0);
    do_expect(kind, 0, word, "CFid down, idempotent");
    do_clear();

    // State coupling
    do_fault(kind, coupling(FLT_CF_ST, 40, 3, 1'b1, 41, 3, 1'b0));
    do_write(kind, 40, '0);
    do_write(kind, 41, ones);
    do_expect(kind, 41, ones, "CFst, aggressor 0");
    do_write(kind, 40, ones);
    word = ones;
    word[3] = 1'b0;
    do_expect(kind, 41, word, "CFst, aggressor enters 1");
    do_write(kind, 41, ones);
    do_expect(kind, 41, word, "CFst, victim write held");
    do_write(kind, 40, '0);
    do_expect(kind, 41, word, "CFst, aggressor leaves 1");
    do_write(kind, 41, ones);
    do_expect(kind, 41, ones, "CFst, victim free again");
    do_clear();

    // Aggressor and victim in one word: the effect follows the store
    do_fault(kind, coupling(FLT_CF_INV, 50, 2, 1'b1, 50, 9, 1'b0));
    do_write(kind, 50, '0);
    do_write(kind, 50, 129'h4);
    do_expect(kind, 50, 129'h204, "CFin in one word");
    do_clear();

    // Linked pair: the later fault masks the earlier one
    f = coupling(FLT_CF_ID, 5, 0, 1'b1, 9, 0, 1'b1);
    f.link = 1;
    do_fault(kind, f);
    f = coupling(FLT_CF_ID, 7, 0, 1'b1, 9, 0, 1'b0);
    f.link = 1;
    do_fault(kind, f);
    do_write(kind, 5, '0);
    do_write(kind, 7, '0);
    do_write(kind, 9, '0);
    do_write(kind, 5, 129'd1);
    do_expect(kind, 9, 129'd1, "linked, first fault");
    do_write(kind, 7, 129'd1);
    do_expect(kind, 9, '0, "linked, second fault");
    do_clear();

    // Decoder: a row reaching another row
    do_fault(kind, decoder(FLT_AF_MAP, 100, 101));
    do_write(kind, 101, ones);
    do_write(kind, 100, 129'h5);
    do_expect(kind, 101, 129'h5, "AF map, other row written");
    do_expect(kind, 100, 129'h5, "AF map, row reads other");
    do_clear();

    // Decoder: a row that also writes a spare row
    do_fault(kind, decoder(FLT_AF_MULTI, 20, spare1));
    do_write(kind, spare1, ones);
    do_write(kind, 20, 129'h9);
    do_expect(kind, spare1, 129'h9, "AF multi, spare row written");
    do_expect(kind, 20, 129'h9, "AF multi, own row");
    do_write(kind, spare1, 129'h3);
    do_expect(kind, 20, 129'h9, "AF multi, read is single");
    do_clear();

    // Retention
    do_fault(kind, retention(high, 20, 1'b0, 50));
    do_write(kind, high, ones);
    do_idle(10);
    do_expect(kind, high, ones, "DRF, before the retention time");
    do_idle(50);
    word = ones;
    word[20] = 1'b0;
    do_expect(kind, high, word, "DRF, decayed");
    do_write(kind, high, ones);
    do_expect(kind, high, ones, "DRF, rewritten");
    do_clear();

    // A fault reaches no other array and no plain macro
    do_fault(kind, stuck(6, 0, 1'b1));
    do_fault(kind, stuck(0, 1, 1'b1, 1'b1));
    do_plain(300, 1'b0);
    for (int k = 0; k < 3; k++) begin
      if (arr_type_e'(k) != kind) begin
        do_write(arr_type_e'(k), 6, '0);
        do_expect(arr_type_e'(k), 6, '0, "fault leaked to another array");
      end
    end
    do_clear();
  endfunction

  // Random faults and traffic through the macros, checked against the
  // package semantics on a behavioural array
  function automatic void check_against_semantics(input arr_type_e kind, input int unsigned ops);
    int unsigned rows = phys_rows(kind);
    int unsigned bits = phys_bits(kind);
    word_t mask;
    int unsigned row;

    mask = column_mask(0, bits);
    do_clear();
    for (int n = 0; n < 6; n++) begin
      row = $urandom_range(rows - 1);
      case ($urandom_range(5))
        0: do_fault(kind, stuck(row, $urandom_range(bits - 1), 1'($urandom)));
        1: do_fault(kind, transition(row, $urandom_range(bits - 1), 1'($urandom)));
        2: do_fault(kind, coupling(FLT_CF_INV, (row + 1 + $urandom_range(rows - 2)) % rows,
                                   $urandom_range(bits - 1), 1'($urandom), row,
                                   $urandom_range(bits - 1), 1'b0));
        3: do_fault(kind, coupling(FLT_CF_ID, (row + 1 + $urandom_range(rows - 2)) % rows,
                                   $urandom_range(bits - 1), 1'($urandom), row,
                                   $urandom_range(bits - 1), 1'($urandom)));
        4: do_fault(kind, coupling(FLT_CF_ST, (row + 1 + $urandom_range(rows - 2)) % rows,
                                   $urandom_range(bits - 1), 1'($urandom), row,
                                   $urandom_range(bits - 1), 1'($urandom)));
        default: do_fault(kind, decoder(FLT_AF_MAP, row, (row + 1 + $urandom_range(rows - 2)) % rows));
      endcase
    end
    do_fault(kind, decoder(FLT_AF_MULTI, $urandom_range(rows - 3), rows - 2));
    do_fault(kind, retention($urandom_range(rows - 1), $urandom_range(bits - 1), 1'b1, 40));
    do_idle(2);
    do_track(kind, 1'b1);

    for (int r = 0; r < rows; r++) do_write(kind, r, random_word() & mask);
    for (int n = 0; n < ops; n++) begin
      if ($urandom_range(15) == 0) do_idle($urandom_range(60));
      row = $urandom_range(rows - 1);
      if ($urandom_range(1) == 0) do_write(kind, row, random_word() & mask);
      else do_expect(kind, row, '0, "semantics");
    end
    do_track(kind, 1'b0);
    do_clear();
  endfunction

  // The March algorithms against the fault classes the Built-In Self-Test
  // (BIST) overview, section 5, gives each of them, on the behavioural array
  function automatic void check_march_claims(input arr_type_e kind);
    int unsigned rows = phys_rows(kind);
    int unsigned bits = phys_bits(kind);
    int unsigned low = 7;
    int unsigned mid = rows / 2;
    int unsigned top = rows - 2;
    fault_q_t flist;
    fault_t f;
    string what;
    march_alg_e algs[4] = '{ALG_MATS_PLUS, ALG_MARCH_X, ALG_MARCH_CM, ALG_MARCH_B};
    table_t pause_table;

    // Fault sets by the first algorithm that must catch them
    fault_q_t sets[4][$];
    for (int v = 0; v < 2; v++) begin
      flist.delete();
      f = new_fault(FLT_STUCK_AT);
      f.row = mid;
      f.col = bits - 1;
      f.value = 1'(v);
      flist.push_back(f);
      sets[0].push_back(flist);
      flist.delete();
      f = new_fault(v == 0 ? FLT_AF_MAP : FLT_AF_MULTI);
      f.row = mid;
      f.aggr_row = low;
      flist.push_back(f);
      sets[0].push_back(flist);
      flist.delete();
      f.row = low;
      f.aggr_row = top;
      flist.push_back(f);
      sets[0].push_back(flist);
      flist.delete();
      f = new_fault(FLT_TRANSITION);
      f.row = mid;
      f.col = 3;
      f.up = 1'(v);
      flist.push_back(f);
      sets[1].push_back(flist);
    end
    for (int v = 0; v < 8; v++) begin
      for (int below = 0; below < 2; below++) begin
        flist.delete();
        flist.push_back(coupling(FLT_CF_INV, below ? low : top, 1, 1'(v), mid, 2, 1'b0));
        if (v < 2) sets[1].push_back(flist);
        flist.delete();
        flist.push_back(coupling(FLT_CF_ID, below ? low : top, 1, 1'(v), mid, 2, 1'(v >> 1)));
        if (v < 4) sets[2].push_back(flist);
        flist.delete();
        flist.push_back(coupling(FLT_CF_ST, below ? low : top, 1, 1'(v), mid, 2, 1'(v >> 1)));
        if (v < 4) sets[2].push_back(flist);
      end
    end
    flist.delete();
    flist.push_back(coupling(FLT_CF_ID, low, 0, 1'b1, mid, 0, 1'b1));
    flist.push_back(coupling(FLT_CF_ID, low + 1, 0, 1'b1, mid, 0, 1'b0));
    sets[3].push_back(flist);

    for (int a = 0; a < 4; a++) begin
      for (int level = 0; level <= a; level++) begin
        for (int s = 0; s < sets[level].size(); s++) begin
          flist = sets[level][s];
          if (!detects(flist, rom_table(algs[a]), kind)) begin
            what = "";
            foreach (flist[i]) what = {what, " ", fault_string(flist[i])};
            fail($sformatf("%s misses%s on %s", algs[a].name(), what, kind.name()));
          end
        end
      end
    end

    // Escapes that show the classes are not all trivially caught
    if (detects(sets[1][1], rom_table(ALG_MATS_PLUS), kind) &&
        detects(sets[1][0], rom_table(ALG_MATS_PLUS), kind))
      fail("MATS+ catches both transition faults");
    if (detects(sets[3][0], rom_table(ALG_MARCH_CM), kind)) fail("March C- catches the linked pair");

    // Retention beyond the longest write-to-read gap of the ROM tables
    pause_table = parse_table("E(w0) P(16000) E(r0,w1) P(16000) E(r1)");
    for (int v = 0; v < 2; v++) begin
      flist.delete();
      f = new_fault(FLT_RETENTION);
      f.row = mid;
      f.col = 4;
      f.value = 1'(v);
      f.cycles = 12000;
      flist.push_back(f);
      foreach (algs[a]) begin
        if (detects(flist, rom_table(algs[a]), kind)) begin
          fail($sformatf("%s catches %s", algs[a].name(), fault_string(f)));
        end
      end
      if (!detects(flist, pause_table, kind)) fail($sformatf("pause table misses %s", fault_string(f)));
    end
  endfunction

  function automatic void check_lengths();
    int unsigned expected[4] = '{5, 6, 10, 17};
    march_alg_e algs[4] = '{ALG_MATS_PLUS, ALG_MARCH_X, ALG_MARCH_CM, ALG_MARCH_B};
    foreach (algs[a]) begin
      if (table_ops(rom_table(algs[a])) != expected[a]) fail($sformatf("%s length", algs[a].name()));
    end
  endfunction

  // A repair exists for a set of failing cells: one excluded column (the
  // spare I/O or a failing column), every main row failing elsewhere on a
  // spare row that fails nowhere else
  function automatic bit repairable(input arr_type_e kind, input cell_t fails[$]);
    int unsigned main_rows = phys_rows(kind) - NUM_SPARE_ROWS;
    int unsigned columns[$];
    int found[$];
    bit needed[int unsigned];
    bit bad_spare[NUM_SPARE_ROWS];
    int unsigned usable;
    columns.push_back(phys_bits(kind) - 1);
    foreach (fails[i]) begin
      found = columns.find_first_index(x) with (x == fails[i].col);
      if (found.size() == 0) columns.push_back(fails[i].col);
    end
    foreach (columns[c]) begin
      needed.delete();
      bad_spare = '{default: 1'b0};
      foreach (fails[i]) begin
        if (fails[i].col == columns[c]) continue;
        if (fails[i].row < main_rows) needed[fails[i].row] = 1'b1;
        else bad_spare[fails[i].row-main_rows] = 1'b1;
      end
      usable = 0;
      foreach (bad_spare[k]) usable += !bad_spare[k];
      if (needed.num() <= usable) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every faulty array of a population, run through March C- on the
  // behavioural array, must fail and be repairable
  function automatic void check_population_maps(input string label);
    word_t mem[];
    fault_q_t flist;
    cell_t fails[$];
    longint unsigned model_cycle;
    arr_type_e kind;
    for (int unsigned id = 0; id < NUM_ARRAYS; id++) begin
      if (faults[id].size() == 0) continue;
      kind = array_type(ARRAY_ID_W'(id));
      mem = new[phys_rows(kind)];
      flist = get_faults(id);
      restamp(flist, 0);
      model_cycle = 0;
      fails.delete();
      void'(run_table(mem, flist, rom_table(ALG_INIT), kind, '0, 1'b0, model_cycle, fails));
      fails.delete();
      void'(run_table(mem, flist, rom_table(ALG_MARCH_CM), kind, '0, 1'b0, model_cycle, fails));
      if (fails.size() == 0) fail($sformatf("%s: array %0d passes March C-", label, id));
      if (!repairable(kind, fails)) begin
        fail($sformatf("%s: array %0d is not repairable", label, id));
        print_faults(id);
      end
    end
  endfunction

  // Population draws: counts, repeatability and repairable maps
  function automatic void check_population();
    int unsigned count;
    int unsigned total_a;
    int unsigned total_b;
    count = populate(7, 5);
    if (count != 9 || num_faulty_arrays() != 9) fail($sformatf("populate drew %0d arrays", count));
    total_a = 0;
    for (int id = 0; id < NUM_ARRAYS; id++) total_a += faults[id].size() * (id + 1);
    void'(populate(7, 5));
    total_b = 0;
    for (int id = 0; id < NUM_ARRAYS; id++) total_b += faults[id].size() * (id + 1);
    if (total_a != total_b) fail("populate does not repeat for a seed");
    count = populate_column_heavy(3, 3, 2, 3);
    if (count < 6) fail($sformatf("column-heavy population has %0d arrays", count));
    check_population_maps("column-heavy seed 3");
    for (int unsigned seed = 1; seed <= 2; seed++) begin
      void'(populate(seed, 20));
      check_population_maps($sformatf("population seed %0d", seed));
    end
    clear_all_faults();
  endfunction

  function automatic bit macro_place(input string path, output macro_map_t map);
    foreach (places[p]) begin
      if (p.len() >= path.len() && p.substr(p.len() - path.len(), p.len() - 1) == path) begin
        map = places[p];
        return 1;
      end
    end
    return 0;
  endfunction

  // Sequence
  initial begin
    macro_map_t map;
    string which;
    arr_type_e kinds[$];
    logic probe;

    errors = 0;
    cycle = 0;
    tracking = 1'b0;
    probe = 1'bx;
    four_state = (probe === 1'bx);
    idle_pins();
    if (!$value$plusargs("array=%s", which)) which = "dat";
    case (which)
      "dat": kinds.push_back(ARR_DAT);
      "tag": kinds.push_back(ARR_TAG);
      "sf": kinds.push_back(ARR_SF);
      default: fail($sformatf("unknown +array=%s", which));
    endcase
    repeat (2) @(negedge clk);

    if (arrays_registered() != 3) fail($sformatf("%0d arrays registered, expected 3", arrays_registered()));
    if (!macro_place("g_bank[2].u_bank_port.g_dat[5].u_collar.u_ram.g_spare[2].u_spare", map) ||
        !map.mapped || map.id != DAT_ID || map.col_base != 92 || map.cols != 37 ||
        map.row_base != DAT_ROWS)
      fail("spare macro 2 misplaced");
    if (!macro_place("g_bank[1].u_bank_port.g_tag[3].u_collar.u_ram.u_main", map) ||
        !map.mapped || map.id != TAG_ID || map.cols != TAG_PHYS_BITS)
      fail("tag macro misplaced");
    if (!macro_place("g_spare[1].u_spare.u_collar.u_ram.g_split.u_main_hi", map) || !map.mapped ||
        map.id != SPARE_ID_BASE + 1 || map.row_base != 256 || map.cols != DAT_BITS)
      fail("spare array macro misplaced");
    if (!macro_place("u_plain_256x128", map) || map.mapped || !macro_place("u_plain_256x64", map) ||
        map.mapped || !macro_place("g_decoy[2].g_bank_0.g_dat[5].u_ram.u_main_lo", map) ||
        map.mapped)
      fail("a plain macro took a place in an array");

    do_plain(3000, 1'b1);
    do_plain(3000, 1'b0);
    foreach (kinds[k]) begin
      check_classes(kinds[k]);
      check_against_semantics(kinds[k], 3000);
    end
    do_plain(1000, 1'b1);
    run_script();

    check_lengths();
    check_population();
    foreach (kinds[k]) check_march_claims(kinds[k]);

    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $error("cnm_vinfra_models_tb failed");
    end
    $finish;
  end

endmodule
