// Register block of the online engine, its event log, the initialized vector
// and the migration command
module cnm_online_regs
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    output onl_cfg_t o_cfg,

    // Engine status and events
    input logic       [15:0] i_status,
    input logic              i_slice_done,
    input logic              i_abort,
    input logic              i_log_valid,
    input log_entry_t        i_log,

    // Migration command, pending until the engine takes it
    output mig_cmd_t       o_mig_cmd,
    input  logic           i_mig_take,
    input  logic     [2:0] i_mig_status,

    // Initialized arrays
    input  logic                      i_poweron_done,
    input  logic                      i_func_en,
    input  logic                      i_reload,
    output logic [NUM_DAT_ARRAYS-1:0] o_init
);

  localparam int unsigned LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_CNT_W = LOG_PTR_W + 1;
  localparam int unsigned MASK_WORDS = NUM_DAT_ARRAYS / 32;
  localparam int unsigned MASK_SEL_W = $clog2(MASK_WORDS);

  // Settings
  logic enable_r;
  logic [1:0] alg_r;
  logic [NUM_DAT_ARRAYS-1:0] mask_r;
  logic [23:0] interval_r;
  logic [7:0] starve_r;
  logic [3:0] retry_r;
  logic [23:0] timeout_r;
  logic [NUM_DAT_ARRAYS-1:0] init_r;

  // Counters
  logic [15:0] slices_r;
  logic [15:0] aborts_r;
  logic [7:0] repaired_r;
  logic [7:0] transient_r;
  logic [7:0] errors_r;
  logic [7:0] not_init_r;
  logic [7:0] lost_r;

  // Log FIFO
  log_entry_t log_mem_r[LOG_DEPTH];
  logic [LOG_PTR_W-1:0] log_rd_r;
  logic [LOG_PTR_W-1:0] log_wr_r;
  logic [LOG_CNT_W-1:0] log_count_r;

  // Bus
  logic ack_r;
  logic err_r;
  logic [31:0] rdata_r;
  logic take;
  logic take_write;
  logic [UNIT_REG_W-1:0] offset;
  logic known;
  logic [31:0] rdata;
  logic log_pop;
  logic log_push;
  logic poweron_done_q;
  logic func_en_q;
  logic refused;

  // Migration command
  mig_cmd_t mig_r;
  logic mig_running;
  logic [1:0] mig_step;

  assign mig_running = i_mig_status[0];
  assign mig_step = mig_r.valid ? 2'd0 : i_mig_status[2:1];

  // Register words of the mask and the initialized vector. The word index is
  // as wide as the word count, so a read stays inside the vector.
  logic [MASK_WORDS-1:0][31:0] mask_words;
  logic [MASK_WORDS-1:0][31:0] init_words;
  logic [MASK_SEL_W-1:0] mask_sel;
  logic [MASK_SEL_W-1:0] init_sel;

  assign mask_words = mask_r;
  assign init_words = init_r;
  assign mask_sel = MASK_SEL_W'(offset - ONL_MASK0);
  assign init_sel = MASK_SEL_W'(offset - ONL_INIT0);

  assign take = i_reg_req.valid && !ack_r;
  assign take_write = take && i_reg_req.write;
  assign offset = i_reg_req.addr[UNIT_REG_W-1:0];

  // Read decode
  always_comb begin
    known = 1'b1;
    rdata = '0;
    case (offset)
      ONL_CTRL: rdata[2:0] = {alg_r, enable_r};
      ONL_MASK0, ONL_MASK0 + 5'd1, ONL_MASK0 + 5'd2, ONL_MASK0 + 5'd3: rdata = mask_words[mask_sel];
      ONL_INTERVAL: rdata[23:0] = interval_r;
      ONL_STARVE: rdata[7:0] = starve_r;
      ONL_RETRY: rdata[3:0] = retry_r;
      ONL_TIMEOUT: rdata[23:0] = timeout_r;
      ONL_STATUS: rdata[15:0] = i_status;
      ONL_SLICES: rdata = {aborts_r, slices_r};
      ONL_COUNTS: rdata = {not_init_r, errors_r, transient_r, repaired_r};
      ONL_LOG_STATUS: rdata = {16'd0, lost_r, 4'd0, 4'(log_count_r)};
      ONL_MIGRATE: begin
        rdata[10:0] = {mig_r.bank, mig_r.way, 1'b0, mig_step, mig_r.valid || mig_running};
      end
      ONL_LOG: begin
        if (log_count_r != '0) begin
          rdata[31] = 1'b1;
          rdata[27:24] = log_mem_r[log_rd_r].kind;
          rdata[22:16] = log_mem_r[log_rd_r].id;
          rdata[ROW_W-1:0] = log_mem_r[log_rd_r].addr;
        end
      end
      ONL_INIT0, ONL_INIT0 + 5'd1, ONL_INIT0 + 5'd2, ONL_INIT0 + 5'd3: rdata = init_words[init_sel];
      default: known = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      err_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      ack_r   <= take;
      err_r   <= take && (!known || refused);
      rdata_r <= (take && !i_reg_req.write) ? rdata : '0;
    end
  end

  // A second migration command while one is pending or running is refused
  assign refused = take_write && offset == ONL_MIGRATE && (mig_r.valid || mig_running);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mig_r <= '0;
    end else if (take_write && offset == ONL_MIGRATE && !refused) begin
      mig_r <= '{valid: 1'b1, bank: i_reg_req.wdata[6:4], way: i_reg_req.wdata[3:0]};
    end else if (i_mig_take) begin
      mig_r.valid <= 1'b0;
    end
  end

  assign o_mig_cmd = mig_r;

  assign o_reg_rsp.ack   = ack_r;
  assign o_reg_rsp.err   = err_r;
  assign o_reg_rsp.rdata = rdata_r;

  // Settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r   <= 1'b0;
      alg_r      <= ONL_ALG_RESET;
      mask_r     <= '1;
      interval_r <= ONL_INTERVAL_RESET;
      starve_r   <= ONL_STARVE_RESET;
      retry_r    <= ONL_RETRY_RESET;
      timeout_r  <= ONL_TIMEOUT_RESET;
    end else if (take_write) begin
      case (offset)
        ONL_CTRL: {alg_r, enable_r} <= i_reg_req.wdata[2:0];
        ONL_MASK0, ONL_MASK0 + 5'd1, ONL_MASK0 + 5'd2, ONL_MASK0 + 5'd3:
        mask_r[32*(offset-ONL_MASK0)+:32] <= i_reg_req.wdata;
        ONL_INTERVAL: interval_r <= i_reg_req.wdata[23:0];
        ONL_STARVE: starve_r <= (i_reg_req.wdata[7:0] == '0) ? 8'd1 : i_reg_req.wdata[7:0];
        ONL_RETRY: retry_r <= i_reg_req.wdata[3:0];
        ONL_TIMEOUT: timeout_r <= (i_reg_req.wdata[23:0] == '0) ? 24'd1 : i_reg_req.wdata[23:0];
        default: ;
      endcase
    end
  end

  assign o_cfg.enable = enable_r;
  assign o_cfg.alg = alg_r;
  assign o_cfg.mask = mask_r;
  assign o_cfg.interval = interval_r;
  assign o_cfg.starve = starve_r;
  assign o_cfg.retry = retry_r;
  assign o_cfg.timeout = timeout_r;

  // Initialized vector. The power-on flow writes every word, so every array
  // counts as initialized when it ends. A later RUN overwrites the contents
  // and clears the whole vector, and software sets bits again through INIT
  // once it has rewritten a way. A RELOAD keeps the contents and the vector.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poweron_done_q <= 1'b0;
      func_en_q <= 1'b0;
      init_r <= '0;
    end else begin
      poweron_done_q <= i_poweron_done;
      func_en_q <= i_func_en;
      if (take_write && offset >= ONL_INIT0 && offset < ONL_INIT0 + 5'(MASK_WORDS)) begin
        init_r[32*(offset-ONL_INIT0)+:32] <= i_reg_req.wdata;
      end
      if (i_poweron_done && !poweron_done_q) begin
        init_r <= '1;
      end else if (poweron_done_q && func_en_q && !i_func_en && !i_reload) begin
        init_r <= '0;
      end
    end
  end

  assign o_init = init_r;

  // Counters, cleared by a write to their register
  function automatic logic [7:0] sat_inc(input logic [7:0] value, input logic inc);
    return (inc && value != 8'hFF) ? value + 8'd1 : value;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slices_r    <= '0;
      aborts_r    <= '0;
      repaired_r  <= '0;
      transient_r <= '0;
      errors_r    <= '0;
      not_init_r  <= '0;
    end else if (take_write && offset == ONL_SLICES) begin
      slices_r <= '0;
      aborts_r <= '0;
    end else if (take_write && offset == ONL_COUNTS) begin
      repaired_r  <= '0;
      transient_r <= '0;
      errors_r    <= '0;
      not_init_r  <= '0;
    end else begin
      if (i_slice_done && slices_r != 16'hFFFF) begin
        slices_r <= slices_r + 16'd1;
      end
      if (i_abort && aborts_r != 16'hFFFF) begin
        aborts_r <= aborts_r + 16'd1;
      end
      repaired_r <= sat_inc(
          repaired_r, i_log_valid && (i_log.kind == LOG_REPAIRED || i_log.kind == LOG_MIGRATED)
      );
      transient_r <= sat_inc(transient_r, i_log_valid && i_log.kind == LOG_TRANSIENT);
      not_init_r <= sat_inc(not_init_r, i_log_valid && i_log.kind == LOG_NOT_INIT);
      errors_r <= sat_inc(
          errors_r,
          i_log_valid && (i_log.kind == LOG_UNLOCATED || i_log.kind == LOG_LOCK_TIMEOUT ||
                          i_log.kind == LOG_UNREPAIRABLE || i_log.kind >= LOG_SPARE_BAD)
      );
    end
  end

  // Log FIFO, popped by a read of LOG. A full FIFO counts the entry as lost.
  assign log_pop  = take && !i_reg_req.write && offset == ONL_LOG && log_count_r != '0;
  assign log_push = i_log_valid && (log_count_r != LOG_CNT_W'(LOG_DEPTH) || log_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_rd_r    <= '0;
      log_wr_r    <= '0;
      log_count_r <= '0;
      lost_r      <= '0;
    end else begin
      if (log_pop) begin
        log_rd_r <= log_rd_r + 1'b1;
      end
      if (log_push) begin
        log_wr_r <= log_wr_r + 1'b1;
      end
      log_count_r <= log_count_r + LOG_CNT_W'(log_push) - LOG_CNT_W'(log_pop);
      if (take_write && offset == ONL_LOG_STATUS) begin
        lost_r <= '0;
      end else begin
        lost_r <= sat_inc(lost_r, i_log_valid && !log_push);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_push) begin
      log_mem_r[log_wr_r] <= i_log;
    end
  end

  // Assertions
  a_ack_after_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |-> $past(i_reg_req.valid))
  else $error("online registers: ack without a request");

  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |=> !o_reg_rsp.ack)
  else $error("online registers: ack longer than one cycle");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_req.valid && !o_reg_rsp.ack |=> i_reg_req.valid && $stable(
      i_reg_req
  ))
  else $error("online registers: request dropped or changed before its ack");

  a_log_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count_r <= LOG_CNT_W'(LOG_DEPTH))
  else $error("online registers: log count past its depth");

  a_mig_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mig_take |-> mig_r.valid && !mig_running)
  else $error("online registers: migration taken without a pending command");

  a_log_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_wr_r - log_rd_r == LOG_PTR_W'(log_count_r))
  else $error("online registers: log pointers disagree with the count");

endmodule
