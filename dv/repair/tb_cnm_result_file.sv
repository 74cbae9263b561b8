// Result file unit test against an array model
module tb_cnm_result_file;
  import cnm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned TRAFFIC_CYCLES = 20_000;
  localparam int unsigned N_ENTRIES = 180;  // 176 cache arrays and 4 spare arrays

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned alloc_reads_checked;

  logic clear;
  logic clear_done;
  res_wr_t wr;
  res_rd_t rd;
  res_rd_t alloc_rd;
  logic [RESULT_W-1:0] rdata;
  logic rvalid;
  logic alloc_rvalid;

  logic [RESULT_W-1:0] model[N_ENTRIES];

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
    .i_rd           (rd),
    .i_alloc_rd     (alloc_rd),
    .o_rdata        (rdata),
    .o_rvalid       (rvalid),
    .o_alloc_rvalid (alloc_rvalid)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  logic [ARRAY_ID_W-1:0] sampled_id;
  logic [ARRAY_ID_W-1:0] alloc_sampled_id;

  // Model follows every accepted write
  always @(posedge clk) begin
    if (rst_n && wr.valid) model[wr.id] <= wr.data;
    sampled_id <= rd.id;
    alloc_sampled_id <= alloc_rd.id;
  end

  // Read data is checked against the model as it stood when the macro was
  // read. The two readers never get data in the same cycle.
  always @(negedge clk) begin
    if (rst_n && rvalid) begin
      reads_checked++;
      if (rdata !== model[sampled_id]) begin
        fail($sformatf("read of %0d returned %h, expected %h", sampled_id, rdata,
                       model[sampled_id]));
      end
    end
    if (rst_n && alloc_rvalid) begin
      alloc_reads_checked++;
      if (rvalid) fail("both readers answered in one cycle");
      if (rdata !== model[alloc_sampled_id]) begin
        fail($sformatf("allocation read of %0d returned %h, expected %h", alloc_sampled_id, rdata,
                       model[alloc_sampled_id]));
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
    if (cycle - start > N_ENTRIES + 2 + slack) fail($sformatf("clear took %0d cycles", cycle - start));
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

  // The allocation's reader, held until its data like the registers' reader
  task automatic alloc_read_one(input int unsigned id);
    alloc_rd.valid = 1'b1;
    alloc_rd.id = ARRAY_ID_W'(id);
    @(negedge clk);
    while (!alloc_rvalid) @(negedge clk);
    alloc_rd.valid = 1'b0;
  endtask

  task automatic check_all();
    for (int id = 0; id < N_ENTRIES; id++) begin
      logic [RESULT_W-1:0] data;
      read_one(id, data);
      @(negedge clk);
    end
  endtask

  // Writer and readers run side by side
  task automatic traffic(input int unsigned cycles, input bit two_readers = 0);
    fork
      if (two_readers) begin
        int unsigned stop;
        stop = cycle + cycles;
        while (cycle < stop) begin
          alloc_read_one($urandom_range(0, N_ENTRIES - 1));
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
      end
      begin
        repeat (cycles) begin
          @(negedge clk);
          wr.valid = ($urandom_range(0, 2) == 0);
          wr.id = ARRAY_ID_W'($urandom_range(0, N_ENTRIES - 1));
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
          read_one($urandom_range(0, N_ENTRIES - 1), data);
          repeat ($urandom_range(0, 2)) @(negedge clk);
        end
      end
    join
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    alloc_reads_checked = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    wr = '0;
    rd = '0;
    alloc_rd = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Clear, then every entry reads zero
    do_clear(0);
    check_all();

    traffic(TRAFFIC_CYCLES);
    check_all();

    // Both readers and the writer together
    traffic(TRAFFIC_CYCLES, 1);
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
      do_clear(N_ENTRIES / 2);
      begin
        repeat (N_ENTRIES / 2) begin
          @(negedge clk);
          wr.valid = ($urandom_range(0, 1) == 0);
          wr.id = ARRAY_ID_W'(N_ENTRIES - 1);
          wr.data = $urandom;
        end
        @(negedge clk);
        wr.valid = 1'b0;
      end
    join
    check_all();

    $display("result file: %0d reads and %0d allocation reads checked", reads_checked,
             alloc_reads_checked);
    if (reads_checked < 1000) fail("too few reads checked");
    if (alloc_reads_checked < 1000) fail("too few allocation reads checked");
    if (errors == 0) begin
      $display("PASS tb_cnm_result_file");
    end else begin
      $display("FAIL tb_cnm_result_file: %0d errors", errors);
    end
    $finish;
  end

endmodule
