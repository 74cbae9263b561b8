// Read-after-write proof of the online port over 8-word ways, with the cache
// side free, an online engine that keeps the rules of the data port, and the
// bank port as the memory that read_write_bank proves it to be
module cnm_fml_read_write
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic clk,
    input logic next_rst_n,
    input dat_req_t next_dat_req,
    input logic next_bp_ready,
    input logic next_bp_test_mode,
    input dat_rdata_t free_rdata,
    input port_cmd_e next_cmd_kind,
    input logic [WAY_W-1:0] next_cmd_way,
    input logic [ROW_W-1:0] next_cmd_ptr,
    input logic next_cmd_low_pol,
    input logic next_cmd_high_pol,
    input logic next_cmd_cur_pol,
    input logic next_new_op,
    input logic next_new_op_write,
    input logic [ROW_W-1:0] next_new_op_addr,
    input logic next_new_op_spare,
    input logic [DAT_BITS-1:0] next_free_wdata,
    input logic [7:0] next_starve,
    input logic next_pin_valid,
    input logic [ROW_W-1:0] next_pin_addr,
    input logic            next_watch_way,
    input logic [2:0]      next_watch_addr
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned WAYS = 2;

  logic started;

  // Inputs change only at the rising edge, as they would from flops
  logic rst_n = 1'b0;
  dat_req_t dat_req;
  logic bank_ready;
  logic bp_test_mode;
  port_cmd_e cmd_kind;
  logic [WAY_W-1:0] cmd_way;
  logic [ROW_W-1:0] cmd_ptr;
  logic cmd_low_pol;
  logic cmd_high_pol;
  logic cmd_cur_pol;
  logic new_op;
  logic new_op_write;
  logic [ROW_W-1:0] new_op_addr;
  logic new_op_spare;
  logic [DAT_BITS-1:0] free_wdata;
  logic [7:0] starve;
  logic pin_valid;
  logic [ROW_W-1:0] pin_addr;

  always @(posedge clk) begin
    rst_n <= next_rst_n;
    dat_req <= next_dat_req;
    bank_ready <= next_bp_ready;
    bp_test_mode <= next_bp_test_mode;
    cmd_kind <= next_cmd_kind;
    cmd_way <= next_cmd_way;
    cmd_ptr <= next_cmd_ptr;
    cmd_low_pol <= next_cmd_low_pol;
    cmd_high_pol <= next_cmd_high_pol;
    cmd_cur_pol <= next_cmd_cur_pol;
    new_op <= next_new_op;
    new_op_write <= next_new_op_write;
    new_op_addr <= next_new_op_addr;
    new_op_spare <= next_new_op_spare;
    free_wdata <= next_free_wdata;
    starve <= next_starve;
    pin_valid <= next_pin_valid;
    pin_addr <= next_pin_addr;
  end

  initial started = 1'b0;

  logic pin_valid_q;
  logic [ROW_W-1:0] pin_addr_q;

  always @(posedge clk) begin
    started <= 1'b1;
    pin_valid_q <= pin_valid;
    pin_addr_q <= pin_addr;
    if (!started) assume (!rst_n);
  end

  // Design
  onl_cmd_t cmd;
  onl_rsp_t rsp;
  dat_req_t bp_req;
  logic bp_spare;
  logic bp_ready;
  dat_rdata_t bp_rdata;
  logic dat_ready;
  dat_rdata_t dat_rdata;


  cnm_online_port #(
      .BANK (0),
      .DEPTH(DEPTH)
  ) u_op (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dat_req  (dat_req),
      .o_dat_ready(dat_ready),
      .o_dat_rdata(dat_rdata),
      .o_bp_req   (bp_req),
      .o_bp_spare (bp_spare),
      .i_bp_ready (bp_ready),
      .i_bp_test_mode(bp_test_mode),
      .i_bp_rdata (bp_rdata),
      .i_cmd      (cmd),
      .o_rsp      (rsp)
  );

  // Bank port as a memory: ready drops in reset, in test mode and at will,
  // as it does while the supply is not nominal or under a hold. A taken
  // write of the watched word is stored, and a taken read returns the
  // stored word in the next cycle. Every other read returns anything. Test
  // mode may change the words, so the reference forgets them there.
  logic [DAT_BITS-1:0] bank_word;
  logic bank_read_q;
  logic [DAT_BITS-1:0] bank_rdata_q;
  logic bank_go;

  // A request flagged for the spare goes to the pair's spare array, never
  // to the way (read_write_bank), so it leaves the memory alone
  assign bp_ready = bank_ready && rst_n;
  assign bank_go = bp_req.valid && bp_ready;
  assign bp_rdata = bank_read_q ? bank_rdata_q : free_rdata;

  always @(posedge clk) begin
    bank_read_q <= bank_go && !bp_req.write && !bp_spare && watched(bp_req.way, bp_req.addr);
    bank_rdata_q <= bank_word;
    if (bank_go && bp_req.write && !bp_spare && watched(bp_req.way, bp_req.addr)) begin
      bank_word <= bp_req.wdata;
    end
  end

  // Reference: the last functional write of one word of way 0 or 1, chosen
  // freely at the start, so the proof holds for every word
  logic watch_way;
  logic [2:0] watch_addr;
  logic [DAT_BITS-1:0] shadow;
  logic known;

  always @(posedge clk) begin
    if (!started) begin
      watch_way  <= next_watch_way;
      watch_addr <= next_watch_addr;
    end
  end

  function automatic logic watched(input logic [WAY_W-1:0] w, input logic [ROW_W-1:0] a);
    return w == WAY_W'(watch_way) && a == ROW_W'(watch_addr);
  endfunction

  // Engine side as the rules give it: the slice tables the engine has sent,
  // the polarity each word of the target way is stored in, and the pending
  // operation with the polarity its write leaves
  logic active;
  logic [WAY_W-1:0] way;
  logic [ROW_W-1:0] ptr;
  logic low_pol;
  logic high_pol;
  logic cur_pol;
  logic restoring;
  logic [ROW_W-1:0] rptr;
  logic rcur_pol;
  logic [DEPTH-1:0] stored_pol;

  logic op_valid;
  logic op_write;
  logic op_spare;
  logic [ROW_W-1:0] op_addr;
  logic [DAT_BITS-1:0] op_wdata;
  logic op_pol;

  function automatic logic table_pol(input logic [ROW_W-1:0] addr, input logic [ROW_W-1:0] p,
                                     input logic low, input logic high, input logic cur,
                                     input logic in_restore, input logic [ROW_W-1:0] rp,
                                     input logic rcur);
    logic pol;
    pol = (addr == p) ? cur : (addr < p) ? low : high;
    if (in_restore) begin
      if (addr < rp) pol = 1'b0;
      else if (addr == rp) pol = rcur;
    end
    return pol;
  endfunction

  // Tables after a command, for the consistency rules
  logic [ROW_W-1:0] next_ptr;
  logic next_low;
  logic next_high;
  logic next_cur;
  logic next_restoring;
  logic [ROW_W-1:0] next_rptr;
  logic next_rcur;
  logic consistent;
  logic all_true;

  always @(*) begin
    next_ptr = ptr;
    next_low = low_pol;
    next_high = high_pol;
    next_cur = cur_pol;
    next_restoring = restoring;
    next_rptr = rptr;
    next_rcur = rcur_pol;
    case (cmd_kind)
      PCMD_ELEM: begin
        next_ptr  = cmd_ptr;
        next_low  = cmd_low_pol;
        next_high = cmd_high_pol;
        next_cur  = cmd_cur_pol;
      end
      PCMD_STEP: begin
        next_ptr = cmd_ptr;
        next_cur = cmd_cur_pol;
      end
      PCMD_RESTORE: begin
        next_restoring = 1'b1;
        next_rptr = cmd_ptr;
        next_rcur = cmd_cur_pol;
      end
      PCMD_RSTEP: begin
        next_rptr = cmd_ptr;
        next_rcur = cmd_cur_pol;
      end
      default: ;
    endcase
    consistent = 1'b1;
    all_true = 1'b1;
    for (int a = 0; a < DEPTH; a++) begin
      if (stored_pol[a] != table_pol(ROW_W'(a), next_ptr, next_low, next_high, next_cur,
                                     next_restoring, next_rptr, next_rcur)) begin
        consistent = 1'b0;
      end
      if (stored_pol[a]) all_true = 1'b0;
    end
  end

  assign cmd.bank = '0;
  assign cmd.way = cmd_way;
  assign cmd.cmd = cmd_kind;
  assign cmd.ptr = cmd_ptr;
  assign cmd.low_pol = cmd_low_pol;
  assign cmd.high_pol = cmd_high_pol;
  assign cmd.cur_pol = cmd_cur_pol;
  assign cmd.op_valid = op_valid;
  assign cmd.op_write = op_write;
  assign cmd.op_spare = op_spare;
  assign cmd.op_addr = op_addr;
  assign cmd.op_wdata = op_wdata;
  assign cmd.starve = starve;
  assign cmd.pin_valid = pin_valid;
  assign cmd.pin_addr = pin_addr;
  assign cmd.pin_data = watched(way, pin_addr) ? shadow : free_wdata;

  // Functional side as the online port sees it
  logic func_go;
  logic func_write_target;

  assign func_go = dat_req.valid && dat_ready;
  assign func_write_target = func_go && dat_req.write && active && dat_req.way == way;

  // A new engine operation: a write stores the true word with the word's
  // polarity flipped when it is the word the tables expect to flip
  logic [ROW_W-1:0] flip_addr;
  logic new_pol;

  assign flip_addr = restoring ? rptr : ptr;
  assign new_pol = stored_pol[new_op_addr[2:0]] ^ (new_op_addr == flip_addr && !new_op_spare);

  always @(posedge clk) begin
    if (!rst_n || bp_test_mode) begin
      known <= 1'b0;
      active <= 1'b0;
      restoring <= 1'b0;
      stored_pol <= '0;
      op_valid <= 1'b0;
    end else begin
      // Functional writes
      if (func_go && dat_req.write) begin
        if (watched(dat_req.way, dat_req.addr)) begin
          shadow <= dat_req.wdata;
          known  <= 1'b1;
        end
      end
      if (func_write_target && restoring && dat_req.addr == rptr) begin
        stored_pol[dat_req.addr[2:0]] <= 1'b0;
        rcur_pol <= 1'b0;
      end

      // Engine operations
      if (op_valid && rsp.done) begin
        op_valid <= 1'b0;
        if (op_write && !op_spare && !rsp.dropped) begin
          stored_pol[op_addr[2:0]] <= op_pol;
          if (!restoring && op_addr == ptr) cur_pol <= ~cur_pol;
          if (restoring && op_addr == rptr) rcur_pol <= ~rcur_pol;
        end
      end
      if (new_op && !op_valid) begin
        op_valid <= 1'b1;
        op_write <= new_op_write;
        op_spare <= new_op_spare;
        op_addr  <= new_op_addr;
        op_pol   <= new_pol;
        op_wdata <= (known && watched(way, new_op_addr) && !new_op_spare) ?
            shadow ^ {DAT_BITS{new_pol}} : free_wdata;
      end

      // Commands
      case (cmd_kind)
        PCMD_BEGIN: begin
          active <= 1'b1;
          way <= cmd_way;
          restoring <= 1'b0;
          ptr <= '0;
          low_pol <= 1'b0;
          high_pol <= 1'b0;
          cur_pol <= 1'b0;
        end
        PCMD_ELEM, PCMD_STEP, PCMD_RESTORE, PCMD_RSTEP: begin
          ptr <= next_ptr;
          low_pol <= next_low;
          high_pol <= next_high;
          cur_pol <= next_cur;
          restoring <= next_restoring;
          rptr <= next_rptr;
          rcur_pol <= next_rcur;
        end
        PCMD_END: begin
          active <= 1'b0;
          restoring <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Environment
  always @(posedge clk) begin
    if (started) begin
      // Requests to ways 0 and 1 and the 8 words
      if (dat_req.valid) assume (dat_req.way < WAY_W'(WAYS) && dat_req.addr < ROW_W'(DEPTH));
      if (bp_test_mode) assume (!bank_ready);
      if (pin_valid) assume (active && pin_addr < ROW_W'(DEPTH) && (known || !watched(way, pin_addr)));

      // The engine keeps the pinned word one cycle past the release, which is
      // when the port returns a read taken in the last pinned cycle
      if (pin_valid_q) assume (pin_addr == pin_addr_q);

      // Engine: commands with no operation pending, each keeping the tables
      // true to the stored polarities, the restore walking upwards, and
      // writes only to the word the tables flip
      if (cmd_kind != PCMD_NONE) assume (!op_valid && !(new_op && !op_valid));
      case (cmd_kind)
        PCMD_NONE: ;
        PCMD_BEGIN: assume (all_true && cmd_way < WAY_W'(WAYS) && !pin_valid && !pin_valid_q);
        PCMD_ELEM, PCMD_STEP:
        assume (active && !restoring && cmd_ptr < ROW_W'(DEPTH) && consistent);
        PCMD_RESTORE: assume (active && !restoring && cmd_ptr < ROW_W'(DEPTH) && consistent);
        PCMD_RSTEP: assume (active && restoring && cmd_ptr == rptr + 1'b1 &&
                            cmd_ptr <= ROW_W'(DEPTH) && consistent);
        PCMD_END: assume (active && all_true);
        default: assume (1'b0);
      endcase
      if (new_op && !op_valid) begin
        assume (active && new_op_addr < ROW_W'(DEPTH));
        if (new_op_write && !new_op_spare) assume (new_op_addr == flip_addr);
      end
    end
  end

  // Check: a functional read of a written word returns the last write
  logic check_q;
  logic [DAT_BITS-1:0] expect_q;

  always @(posedge clk) begin
    if (!rst_n || bp_test_mode) begin
      check_q <= 1'b0;
    end else begin
      check_q  <= func_go && !dat_req.write && known && watched(dat_req.way, dat_req.addr);
      expect_q <= shadow;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && check_q) assert (dat_rdata == expect_q);
  end

  // Invariants that carry the induction: the port's tables are the
  // engine's, and the watched word is stored with its polarity
  always @(posedge clk) begin
    if (started && rst_n && !bp_test_mode) begin
      assert (u_op.active_r == active);
      if (active) begin
        assert (u_op.way_r == way && way < WAY_W'(WAYS));
        assert (u_op.restoring_r == restoring);
        assert (u_op.ptr_r == ptr && ptr < ROW_W'(DEPTH));
        assert (u_op.low_pol_r == low_pol && u_op.high_pol_r == high_pol);
        assert (u_op.cur_pol_r == cur_pol);
        if (restoring) assert (u_op.rptr_r == rptr && u_op.rcur_pol_r == rcur_pol && rptr <= ROW_W'(DEPTH));
        for (int a = 0; a < DEPTH; a++) begin
          assert (stored_pol[a] == table_pol(ROW_W'(a), ptr, low_pol, high_pol, cur_pol,
                                             restoring, rptr, rcur_pol));
        end
      end else begin
        assert (stored_pol == '0);
      end
      if (op_valid) begin
        assert (active && op_addr < ROW_W'(DEPTH));
        assert (u_op.eng_pending);
        if (op_write && !op_spare) assert (op_addr == flip_addr);
      end

      // A pending write that no longer holds the true word is one the port
      // will drop
      if (op_valid && op_write && !op_spare &&
          !(restoring ? (u_op.cancel_r && op_addr == rptr) : u_op.abort_r))
      begin
        assert (op_pol == (stored_pol[op_addr[2:0]] ^ (op_addr == flip_addr)));
        if (known && watched(way, op_addr)) begin
          assert (op_wdata == (shadow ^ {DAT_BITS{op_pol}}));
        end
      end
    end
  end

  // The watched word as stored, with its polarity
  logic [DAT_BITS-1:0] logical;

  always @(*) begin
    logical = shadow;
    if (active && way == WAY_W'(watch_way) && stored_pol[watch_addr]) logical = ~logical;
  end

  always @(posedge clk) begin
    if (started && rst_n && !bp_test_mode && known) assert (bank_word == logical);
  end

endmodule
