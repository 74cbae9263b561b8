// Control and status registers on the register bus. Direct registers answer
// one cycle after the request. RESULT and IMAGE_LO/HI read the result file or
// the repair image entry of SEL first, SPARE_MAP reads the four map words of
// the image one after the other, and the unit blocks (logic BIST in both
// builds, online engine and recorder in the field build) are passed on to
// their units, so those answer when the data returns. One access is served at
// a time and the requester holds valid until the ack.
module cnm_regs
  import cnm_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_FACTORY
) (
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Configuration and commands
    output logic        [           5:0] o_budget,
    output march_alg_e                   o_alg,
    output logic                         o_row_fast,
    output logic        [    NUM_BG-1:0] o_bg_mask,
    output logic        [ARRAY_ID_W-1:0] o_range_first,
    output logic        [ARRAY_ID_W-1:0] o_range_last,
    output march_elem_t [ MAX_ELEMS-1:0] o_elems,
    output logic        [           4:0] o_num_elems,
    output logic                         o_cmd_run,
    output logic                         o_cmd_fuse_prog,
    output logic                         o_cmd_reload,
    output logic                         o_cmd_lbist,

    // Status sources
    input logic        i_busy,
    input logic        i_func_ready,
    input logic        i_poweron_done,
    input logic [31:0] i_poweron_cycles,
    input logic        i_run_done,
    input logic        i_unrep,
    input logic        i_transient,
    input logic        i_chain_err,
    input logic        i_fuse_busy,
    input logic        i_fuse_done,
    input logic        i_fuse_err,
    input logic        i_fuse_full,
    input logic [ 7:0] i_fuse_used,
    input logic [ 7:0] i_fuse_bad,
    input logic        i_port_err,
    input logic        i_cmd_err,
    input logic        i_in_use_unrep,

    // Result file and repair image reads
    output res_rd_t                 o_res_rd,
    input  logic     [RESULT_W-1:0] i_res_rdata,
    input  logic                    i_res_rvalid,
    output img_req_t                o_img_req,
    input  img_rsp_t                i_img_rsp,

    // Logic BIST block and session end
    output reg_req_t o_lbist_req,
    input  reg_rsp_t i_lbist_rsp,
    input  logic     i_lbist_done,

    // Field build: unit register blocks and interrupt
    output reg_req_t o_onl_req,
    input  reg_rsp_t i_onl_rsp,
    output reg_req_t o_rec_req,
    input  reg_rsp_t i_rec_rsp,
    input  logic     i_onl_irq_repair,
    input  logic     i_onl_irq_error,
    input  logic     i_rec_irq_trigger,
    input  logic     i_rec_irq_frozen,
    output logic     o_irq,

    // Low-voltage retention screening
    output ret_pause_t                     o_ret_pause,
    output logic       [  RET_LEVEL_W-1:0] o_ret_level,
    output logic       [RET_TIMEOUT_W-1:0] o_ret_timeout,
    input  logic                           i_ret_err,
    input  ret_cause_e                     i_ret_cause,
    input  logic       [   ARRAY_ID_W-1:0] i_ret_id,
    input  logic                           i_ret_req,
    input  logic                           i_ret_ack_sync,
    input  logic                           i_not_nominal,
    input  logic                           i_pm_hold_ack
);

  typedef enum logic [2:0] {
    BUS_IDLE     = 3'd0,
    BUS_RESP     = 3'd1,
    BUS_RES_WAIT = 3'd2,
    BUS_IMG_REQ  = 3'd3,
    BUS_IMG_WAIT = 3'd4,
    BUS_UNIT     = 3'd5
  } bus_state_e;

  typedef enum logic [1:0] {
    UNIT_ONL,
    UNIT_REC,
    UNIT_LBIST
  } unit_e;

  localparam bit FIELD = (BUILD == BUILD_FIELD);
  localparam int unsigned BLOCK_W = REG_ADDR_W - UNIT_REG_W;

  localparam logic [5:0] BUDGET_RESET = 6'd16;
  localparam logic [5:0] BUDGET_MAX = 6'(BUDGET_LIMIT);
  localparam logic [4:0] ELEMS_MAX = 5'd16;
  localparam logic [ARRAY_ID_W-1:0] RANGE_LAST_RESET = ARRAY_ID_W'(NUM_ALL_ARRAYS - 1);
  localparam logic [ARRAY_ID_W-1:0] MAP_BASE = ARRAY_ID_W'(IMG_MAP_BASE);
  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(NUM_SPARE_ARRAYS - 1);
  localparam int unsigned MAP_BYTE_W = 8;
  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS);

  // RET_STATUS fields
  localparam int unsigned RET_CAUSE_LSB = 8;
  localparam int unsigned RET_REQ_BIT = 16;
  localparam int unsigned RET_ACK_BIT = 17;
  localparam int unsigned RET_NOT_NOMINAL_BIT = 18;
  localparam int unsigned RET_HOLD_ACK_BIT = 19;

  // Sticky STATUS bits and their sources
  localparam logic [31:0] STICKY_MASK = (32'd1 << ST_RUN_DONE) | (32'd1 << ST_UNREPAIRABLE) |
                                        (32'd1 << ST_TRANSIENT) | (32'd1 << ST_CHAIN_ERR) |
                                        (32'd1 << ST_FUSE_DONE) | (32'd1 << ST_FUSE_ERR) |
                                        (32'd1 << ST_FUSE_FULL) | (32'd1 << ST_PORT_ERR) |
                                        (32'd1 << ST_CMD_ERR) | (32'd1 << ST_IN_USE_UNREP) |
                                        (32'(FIELD) << ST_RET_ERR);

  // RET_ERR is set only from the cycle after the error, so a read shows it
  // from the register alone
  localparam logic [31:0] EVENT_CYCLE_MASK = STICKY_MASK & ~(32'd1 << ST_RET_ERR);

  bus_state_e state_r;
  logic rsp_err_r;
  logic [31:0] rsp_rdata_r;
  logic img_hi_r;
  logic [IMG_RD_LATENCY-1:0] img_pending_r;
  logic map_rd_r;
  logic [PAIR_W-1:0] map_idx_r;

  logic [5:0] budget_r;
  logic [2:0] alg_r;
  logic row_fast_r;
  logic [4:0] num_elems_r;
  logic [NUM_BG-1:0] bg_mask_r;
  logic [ARRAY_ID_W-1:0] range_first_r;
  logic [ARRAY_ID_W-1:0] range_last_r;
  logic [ARRAY_ID_W-1:0] sel_r;
  march_elem_t [MAX_ELEMS-1:0] elems_r;
  logic [31:0] sticky_r;
  logic cmd_run_r;
  logic cmd_fuse_prog_r;
  logic cmd_reload_r;
  logic cmd_lbist_r;
  logic fuse_prog_refused_r;
  logic [4:0] num_elems_run_r;
  unit_e unit_r;
  logic poweron_done_r;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic irq_r;

  ret_pause_t ret_pause_r;
  logic [RET_LEVEL_W-1:0] ret_level_r;
  logic [RET_TIMEOUT_W-1:0] ret_timeout_r;
  ret_cause_e ret_cause_r;
  logic [ARRAY_ID_W-1:0] ret_id_r;

  logic take;
  logic take_write;
  logic is_elem;
  logic [ELEM_IDX_W-1:0] elem_idx;
  logic is_known;
  logic [31:0] status_word;
  logic [31:0] sticky_set;
  logic [31:0] direct_rdata;
  logic [5:0] budget_wr;
  logic [4:0] num_elems_wr;
  logic fuse_prog_wr;
  logic fuse_prog_ok;
  logic table_locked;
  logic elem_refused;
  logic is_irq;
  logic is_onl;
  logic is_rec;
  logic is_lbist;
  logic is_unit;
  logic ctrl_write;
  logic is_img_rd;
  logic sel_result;
  logic sel_image;
  logic img_data;
  logic map_more;
  /* verilator lint_off UNUSEDSIGNAL */
  img_map_t map_word;  // fused and the unused bits are not shown
  /* verilator lint_on UNUSEDSIGNAL */
  logic unit_ack;
  reg_req_t unit_req;
  reg_rsp_t unit_rsp;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_nxt;
  logic is_ret_field;
  logic [RET_TIMEOUT_W-1:0] ret_timeout_wr;
  logic [31:0] ret_status_word;

  // Decode
  assign take = i_reg_req.valid && (state_r == BUS_IDLE);
  assign take_write = take && i_reg_req.write;
  assign is_elem = (i_reg_req.addr[REG_ADDR_W-1:ELEM_IDX_W] == REG_ELEM0[REG_ADDR_W-1:ELEM_IDX_W]);
  assign elem_idx = i_reg_req.addr[ELEM_IDX_W-1:0];
  assign is_irq = FIELD && (i_reg_req.addr == REG_IRQ_STATUS || i_reg_req.addr == REG_IRQ_ENABLE);
  assign is_onl     = FIELD && (i_reg_req.addr[REG_ADDR_W-1:UNIT_REG_W] == REG_ONL_BASE[REG_ADDR_W-1:UNIT_REG_W]);
  assign is_rec     = FIELD && (i_reg_req.addr[REG_ADDR_W-1:UNIT_REG_W] == REG_REC_BASE[REG_ADDR_W-1:UNIT_REG_W]);
  assign is_lbist   = (i_reg_req.addr[REG_ADDR_W-1:UNIT_REG_W] == REG_LBIST_BASE[REG_ADDR_W-1:UNIT_REG_W]);
  assign is_unit = is_onl || is_rec || is_lbist;
  assign is_ret_field = FIELD && (i_reg_req.addr inside {REG_RET_LEVEL, REG_RET_TIMEOUT,
                                                          REG_RET_STATUS});
  assign ctrl_write = take_write && i_reg_req.addr == REG_CTRL;

  // A RUN and its retests use the element table as it was at the start, so
  // the table is locked from the command pulse on, before BUSY rises
  assign table_locked = i_busy || cmd_run_r || cmd_reload_r;
  assign elem_refused = is_elem && i_reg_req.write && table_locked;

  // Fuse programming only while no offline operation runs, so the fuse
  // controller's read-modify-write of the image never meets the analysis
  assign fuse_prog_wr = ctrl_write && i_reg_req.wdata[CTRL_FUSE_PROG];
  assign fuse_prog_ok = fuse_prog_wr && !i_busy && !i_fuse_busy && !i_reg_req.wdata[CTRL_RUN] &&
                        !i_reg_req.wdata[CTRL_RELOAD] && !i_reg_req.wdata[CTRL_LBIST];

  always_comb begin
    unique case (i_reg_req.addr)
      REG_ID, REG_CTRL, REG_STATUS, REG_BUDGET, REG_ALGO, REG_BGSEL, REG_RANGE, REG_POWERON,
      REG_FUSE, REG_SEL, REG_RESULT, REG_IMAGE_LO, REG_IMAGE_HI, REG_SPARE_MAP, REG_RET_PAUSE:
      is_known = 1'b1;
      default: is_known = is_elem || is_irq || is_unit || is_ret_field;
    endcase
  end

  // Status word. BUSY and FUSE_BUSY fall on the edge on which their done
  // pulses rise, so a read shows the sticky sets of its own cycle.
  always_comb begin
    status_word                  = sticky_r | (sticky_set & EVENT_CYCLE_MASK);
    status_word[ST_BUSY]         = i_busy;
    status_word[ST_FUNC_READY]   = i_func_ready;
    status_word[ST_POWERON_DONE] = i_poweron_done;
    status_word[ST_FUSE_BUSY]    = i_fuse_busy;
  end

  always_comb begin
    sticky_set                  = '0;
    sticky_set[ST_RUN_DONE]     = i_run_done;
    sticky_set[ST_UNREPAIRABLE] = i_unrep;
    sticky_set[ST_TRANSIENT]    = i_transient;
    sticky_set[ST_CHAIN_ERR]    = i_chain_err;
    sticky_set[ST_FUSE_DONE]    = i_fuse_done;
    sticky_set[ST_FUSE_ERR]     = i_fuse_err;
    sticky_set[ST_FUSE_FULL]    = i_fuse_full;
    sticky_set[ST_PORT_ERR]     = i_port_err;
    sticky_set[ST_CMD_ERR]      = i_cmd_err || fuse_prog_refused_r;
    sticky_set[ST_IN_USE_UNREP] = i_in_use_unrep;
    sticky_set[ST_RET_ERR]      = i_ret_err;
  end

  always_comb begin
    ret_status_word                      = '0;
    ret_status_word[ARRAY_ID_W-1:0]      = ret_id_r;
    ret_status_word[RET_CAUSE_LSB+:3]    = ret_cause_r;
    ret_status_word[RET_REQ_BIT]         = i_ret_req;
    ret_status_word[RET_ACK_BIT]         = i_ret_ack_sync;
    ret_status_word[RET_NOT_NOMINAL_BIT] = i_not_nominal;
    ret_status_word[RET_HOLD_ACK_BIT]    = i_pm_hold_ack;
  end

  // Read mux of direct registers
  always_comb begin
    direct_rdata = '0;
    unique case (i_reg_req.addr)
      REG_ID:      direct_rdata = REG_ID_VALUE;
      REG_STATUS:  direct_rdata = status_word;
      REG_BUDGET:  direct_rdata[5:0] = budget_r;
      REG_ALGO:    direct_rdata[8:0] = {num_elems_r, row_fast_r, alg_r};
      REG_BGSEL:   direct_rdata[NUM_BG-1:0] = bg_mask_r;
      REG_RANGE:   direct_rdata[15:0] = {range_last_r, range_first_r};
      REG_POWERON: direct_rdata = i_poweron_cycles;
      REG_FUSE:    direct_rdata[15:0] = {i_fuse_bad, i_fuse_used};
      REG_SEL:     direct_rdata[ARRAY_ID_W-1:0] = sel_r;
      REG_IRQ_STATUS: begin
        if (FIELD) direct_rdata[NUM_IRQ-1:0] = irq_status_r;
      end
      REG_IRQ_ENABLE: begin
        if (FIELD) direct_rdata[NUM_IRQ-1:0] = irq_enable_r;
      end
      REG_RET_PAUSE: direct_rdata[RET_PAUSE_W-1:0] = ret_pause_r;
      REG_RET_LEVEL: begin
        if (FIELD) direct_rdata[RET_LEVEL_W-1:0] = ret_level_r;
      end
      REG_RET_TIMEOUT: begin
        if (FIELD) direct_rdata[RET_TIMEOUT_W-1:0] = ret_timeout_r;
      end
      REG_RET_STATUS: begin
        if (FIELD) direct_rdata = ret_status_word;
      end
      default: begin
        if (is_elem) begin
          direct_rdata = elems_r[elem_idx];
        end
      end
    endcase
  end

  // Write clamps
  always_comb begin
    if (i_reg_req.wdata[5:0] == '0) begin
      budget_wr = 6'd1;
    end else if (i_reg_req.wdata[5:0] > BUDGET_MAX) begin
      budget_wr = BUDGET_MAX;
    end else begin
      budget_wr = i_reg_req.wdata[5:0];
    end
  end

  always_comb begin
    if (i_reg_req.wdata[ALGO_NUM_ELEMS_LSB+:5] > ELEMS_MAX) begin
      num_elems_wr = ELEMS_MAX;
    end else begin
      num_elems_wr = i_reg_req.wdata[ALGO_NUM_ELEMS_LSB+:5];
    end
  end

  always_comb begin
    if (i_reg_req.wdata[RET_TIMEOUT_W-1:0] < RET_TIMEOUT_MIN) begin
      ret_timeout_wr = RET_TIMEOUT_MIN;
    end else begin
      ret_timeout_wr = i_reg_req.wdata[RET_TIMEOUT_W-1:0];
    end
  end

  // Bus sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= BUS_IDLE;
      o_res_rd.valid  <= 1'b0;
      o_img_req.valid <= 1'b0;
      img_pending_r   <= '0;
    end else begin
      img_pending_r <= {img_pending_r[IMG_RD_LATENCY-2:0], 1'b0};
      unique case (state_r)
        BUS_IDLE: begin
          if (take) begin
            if (is_known && !i_reg_req.write && i_reg_req.addr == REG_RESULT) begin
              o_res_rd.valid <= sel_result;
              state_r        <= sel_result ? BUS_RES_WAIT : BUS_RESP;
            end else if (is_img_rd) begin
              o_img_req.valid <= sel_image;
              state_r         <= sel_image ? BUS_IMG_REQ : BUS_RESP;
            end else if (is_unit) begin
              state_r <= BUS_UNIT;
            end else begin
              state_r <= BUS_RESP;
            end
          end
        end
        BUS_RESP: state_r <= BUS_IDLE;
        BUS_RES_WAIT: begin
          if (i_res_rvalid) begin
            o_res_rd.valid <= 1'b0;
            state_r        <= BUS_RESP;
          end
        end
        BUS_IMG_REQ: begin
          if (i_img_rsp.gnt) begin
            o_img_req.valid  <= 1'b0;
            img_pending_r[0] <= 1'b1;
            state_r          <= BUS_IMG_WAIT;
          end
        end
        BUS_IMG_WAIT: begin
          if (img_data && map_more) begin
            o_img_req.valid <= 1'b1;
            state_r         <= BUS_IMG_REQ;
          end else if (img_data) begin
            state_r <= BUS_RESP;
          end
        end
        BUS_UNIT: begin
          if (unit_ack) begin
            state_r <= BUS_RESP;
          end
        end
        default:  state_r <= BUS_IDLE;
      endcase
    end
  end

  // Indirect read requests. SPARE_MAP walks the map words from spare 0 up.
  assign is_img_rd = is_known && !i_reg_req.write &&
                     (i_reg_req.addr inside {REG_IMAGE_LO, REG_IMAGE_HI, REG_SPARE_MAP});
  // SEL past the result file or the image reads 0 without an access, so no
  // unit ever sees an id it does not hold
  assign sel_result = (sel_r < ARRAY_ID_W'(NUM_ALL_ARRAYS));
  assign sel_image = (i_reg_req.addr == REG_SPARE_MAP) || (sel_r < ARRAY_ID_W'(NUM_IMG_WORDS));
  assign img_data = (state_r == BUS_IMG_WAIT) && i_img_rsp.rvalid && img_pending_r[IMG_RD_LATENCY-1];
  assign map_more = map_rd_r && (map_idx_r != LAST_PAIR);
  assign map_word = img_map_t'(i_img_rsp.rdata);

  always_ff @(posedge i_clk) begin
    if (take) begin
      o_res_rd.id  <= sel_r;
      o_img_req.id <= (i_reg_req.addr == REG_SPARE_MAP) ? MAP_BASE : sel_r;
      img_hi_r     <= (i_reg_req.addr == REG_IMAGE_HI);
      map_rd_r     <= (i_reg_req.addr == REG_SPARE_MAP);
      map_idx_r    <= '0;
    end else if (img_data && map_more) begin
      o_img_req.id <= o_img_req.id + 1'b1;
      map_idx_r    <= map_idx_r + 1'b1;
    end
  end

  assign o_img_req.write = 1'b0;
  assign o_img_req.wdata = '0;

  // Unit blocks, passed on with the word offset in the low address bits. The
  // requester holds its access until our ack, so only the block is registered.
  always_ff @(posedge i_clk) begin
    if (take) begin
      if (is_lbist) begin
        unit_r <= UNIT_LBIST;
      end else if (is_rec) begin
        unit_r <= UNIT_REC;
      end else begin
        unit_r <= UNIT_ONL;
      end
    end
  end

  always_comb begin
    unit_req       = i_reg_req;
    unit_req.valid = (state_r == BUS_UNIT);
    unit_req.addr  = {{BLOCK_W{1'b0}}, i_reg_req.addr[UNIT_REG_W-1:0]};
  end

  always_comb begin
    unique case (unit_r)
      UNIT_LBIST: unit_rsp = i_lbist_rsp;
      UNIT_REC:   unit_rsp = i_rec_rsp;
      default:    unit_rsp = i_onl_rsp;
    endcase
  end

  assign unit_ack = (state_r == BUS_UNIT) && unit_rsp.ack;

  // The factory build reaches only the logic BIST block
  always_comb begin
    o_lbist_req       = unit_req;
    o_lbist_req.valid = unit_req.valid && unit_r == UNIT_LBIST;
    o_onl_req         = unit_req;
    o_onl_req.valid   = FIELD && unit_req.valid && unit_r == UNIT_ONL;
    o_rec_req         = unit_req;
    o_rec_req.valid   = FIELD && unit_req.valid && unit_r == UNIT_REC;
  end

  // Response
  always_ff @(posedge i_clk) begin
    if (take) begin
      rsp_err_r   <= !is_known || elem_refused;
      rsp_rdata_r <= direct_rdata;
    end else if (unit_ack) begin
      rsp_err_r   <= unit_rsp.err;
      rsp_rdata_r <= unit_rsp.rdata;
    end else if (state_r == BUS_RES_WAIT && i_res_rvalid) begin
      rsp_rdata_r <= i_res_rdata;
    end else if (img_data && map_rd_r) begin
      rsp_rdata_r[map_idx_r*MAP_BYTE_W+:MAP_BYTE_W] <= {map_word.bad, map_word.cand, map_word.map};
    end else if (img_data) begin
      rsp_rdata_r <= img_hi_r ? i_img_rsp.rdata[IMG_W-1:32] : i_img_rsp.rdata[31:0];
    end
  end

  assign o_reg_rsp.ack   = (state_r == BUS_RESP);
  assign o_reg_rsp.err   = rsp_err_r;
  assign o_reg_rsp.rdata = rsp_rdata_r;

  // Configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_r      <= BUDGET_RESET;
      alg_r         <= ALG_MARCH_CM;
      row_fast_r    <= 1'b0;
      num_elems_r   <= '0;
      bg_mask_r     <= NUM_BG'(1);
      range_first_r <= '0;
      range_last_r  <= RANGE_LAST_RESET;
      sel_r         <= '0;
      elems_r       <= '0;
    end else if (take_write) begin
      unique case (i_reg_req.addr)
        REG_BUDGET: budget_r <= budget_wr;
        REG_ALGO: begin
          alg_r       <= i_reg_req.wdata[ALGO_ALG_LSB+:3];
          row_fast_r  <= i_reg_req.wdata[ALGO_ROW_FAST_BIT];
          num_elems_r <= num_elems_wr;
        end
        REG_BGSEL:  bg_mask_r <= i_reg_req.wdata[NUM_BG-1:0];
        REG_RANGE: begin
          range_first_r <= i_reg_req.wdata[RANGE_FIRST_LSB+:ARRAY_ID_W];
          range_last_r  <= i_reg_req.wdata[RANGE_LAST_LSB+:ARRAY_ID_W];
        end
        REG_SEL:    sel_r <= i_reg_req.wdata[ARRAY_ID_W-1:0];
        default: begin
          if (is_elem && !table_locked) begin
            elems_r[elem_idx] <= i_reg_req.wdata;
          end
        end
      endcase
    end
  end

  // Screening settings. The scheduler copies them when a RUN is accepted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_pause_r <= '{prescale: '0, count: RET_PAUSE_RESET};
    end else if (take_write && i_reg_req.addr == REG_RET_PAUSE) begin
      ret_pause_r <= i_reg_req.wdata[RET_PAUSE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !FIELD) begin
      ret_level_r   <= '0;
      ret_timeout_r <= RET_TIMEOUT_RESET;
    end else if (take_write && i_reg_req.addr == REG_RET_LEVEL) begin
      ret_level_r <= i_reg_req.wdata[RET_LEVEL_W-1:0];
    end else if (take_write && i_reg_req.addr == REG_RET_TIMEOUT) begin
      ret_timeout_r <= ret_timeout_wr;
    end
  end

  // Cause and id of the last handshake error, kept until the next one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !FIELD) begin
      ret_cause_r <= RET_CAUSE_NONE;
      ret_id_r    <= RET_NO_ARRAY;
    end else if (i_ret_err) begin
      ret_cause_r <= i_ret_cause;
      ret_id_r    <= i_ret_id;
    end
  end

  // Sticky status, a set in the same cycle as a clear wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else if (take_write && i_reg_req.addr == REG_STATUS) begin
      sticky_r <= ((sticky_r & ~i_reg_req.wdata) | sticky_set) & STICKY_MASK;
    end else begin
      sticky_r <= (sticky_r | sticky_set) & STICKY_MASK;
    end
  end

  // Element count of the running table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      num_elems_run_r <= '0;
    end else if (!table_locked) begin
      num_elems_run_r <= num_elems_r;
    end
  end

  // Interrupt status, enable and line
  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_POWERON_DONE] = i_poweron_done && !poweron_done_r;
    irq_set[IRQ_RUN_DONE]     = i_run_done;
    irq_set[IRQ_UNREPAIRABLE] = i_unrep;
    irq_set[IRQ_CHAIN_ERR]    = i_chain_err;
    irq_set[IRQ_FUSE_DONE]    = i_fuse_done;
    irq_set[IRQ_FUSE_ERR]     = i_fuse_err;
    irq_set[IRQ_PORT_ERR]     = i_port_err;
    irq_set[IRQ_CMD_ERR]      = i_cmd_err || fuse_prog_refused_r;
    irq_set[IRQ_ONL_REPAIR]   = i_onl_irq_repair;
    irq_set[IRQ_ONL_ERROR]    = i_onl_irq_error;
    irq_set[IRQ_REC_TRIGGER]  = i_rec_irq_trigger;
    irq_set[IRQ_REC_FROZEN]   = i_rec_irq_frozen;
    irq_set[IRQ_LBIST_DONE]   = i_lbist_done;
    irq_set[IRQ_RET_ERR]      = i_ret_err;
  end

  always_comb begin
    irq_status_nxt = irq_status_r | irq_set;
    irq_enable_nxt = irq_enable_r;
    if (take_write && i_reg_req.addr == REG_IRQ_STATUS) begin
      irq_status_nxt = (irq_status_r & ~i_reg_req.wdata[NUM_IRQ-1:0]) | irq_set;
    end
    if (take_write && i_reg_req.addr == REG_IRQ_ENABLE) begin
      irq_enable_nxt = i_reg_req.wdata[NUM_IRQ-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !FIELD) begin
      poweron_done_r <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      irq_r          <= 1'b0;
    end else begin
      poweron_done_r <= i_poweron_done;
      irq_status_r   <= irq_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      irq_r          <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // Low from the first cycle of a reset, also at power-up before the
  // register has been reset
  assign o_irq = irq_r & i_rst_n;

  // Command pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_run_r           <= 1'b0;
      cmd_fuse_prog_r     <= 1'b0;
      cmd_reload_r        <= 1'b0;
      cmd_lbist_r         <= 1'b0;
      fuse_prog_refused_r <= 1'b0;
    end else begin
      cmd_run_r           <= ctrl_write && i_reg_req.wdata[CTRL_RUN];
      cmd_fuse_prog_r     <= fuse_prog_ok;
      fuse_prog_refused_r <= fuse_prog_wr && !fuse_prog_ok;
      cmd_reload_r        <= ctrl_write && i_reg_req.wdata[CTRL_RELOAD];
      cmd_lbist_r         <= ctrl_write && i_reg_req.wdata[CTRL_LBIST];
    end
  end

  assign o_budget        = budget_r;
  assign o_alg           = march_alg_e'(alg_r);
  assign o_row_fast      = row_fast_r;
  assign o_bg_mask       = bg_mask_r;
  assign o_range_first   = range_first_r;
  assign o_range_last    = range_last_r;
  assign o_elems         = elems_r;
  assign o_num_elems     = num_elems_run_r;
  assign o_cmd_run       = cmd_run_r;
  assign o_cmd_fuse_prog = cmd_fuse_prog_r;
  assign o_cmd_reload    = cmd_reload_r;
  assign o_cmd_lbist     = cmd_lbist_r;
  assign o_ret_pause     = ret_pause_r;
  assign o_ret_level     = ret_level_r;
  assign o_ret_timeout   = ret_timeout_r;

  // Assertions
  property p_ack_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |-> i_reg_req.valid;
  endproperty
  a_ack_in_access :
  assert property (p_ack_in_access);

  property p_ack_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ack |=> !o_reg_rsp.ack;
  endproperty
  a_ack_one_cycle :
  assert property (p_ack_one_cycle);

  property p_res_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_res_rd.valid && !i_res_rvalid |=> o_res_rd.valid && $stable(
        o_res_rd.id
    );
  endproperty
  a_res_held :
  assert property (p_res_held);

  property p_img_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_img_req.valid && !i_img_rsp.gnt |=> o_img_req.valid && $stable(
        o_img_req.id
    );
  endproperty
  a_img_held :
  assert property (p_img_held);

  property p_map_words_only;
    @(posedge i_clk) disable iff (!i_rst_n) o_img_req.valid && map_rd_r |-> o_img_req.id >= MAP_BASE;
  endproperty
  a_map_words_only :
  assert property (p_map_words_only);

  property p_one_indirect;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_res_rd.valid && o_img_req.valid);
  endproperty
  a_one_indirect :
  assert property (p_one_indirect);

  property p_unit_held;
    @(posedge i_clk) disable iff (!i_rst_n)
        (o_onl_req.valid || o_rec_req.valid || o_lbist_req.valid) && !unit_ack |=> $stable(
        {o_onl_req, o_rec_req, o_lbist_req}
    );
  endproperty
  a_unit_held :
  assert property (p_unit_held);

  property p_one_unit;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_onl_req.valid, o_rec_req.valid, o_lbist_req.valid}
    );
  endproperty
  a_one_unit :
  assert property (p_one_unit);

  property p_fuse_prog_alone;
    @(posedge i_clk) disable iff (!i_rst_n) o_cmd_fuse_prog |-> !o_cmd_lbist && !o_cmd_run &&
        !o_cmd_reload;
  endproperty
  a_fuse_prog_alone :
  assert property (p_fuse_prog_alone);

  property p_irq_level;
    @(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r);
  endproperty
  a_irq_level :
  assert property (p_irq_level);

  property p_table_frozen;
    @(posedge i_clk) disable iff (!i_rst_n) table_locked |=> $stable(
        elems_r
    );
  endproperty
  a_table_frozen :
  assert property (p_table_frozen);

  property p_ret_timeout_floor;
    @(posedge i_clk) disable iff (!i_rst_n) o_ret_timeout >= RET_TIMEOUT_MIN;
  endproperty
  a_ret_timeout_floor :
  assert property (p_ret_timeout_floor);

  property p_req_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid && !o_reg_rsp.ack |=> i_reg_req.valid && $stable(
        i_reg_req
    );
  endproperty
  a_req_held :
  assert property (p_req_held);

  // A STATUS read answers with the done pulses of the cycle it was taken in
  property p_done_in_read(done, read_bit);
    @(posedge i_clk) disable iff (!i_rst_n)
        take && !i_reg_req.write && i_reg_req.addr == REG_STATUS && done |=> read_bit;
  endproperty
  a_run_done_in_read :
  assert property (p_done_in_read(i_run_done, o_reg_rsp.rdata[ST_RUN_DONE]));
  a_fuse_done_in_read :
  assert property (p_done_in_read(i_fuse_done, o_reg_rsp.rdata[ST_FUSE_DONE]));

endmodule
