// Signature unit test on the worked example of "Built-In Self-Test (BIST) overview", section 4
module tb_cnm_signature;
  import cnm_pkg::*;
  import cnm_repair_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned SEED = 32'd20261220;

  // Aliasing experiment
  localparam int unsigned RESPONSES = 200;
  localparam int unsigned TRIALS = 100_000;
  localparam int unsigned LANES = 50;
  localparam int unsigned ROUNDS = TRIALS / LANES;
  localparam real ERROR_RATE = 0.05;
  localparam logic [3:0] POLY4 = 4'b1100;  // x^4 + x^3 + 1
  localparam logic [7:0] POLY8 = 8'b1011_1000;  // x^8 + x^6 + x^5 + x^4 + 1
  localparam int unsigned CRC_RECORDS = 2000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL tb_cnm_signature: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  function automatic string q_order(input logic [3:0] state);
    return $sformatf("%b%b%b%b", state[0], state[1], state[2], state[3]);
  endfunction

  // Worked example: LFSR patterns into the example circuit, responses into the MISR
  logic lfsr_load;
  logic lfsr_en;
  logic [3:0] lfsr_state;
  logic misr4_load;
  logic misr4_en;
  logic [3:0] misr4_data;
  logic [3:0] misr4_state;

  cnm_lfsr #(
    .WIDTH (4),
    .POLY  (POLY4),
    .SEED  (4'b0001)
  ) u_lfsr (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_load  (lfsr_load),
    .i_seed  (4'b0001),
    .i_en    (lfsr_en),
    .o_state (lfsr_state)
  );

  cnm_misr #(
    .WIDTH (4),
    .POLY  (POLY4),
    .SEED  (4'b0000)
  ) u_misr4 (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_load  (misr4_load),
    .i_seed  (4'b0000),
    .i_en    (misr4_en),
    .i_data  (misr4_data),
    .o_state (misr4_state)
  );

  // Nodes a, b, c, d, e, y0, y1, y2, y3; node 9 means no fault
  localparam int unsigned NO_FAULT = 9;
  localparam string NODE_NAMES[9] = '{"a", "b", "c", "d", "e", "y0", "y1", "y2", "y3"};

  function automatic logic [3:0] example_circuit(input logic [3:0] abcd, input int unsigned node,
                                                 input logic value);
    logic [8:0] n;
    n[0] = abcd[3];
    n[1] = abcd[2];
    n[2] = abcd[1];
    n[3] = abcd[0];
    for (int k = 0; k < 4; k++) if (node == k) n[k] = value;
    n[4] = n[0] & n[1];
    if (node == 4) n[4] = value;
    n[5] = n[4] ^ n[2];
    n[6] = n[1] | n[3];
    n[7] = n[2] & n[3];
    n[8] = n[4] | n[3];
    for (int k = 5; k < 9; k++) if (node == k) n[k] = value;
    return {n[8], n[7], n[6], n[5]};
  endfunction

  // Runs the 15 patterns once and returns the signature and the responses
  task automatic run_example(input int unsigned node, input logic value, output logic [3:0] signature,
                             output logic [59:0] responses);
    @(negedge clk);
    lfsr_load = 1'b1;
    misr4_load = 1'b1;
    @(negedge clk);
    lfsr_load = 1'b0;
    misr4_load = 1'b0;
    for (int p = 0; p < 15; p++) begin
      logic [3:0] abcd;
      abcd = {lfsr_state[0], lfsr_state[1], lfsr_state[2], lfsr_state[3]};
      misr4_data = example_circuit(abcd, node, value);
      responses[p*4+:4] = misr4_data;
      misr4_en = 1'b1;
      lfsr_en = 1'b1;
      @(negedge clk);
    end
    misr4_en = 1'b0;
    lfsr_en = 1'b0;
    signature = misr4_state;
  endtask

  task automatic check_lfsr_sequence();
    // The document's 15 states, written q1 q2 q3 q4
    string expected[15] = '{"1000", "0100", "0010", "1001", "1100", "0110", "1011", "0101",
                            "1010", "1101", "1110", "1111", "0111", "0011", "0001"};
    @(negedge clk);
    lfsr_load = 1'b1;
    @(negedge clk);
    lfsr_load = 1'b0;
    for (int s = 0; s < 16; s++) begin
      string seen;
      seen = q_order(lfsr_state);
      if (seen != expected[s % 15]) begin
        fail($sformatf("LFSR state %0d is %s, expected %s", s, seen, expected[s % 15]));
      end
      lfsr_en = 1'b1;
      @(negedge clk);
    end
    lfsr_en = 1'b0;
  endtask

  task automatic check_example();
    logic [3:0] good;
    logic [59:0] good_responses;
    int unsigned detected;
    run_example(NO_FAULT, 1'b0, good, good_responses);
    $display("example: fault-free signature %s", q_order(good));
    if (q_order(good) != "0001") fail($sformatf("fault-free signature %s, expected 0001", q_order(good)));
    detected = 0;
    for (int node = 0; node < 9; node++) begin
      for (int value = 0; value < 2; value++) begin
        logic [3:0] signature;
        logic [59:0] responses;
        run_example(node, value[0], signature, responses);
        if (responses == good_responses) begin
          fail($sformatf("%s stuck at %0d does not change the responses", NODE_NAMES[node], value));
        end
        if (signature != good) detected++;
        else fail($sformatf("%s stuck at %0d aliases", NODE_NAMES[node], value));
        if (node == 4 && value == 0) begin
          $display("example: e stuck at 0 gives %s", q_order(signature));
          if (q_order(signature) != "1000") begin
            fail($sformatf("e stuck at 0 gives %s, expected 1000", q_order(signature)));
          end
        end
      end
    end
    $display("example: %0d of 18 stuck-at faults detected", detected);
  endtask

  // Aliasing: every lane runs its own trial on two registers per width, one
  // fed the fault-free responses and one the responses with bit errors
  logic alias_load;
  logic alias_en;
  logic [3:0] good4;
  logic [7:0] good8;
  logic [LANES-1:0][3:0] bad4;
  logic [LANES-1:0][7:0] bad8;
  logic [3:0] good4_state;
  logic [7:0] good8_state;
  logic [LANES-1:0][3:0] bad4_state;
  logic [LANES-1:0][7:0] bad8_state;

  cnm_misr #(
    .WIDTH (4),
    .POLY  (POLY4),
    .SEED  ('0)
  ) u_good4 (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_load  (alias_load),
    .i_seed  ('0),
    .i_en    (alias_en),
    .i_data  (good4),
    .o_state (good4_state)
  );

  cnm_misr #(
    .WIDTH (8),
    .POLY  (POLY8),
    .SEED  ('0)
  ) u_good8 (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_load  (alias_load),
    .i_seed  ('0),
    .i_en    (alias_en),
    .i_data  (good8),
    .o_state (good8_state)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cnm_misr #(
      .WIDTH (4),
      .POLY  (POLY4),
      .SEED  ('0)
    ) u_bad4 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_load  (alias_load),
      .i_seed  ('0),
      .i_en    (alias_en),
      .i_data  (bad4[lane]),
      .o_state (bad4_state[lane])
    );

    cnm_misr #(
      .WIDTH (8),
      .POLY  (POLY8),
      .SEED  ('0)
    ) u_bad8 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_load  (alias_load),
      .i_seed  ('0),
      .i_en    (alias_en),
      .i_data  (bad8[lane]),
      .o_state (bad8_state[lane])
    );
  end

  // Bernoulli bit errors drawn as geometric gaps between error positions
  function automatic int unsigned error_gap();
    real uniform;
    uniform = (real'($urandom) + 1.0) / 4294967296.0;
    return int'($floor($ln(uniform) / $ln(1.0 - ERROR_RATE)));
  endfunction

  task automatic draw_errors(input int unsigned width, output logic [RESPONSES-1:0][7:0] mask);
    int unsigned pos;
    mask = '0;
    pos = error_gap();
    while (pos < RESPONSES * width) begin
      mask[pos / width][pos % width] = 1'b1;
      pos += error_gap() + 1;
    end
  endtask

  task automatic check_aliasing();
    logic [RESPONSES-1:0][3:0] response4;
    logic [RESPONSES-1:0][7:0] response8;
    logic [LANES-1:0][RESPONSES-1:0][7:0] mask4;
    logic [LANES-1:0][RESPONSES-1:0][7:0] mask8;
    int unsigned with_error4;
    int unsigned with_error8;
    int unsigned aliased4;
    int unsigned aliased8;
    real rate4;
    real rate8;
    with_error4 = 0;
    with_error8 = 0;
    aliased4 = 0;
    aliased8 = 0;
    for (int r = 0; r < RESPONSES; r++) begin
      response4[r] = 4'($urandom);
      response8[r] = 8'($urandom);
    end
    for (int round = 0; round < ROUNDS; round++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        draw_errors(4, mask4[lane]);
        draw_errors(8, mask8[lane]);
      end
      @(negedge clk);
      alias_load = 1'b1;
      @(negedge clk);
      alias_load = 1'b0;
      alias_en = 1'b1;
      for (int r = 0; r < RESPONSES; r++) begin
        good4 = response4[r];
        good8 = response8[r];
        for (int lane = 0; lane < LANES; lane++) begin
          bad4[lane] = response4[r] ^ mask4[lane][r][3:0];
          bad8[lane] = response8[r] ^ mask8[lane][r];
        end
        @(negedge clk);
      end
      alias_en = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (mask4[lane] != '0) begin
          with_error4++;
          if (bad4_state[lane] == good4_state) aliased4++;
        end
        if (mask8[lane] != '0) begin
          with_error8++;
          if (bad8_state[lane] == good8_state) aliased8++;
        end
      end
    end
    rate4 = real'(aliased4) / real'(with_error4);
    rate8 = real'(aliased8) / real'(with_error8);
    $display("aliasing: 4 bits %0d of %0d trials with errors, %.3f%% (2^-4 = 6.250%%)", aliased4,
             with_error4, 100.0 * rate4);
    $display("aliasing: 8 bits %0d of %0d trials with errors, %.3f%% (2^-8 = 0.391%%)", aliased8,
             with_error8, 100.0 * rate8);
    if (rate4 < 0.8 / 16.0 || rate4 > 1.2 / 16.0) fail("4-bit aliasing rate outside 20% of 2^-4");
    if (rate8 < 0.8 / 256.0 || rate8 > 1.2 / 256.0) fail("8-bit aliasing rate outside 20% of 2^-8");
  endtask

  // Fuse CRC: the MISR as the fuse controller uses it against the software CRC
  logic crc_load;
  logic crc_en;
  logic crc_bit;
  logic [7:0] crc_state;

  cnm_misr #(
    .WIDTH (8),
    .POLY  (FUSE_CRC_POLY),
    .SEED  (FUSE_CRC_INIT)
  ) u_crc (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_load  (crc_load),
    .i_seed  (FUSE_CRC_INIT),
    .i_en    (crc_en),
    .i_data  ({7'b0, crc_bit}),
    .o_state (crc_state)
  );

  task automatic check_crc();
    int unsigned mismatches;
    mismatches = 0;
    for (int n = 0; n < CRC_RECORDS; n++) begin
      logic [31:0] word;
      word = $urandom;
      @(negedge clk);
      crc_load = 1'b1;
      @(negedge clk);
      crc_load = 1'b0;
      crc_en = 1'b1;
      for (int b = 30; b >= 8; b--) begin
        crc_bit = word[b];
        @(negedge clk);
      end
      crc_en = 1'b0;
      if (crc_state != sw_crc(word)) begin
        mismatches++;
        if (mismatches < 5) begin
          fail($sformatf("CRC of %h: register %h, software %h", word, crc_state, sw_crc(word)));
        end
      end
    end
    $display("crc: %0d random records, %0d mismatches", CRC_RECORDS, mismatches);
    if (mismatches != 0) fail("fuse CRC differs from the software CRC");
  endtask

  initial begin
    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    lfsr_load = 1'b0;
    lfsr_en = 1'b0;
    misr4_load = 1'b0;
    misr4_en = 1'b0;
    misr4_data = '0;
    alias_load = 1'b0;
    alias_en = 1'b0;
    good4 = '0;
    good8 = '0;
    bad4 = '0;
    bad8 = '0;
    crc_load = 1'b0;
    crc_en = 1'b0;
    crc_bit = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_lfsr_sequence();
    check_example();
    check_crc();
    check_aliasing();

    if (errors == 0) begin
      $display("PASS tb_cnm_signature");
    end else begin
      $display("FAIL tb_cnm_signature: %0d errors", errors);
    end
    $finish;
  end

endmodule
