// Result file unit test against an array model
module tb_cnm_result_file;
  import cnm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned TRAFFIC_CYCLES = 20_000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;

  logic clear;
  logic clear_done;
  res_wr_t wr;
  res_rd_t rd;
  logic [RESULT_W-1:0] rdata;
  logic rvalid;

  logic [RESULT_W-1:0] model[NUM_ARRAYS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("FAIL tb_cnm_result_file: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  cnm_result_file u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_clear      (clear),
    .o_clear_done (clear_done),
    .i_wr         (wr),
    .i_rd         (rd),
    .o_rdata      (rdata),
    .o_rvalid     (rvalid)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  logic [ARRAY_ID_W-1:0] sampled_id;

  // Model follows every accepted write
  always @(posedge clk) begin
    if (rst_n && wr.valid) model[wr.id] <= wr.data;
    sampled_id <= rd.id;
  end

  // Read data is checked against the model as it stood when the macro was read
  always @(negedge clk) begin
    if (rst_n && rvalid) begin
      reads_checked++;
      if (rdata !== model[sampled_id]) begin
        fail($sformatf("read of %0d returned %h, expected %h", sampled_id, rdata,
                       model[sampled_id]));
      end
    end
  end

  task automatic do_clear(input int unsigned slack);
    int unsigned start;
    @(negedge clk);
    clear = 1'b1;
    start = cycle;
    @(negedge clk);
    clear = 1'b0;
    while (!clear_done) @(negedge clk);
    if (cycle - start > NUM_ARRAYS + 2 + slack) fail($sformatf("clear took %0d cycles", cycle - start));
    foreach (model[id]) model[id] = '0;
  endtask

  task automatic read_one(input int unsigned id, output logic [RESULT_W-1:0] data);
    rd.valid = 1'b1;
    rd.id = ARRAY_ID_W'(id);
    @(negedge clk);
    while (!rvalid) @(negedge clk);
    data = rdata;
    rd.valid = 1'b0;
  endtask

  task automatic check_all();
    for (int id = 0; id < NUM_ARRAYS; id++) begin
      logic [RESULT_W-1:0] data;
      read_one(id, data);
      @(negedge clk);
    end
  endtask

  // Writer and reader run side by side
  task automatic traffic(input int unsigned cycles);
    fork
      begin
        repeat (cycles) begin
          @(negedge clk);
          wr.valid = ($urandom_range(0, 2) == 0);
          wr.id = ARRAY_ID_W'($urandom_range(0, NUM_ARRAYS - 1));
          wr.data = $urandom;
        end
        @(negedge clk);
        wr.valid = 1'b0;
      end
      begin
        int unsigned stop;
        stop = cycle + cycles;
        while (cycle < stop) begin
          logic [RESULT_W-1:0] data;
          read_one($urandom_range(0, NUM_ARRAYS - 1), data);
          repeat ($urandom_range(0, 2)) @(negedge clk);
        end
      end
    join
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    wr = '0;
    rd = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Clear, then every entry reads zero
    do_clear(0);
    check_all();

    traffic(TRAFFIC_CYCLES);
    check_all();

    // Reset in mid-traffic keeps the RAM, and a read in the first cycle after reset works
    fork
      traffic(2_000);
      begin
        repeat (777) @(negedge clk);
        rst_n = 1'b0;
        repeat (6) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    wr = '0;
    rd = '0;
    @(negedge clk);
    rst_n = 1'b1;
    rd.valid = 1'b1;
    rd.id = 8'd5;
    @(negedge clk);
    if (!rvalid) fail("no read data in the cycle after the first cycle out of reset");
    rd.valid = 1'b0;
    check_all();

    do_clear(0);
    check_all();

    // Writes during the sweep delay it but never leave an entry uncleared.
    // They all go to the last entry, which the sweep reaches after them.
    traffic(1_000);
    fork
      do_clear(NUM_ARRAYS / 2);
      begin
        repeat (NUM_ARRAYS / 2) begin
          @(negedge clk);
          wr.valid = ($urandom_range(0, 1) == 0);
          wr.id = ARRAY_ID_W'(NUM_ARRAYS - 1);
          wr.data = $urandom;
        end
        @(negedge clk);
        wr.valid = 1'b0;
      end
    join
    check_all();

    $display("result file: %0d reads checked", reads_checked);
    if (reads_checked < 1000) fail("too few reads checked");
    if (errors == 0) begin
      $display("PASS tb_cnm_result_file");
    end else begin
      $display("FAIL tb_cnm_result_file: %0d errors", errors);
    end
    $finish;
  end

endmodule
