// Full-size repair chain: load and check through every collar and spare map, a stuck chain net and a random image
module tb_chain_top;
  import cnm_pkg::*;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned WATCHDOG_CYCLES = 300_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;
  logic func_ready;

  dat_req_t   [NUM_BANKS-1:0] dat_req = '0;
  logic       [NUM_BANKS-1:0] dat_ready;
  dat_rdata_t [NUM_BANKS-1:0] dat_rdata;
  tag_req_t   [NUM_BANKS-1:0] tag_req = '0;
  logic       [NUM_BANKS-1:0] tag_ready;
  tag_rdata_t [NUM_BANKS-1:0] tag_rdata;
  sf_req_t    [NUM_BANKS-1:0] sf_req = '0;
  logic       [NUM_BANKS-1:0] sf_ready;
  sf_rdata_t  [NUM_BANKS-1:0] sf_rdata;
  efuse_req_t efuse_req;
  efuse_rsp_t efuse_rsp;
  logic cc_test_mode;
  logic cc_clk_en;
  logic cc_scan_en;
  logic cc_tp_en;
  logic [NUM_SCAN_PATHS-1:0] cc_scan_in;
  logic cc_rst;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("FAIL chain_top: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  cnm_mbist_factory dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_tck           (tck),
    .i_trst_n        (trst_n),
    .i_tms           (tms),
    .i_tdi           (tdi),
    .o_tdo           (tdo),
    .o_tdo_oe        (tdo_oe),
    .i_bist_on_reset (1'b0),
    .i_lbist_on_reset(1'b0),
    .o_func_ready    (func_ready),
    .o_cc_test_mode  (cc_test_mode),
    .o_cc_clk_en     (cc_clk_en),
    .o_cc_scan_en    (cc_scan_en),
    .o_cc_tp_en      (cc_tp_en),
    .o_cc_scan_in    (cc_scan_in),
    .i_cc_scan_out   ('0),
    .o_cc_rst        (cc_rst),
    .i_dat_req       (dat_req),
    .o_dat_ready     (dat_ready),
    .o_dat_rdata     (dat_rdata),
    .i_tag_req       (tag_req),
    .o_tag_ready     (tag_ready),
    .o_tag_rdata     (tag_rdata),
    .i_sf_req        (sf_req),
    .o_sf_ready      (sf_ready),
    .o_sf_rdata      (sf_rdata),
    .o_efuse         (efuse_req),
    .i_efuse         (efuse_rsp)
  );

  cnm_efuse_model u_efuse (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_req   (efuse_req),
    .o_rsp   (efuse_rsp)
  );

  cnm_tap_bfm u_tap (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo),
    .i_tdo_oe (tdo_oe)
  );

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("chain_top: %s", what);
    end
  endtask

  // No session runs here, so the controller ports keep their idle values
  // once the power-on flow is done
  always @(negedge clk) begin
    if (rst_n && func_ready) begin
      check(cc_clk_en === 1'b1 && cc_test_mode === 1'b0 && cc_scan_en === 1'b0 &&
            cc_tp_en === 1'b0 && cc_rst === 1'b0 && !$isunknown(cc_scan_in),
            "cache controller test ports not idle outside a session");
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Repair registers of every collar, by array id, and the spare maps
  repair_reg_t collar_reg[NUM_ALL_ARRAYS];
  spare_map_t collar_map[NUM_SPARE_ARRAYS];

  for (genvar p = 0; p < NUM_SPARE_ARRAYS; p++) begin : g_peek_spare
    assign collar_reg[SPARE_ID_BASE+p] = {
      dut.u_core.g_pair[p].u_pair.u_spare.u_collar.o_spare,
      dut.u_core.g_pair[p].u_pair.u_spare.u_collar.o_col
    };
    assign collar_map[p] = dut.u_core.g_pair[p].u_pair.u_spare.u_collar.o_map;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_peek
    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_dat
      assign collar_reg[b*NUM_WAYS+w] = {
        dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_dat[w].u_collar.o_spare,
        dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_dat[w].u_collar.o_col
      };
    end
    for (genvar t = 0; t < TAGS_PER_BANK; t++) begin : g_tag
      assign collar_reg[TAG_ID_BASE+b*TAGS_PER_BANK+t] = {
        dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_tag[t].u_collar.o_spare,
        dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_tag[t].u_collar.o_col
      };
    end
    for (genvar f = 0; f < SFS_PER_BANK; f++) begin : g_sf
      assign collar_reg[SF_ID_BASE+b*SFS_PER_BANK+f] = {
        dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_sf[f].u_collar.o_spare,
        dut.u_core.g_pair[b/2].u_pair.g_bank[b%2].u_bank_port.g_sf[f].u_collar.o_col
      };
    end
  end

  // Random image written behind the repair distribution's back, and the
  // collar contents that the interface specification gives for it
  img_entry_t image[NUM_ALL_ARRAYS];
  img_map_t map_image[NUM_SPARE_ARRAYS];

  task automatic deposit_image();
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      map_image[p] = '0;
      map_image[p].map = SPARE_MAP_W'($urandom);
      map_image[p].map.valid = (p != 3) || ($urandom % 2);
      map_image[p].bad = (p == 1);
      map_image[p].fused = $urandom % 2;
      dut.u_core.u_repair_dist.u_ram.g_tile[0].g_256x64.u_macro.mem[IMG_MAP_BASE+p] = map_image[p];
    end
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      int rows;
      int base;
      rows = (id < TAG_ID_BASE || id >= SPARE_ID_BASE) ? DAT_ROWS : TAG_ROWS;
      base = $urandom % rows;
      image[id] = '0;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        image[id].spare[i].valid = ($urandom % 3) != 0;
        image[id].spare[i].row = ROW_W'((base + i * 37) % rows);
        image[id].spare[i].fused = $urandom % 2;
        image[id].retired[i] = ($urandom % 5) == 0;
      end
      image[id].col.valid = $urandom % 2;
      image[id].col.idx = BIT_IDX_W'($urandom % ((id < TAG_ID_BASE || id >= SPARE_ID_BASE) ? DAT_BITS :
                                                (id < SF_ID_BASE) ? TAG_BITS : SF_BITS));
      image[id].spio_retired = ($urandom % 8) == 0;
      dut.u_core.u_repair_dist.u_ram.g_tile[0].g_256x64.u_macro.mem[id] = image[id];
    end
  endtask

  task automatic check_collars();
    int bad;
    bad = 0;
    for (int p = 0; p < NUM_SPARE_ARRAYS; p++) begin
      spare_map_t want;
      want = map_image[p].map;
      want.valid = map_image[p].map.valid && !map_image[p].bad;
      if (collar_map[p] !== want) begin
        bad++;
        check(1'b0, $sformatf("spare %0d map %h, image gives %h", p, collar_map[p], want));
      end
    end
    for (int id = 0; id < NUM_ALL_ARRAYS; id++) begin
      repair_reg_t want;
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        want.spare[i].valid = image[id].spare[i].valid && !image[id].retired[i];
        want.spare[i].retired = image[id].retired[i];
        want.spare[i].row = image[id].spare[i].row;
      end
      want.col.valid = image[id].col.valid && !image[id].spio_retired;
      want.col.idx = image[id].col.idx;
      if (collar_reg[id] !== want) begin
        bad++;
        if (bad <= 5) begin
          check(1'b0, $sformatf("collar %0d holds %h, image gives %h", id, collar_reg[id], want));
        end
      end
    end
    check(bad == 0, $sformatf("%0d collars differ from the image", bad));
  endtask

  logic [31:0] status;
  logic [31:0] poweron;
  int unsigned start;

  initial begin
    u_tap.tap_reset();
    wait_cycles(8);
    rst_n = 1'b1;

    // Intact chain: load and check pass and the ports open
    start = cycle;
    wait (func_ready === 1'b1);
    u_tap.reg_read(REG_STATUS, status);
    u_tap.reg_read(REG_POWERON, poweron);
    check(status[ST_CHAIN_ERR] == 1'b0, $sformatf("intact chain reported an error, STATUS %h", status));
    check(status[ST_FUNC_READY] == 1'b1, "FUNC_READY clear after power-on");
    check(poweron >= 2 * CHAIN_LEN,
          $sformatf("power-on of %0d cycles cannot hold a load and a check of %0d bits", poweron, CHAIN_LEN));

    // A chain net stuck at 1 between the data and tag segments of bank 3
    force dut.u_core.chain_tag_in[3] = 1'b1;
    u_tap.reg_write(REG_CTRL, 32'h1 << CTRL_RELOAD);
    wait_cycles(4 * CHAIN_LEN);
    u_tap.reg_poll(REG_STATUS, 32'h1 << ST_BUSY, 32'h0, 100, status);
    check(status[ST_CHAIN_ERR] == 1'b1, $sformatf("stuck chain net not reported, STATUS %h", status));
    check(func_ready == 1'b0, "func_ready high after a failed chain check");
    check(dat_ready == '0 && tag_ready == '0 && sf_ready == '0, "a port ready after a failed chain check");

    // Repaired net: clear the error and reload
    release dut.u_core.chain_tag_in[3];
    u_tap.reg_write(REG_STATUS, 32'h1 << ST_CHAIN_ERR);
    u_tap.reg_write(REG_CTRL, 32'h1 << CTRL_RELOAD);
    wait_cycles(4 * CHAIN_LEN);
    u_tap.reg_poll(REG_STATUS, 32'h1 << ST_BUSY, 32'h0, 100, status);
    check(status[ST_CHAIN_ERR] == 1'b0, $sformatf("chain error after the net was repaired, STATUS %h", status));
    check(func_ready == 1'b1, "func_ready low after a good reload");

    // A random image reaches every collar and reads back clean
    deposit_image();
    u_tap.reg_write(REG_CTRL, 32'h1 << CTRL_RELOAD);
    wait_cycles(4 * CHAIN_LEN);
    u_tap.reg_poll(REG_STATUS, 32'h1 << ST_BUSY, 32'h0, 100, status);
    check(status[ST_CHAIN_ERR] == 1'b0, $sformatf("chain error with a random image, STATUS %h", status));
    check(func_ready == 1'b1, "func_ready low after a random image");
    check_collars();

    errors += u_tap.error_count;
    if (errors == 0) begin
      $display("PASS chain_top");
    end else begin
      $error("FAIL chain_top: %0d errors", errors);
    end
    $finish;
  end

endmodule
