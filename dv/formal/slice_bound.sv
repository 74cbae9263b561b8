// Slice bound proof of the online engine on 2-word ways, against any port
// traffic and any lock responder that keeps the handshake rules
module cnm_fml_slice_bound
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic func_en,
    input logic poweron_done,
    input logic fuse_busy,
    input logic stop,
    input logic hold,
    input logic reload,
    input reg_req_t reg_req,
    input onl_rsp_t rsp,
    input logic lock_gnt,
    input logic img_gnt,
    input logic [IMG_W-1:0] img_rdata,
    output logic env_ok,
    output logic bound_ok
);

  localparam int unsigned DEPTH = 2;
  localparam logic [7:0] MAX_STARVE = 8'd2;
  localparam logic [3:0] MAX_RETRY = 4'd2;
  localparam logic [23:0] MAX_TIMEOUT = 24'd4;

  // Design
  logic idle;
  reg_rsp_t reg_rsp;
  onl_cmd_t cmd;
  lock_req_t [NUM_BANKS-1:0] lock_req;
  entry_load_t entry_load;
  img_req_t img_req;
  img_rsp_t img_rsp;
  logic irq_repair;
  logic irq_error;

  cnm_online #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_func_en     (func_en),
      .i_poweron_done(poweron_done),
      .i_fuse_busy   (fuse_busy),
      .i_stop        (stop),
      .i_hold        (hold),
      .i_reload      (reload),
      .o_idle        (idle),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .o_cmd         (cmd),
      .i_rsp         ({NUM_BANKS{rsp}}),
      .o_lock_req    (lock_req),
      .i_lock_gnt    ({NUM_BANKS{lock_gnt}}),
      .o_entry_load  (entry_load),
      .o_img_req     (img_req),
      .i_img_rsp     (img_rsp),
      .o_irq_repair  (irq_repair),
      .o_irq_error   (irq_error)
  );

  logic started = 1'b0;
  logic lock_req_q;
  logic lock_gnt_q;
  logic [7:0] wait_count;
  logic [1:0] img_wait;
  logic [IMG_RD_LATENCY-1:0] img_read;
  onl_cfg_t cfg_q;

  assign img_rsp.gnt = img_gnt;
  assign img_rsp.rvalid = img_read[IMG_RD_LATENCY-1];
  assign img_rsp.rdata = img_rdata;

  always @(posedge clk) begin
    started <= 1'b1;
    lock_req_q <= u_dut.lock_req;
    lock_gnt_q <= lock_gnt;
    cfg_q <= u_dut.cfg;
    img_read <= {img_read[IMG_RD_LATENCY-2:0], img_req.valid && !img_req.write && img_gnt};
    if (!cmd.op_valid || rsp.done) wait_count <= '0;
    else wait_count <= wait_count + 1'b1;
    if (!img_req.valid || img_gnt) img_wait <= '0;
    else if (img_wait != 2'd3) img_wait <= img_wait + 1'b1;
  end

  // Environment. The engine's own modules carry assertions that the proof
  // reader does not take, so the script reads without assertions and turns
  // these two outputs into the assumption and the assertion.
  always @(*) begin
    env_ok = 1'b1;
    if (!started) env_ok &= !rst_n;

    // Settings: fixed, and within the reduced limits
    if (started) env_ok &= u_dut.cfg == cfg_q;
    env_ok &= u_dut.cfg.starve != '0 && u_dut.cfg.starve <= MAX_STARVE;
    env_ok &= u_dut.cfg.retry <= MAX_RETRY;
    env_ok &= u_dut.cfg.timeout != '0 && u_dut.cfg.timeout <= MAX_TIMEOUT;

    // Port: an operation is taken at the latest after the starvation
    // interval, a write hit or cancel only with a functional write, and no
    // write reaches the way while the grant is high
    if (rsp.done) env_ok &= cmd.op_valid;
    if (rsp.dropped) env_ok &= rsp.done && cmd.op_write;
    if (cmd.op_valid && wait_count >= u_dut.cfg.starve) env_ok &= rsp.done;
    if (rsp.wr_current) env_ok &= rsp.wr_hit;
    if (u_dut.lock_req && lock_gnt) env_ok &= !rsp.wr_hit;

    // Lock responder: the grant rises only on a request, stays up while the
    // request does, and drops in the cycle after the request drops
    if (started && !lock_gnt_q && lock_gnt) env_ok &= lock_req_q;
    if (started && lock_gnt_q && lock_req_q) env_ok &= lock_gnt;
    if (started && !lock_req_q) env_ok &= !lock_gnt;

    // Repair image: only requests are granted, a read waits only for fuse
    // programming, and nothing else waits more than one cycle
    if (img_gnt) env_ok &= img_req.valid && !(fuse_busy && !img_req.write);
    if (img_req.valid && img_wait != '0 && !(fuse_busy && !img_req.write)) env_ok &= img_gnt;
  end

  // The slice bound of the engine, counted as the engine does it
  localparam longint OP_CYCLES = 256 + 8;
  localparam longint ATTEMPT_CYCLES = longint'(DEPTH) * (32 * OP_CYCLES + 8) + 64;
  localparam longint RESTORE_CYCLES = longint'(DEPTH) * (3 * OP_CYCLES + 4) + 64;
  localparam longint REPAIR_CYCLES = NUM_SPARE_ROWS * (5 * OP_CYCLES + 64) + 256;

  logic in_slice;
  logic [19:0] slice_cycles;
  logic [19:0] slice_bound;

  assign in_slice = u_dut.in_slice;
  assign slice_bound = 20'((longint'(u_dut.cfg.retry) + 4) * (ATTEMPT_CYCLES + RESTORE_CYCLES) +
      2 * longint'(u_dut.cfg.timeout) + REPAIR_CYCLES + 2 * OP_CYCLES);

  always @(posedge clk) begin
    if (!rst_n || !in_slice) slice_cycles <= '0;
    else if (!(u_dut.state_r == ONL_REPAIR && fuse_busy)) slice_cycles <= slice_cycles + 1'b1;
  end

  assign bound_ok = !(started && rst_n && func_en) || slice_cycles <= slice_bound;

endmodule
