// No chip enable of a bank pair's arrays and no ready port while the supply
// handshake controller counts the supply as not nominal. The pins, the
// engine's pause, the hold and every request, test operation, chain and load
// of the pair are free, and the pair runs at 8-word data arrays.
module cnm_fml_not_nominal
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic next_rst_n,
    input logic next_ret_ack,
    input logic next_pm_hold_req,
    input logic next_lv_req,
    input logic [RET_LEVEL_W-1:0] next_lv_level,
    input logic [RET_TIMEOUT_W-1:0] next_timeout,
    input logic next_hold_ready,
    input logic next_func_en,
    input logic next_func_mode,
    input dat_req_t [1:0] next_dat_req,
    input tag_req_t [1:0] next_tag_req,
    input sf_req_t [1:0] next_sf_req,
    input arr_type_e next_type,
    input act_cmd_t next_act,
    input test_op_t next_op,
    input logic next_chain_shift,
    input logic [1:0] next_chain_dat,
    input logic [1:0] next_chain_tag,
    input logic [1:0] next_chain_sf,
    input logic next_chain_spare,
    input entry_load_t next_entry_load,
    input onl_cmd_t next_onl_cmd
);

  logic clk;

  cnm_fml_clock u_clock (.clk(clk));

  // Inputs change only at the rising edge, as they would from flops
  logic rst_n = 1'b0;
  logic ret_ack;
  logic pm_hold_req;
  logic lv_req;
  logic [RET_LEVEL_W-1:0] lv_level;
  logic [RET_TIMEOUT_W-1:0] timeout;
  logic hold_ready;
  logic func_en;
  logic func_mode;
  dat_req_t [1:0] dat_req;
  tag_req_t [1:0] tag_req;
  sf_req_t [1:0] sf_req;
  arr_type_e sess_type;
  act_cmd_t act;
  test_op_t op;
  logic chain_shift;
  logic [1:0] chain_dat;
  logic [1:0] chain_tag;
  logic [1:0] chain_sf;
  logic chain_spare;
  entry_load_t entry_load;
  onl_cmd_t onl_cmd;

  always @(posedge clk) begin
    rst_n <= next_rst_n;
    ret_ack <= next_ret_ack;
    pm_hold_req <= next_pm_hold_req;
    lv_req <= next_lv_req;
    lv_level <= next_lv_level;
    timeout <= next_timeout;
    hold_ready <= next_hold_ready;
    func_en <= next_func_en;
    func_mode <= next_func_mode;
    dat_req <= next_dat_req;
    tag_req <= next_tag_req;
    sf_req <= next_sf_req;
    sess_type <= next_type;
    act <= next_act;
    op <= next_op;
    chain_shift <= next_chain_shift;
    chain_dat <= next_chain_dat;
    chain_tag <= next_chain_tag;
    chain_sf <= next_chain_sf;
    chain_spare <= next_chain_spare;
    entry_load <= next_entry_load;
    onl_cmd <= next_onl_cmd;
  end

  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!started) assume (!rst_n);
    assume (!func_en || func_mode);
  end

  // Design: the controller's flag drives the pair
  logic ret_req;
  logic [RET_LEVEL_W-1:0] ret_level;
  logic hold_ack;
  logic lv_ack;
  logic ret_err;
  ret_cause_e err_cause;
  logic hold_req_sync;
  logic not_nominal;
  logic ack_sync;

  cnm_ret_ctrl #(
      .BUILD(BUILD_FIELD)
  ) u_ret (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_ret_req    (ret_req),
      .o_ret_level  (ret_level),
      .i_ret_ack    (ret_ack),
      .i_pm_hold_req(pm_hold_req),
      .o_pm_hold_ack(hold_ack),
      .i_lv_req     (lv_req),
      .i_lv_level   (lv_level),
      .o_lv_ack     (lv_ack),
      .i_timeout    (timeout),
      .o_err        (ret_err),
      .o_err_cause  (err_cause),
      .o_hold_req   (hold_req_sync),
      .i_hold_ready (hold_ready),
      .o_not_nominal(not_nominal),
      .o_ack_sync   (ack_sync)
  );

  logic [1:0] dat_ready;
  dat_rdata_t [1:0] dat_rdata;
  logic [1:0] tag_ready;
  tag_rdata_t [1:0] tag_rdata;
  logic [1:0] sf_ready;
  sf_rdata_t [1:0] sf_rdata;
  logic [1:0] port_err;
  fail_rpt_t [1:0][SLOTS_PER_BANK-1:0] rpt;
  logic ce_any;
  logic [1:0] chain_dat_out;
  logic [1:0] chain_tag_out;
  logic [1:0] chain_sf_out;
  logic chain_spare_out;
  onl_rsp_t [1:0] onl_rsp;
  spare_map_t spare_map;
  spare_entry_t [NUM_SPARE_ROWS-1:0] spare_entries;

  cnm_bank_pair #(
      .PAIR     (0),
      .FIELD    (1'b1),
      .DAT_DEPTH(8)
  ) u_pair (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_func_en      (func_en),
      .i_func_mode    (func_mode),
      .i_not_nominal  (not_nominal),
      .i_dat_req      (dat_req),
      .o_dat_ready    (dat_ready),
      .o_dat_rdata    (dat_rdata),
      .i_tag_req      (tag_req),
      .o_tag_ready    (tag_ready),
      .o_tag_rdata    (tag_rdata),
      .i_sf_req       (sf_req),
      .o_sf_ready     (sf_ready),
      .o_sf_rdata     (sf_rdata),
      .o_port_err     (port_err),
      .i_type         (sess_type),
      .i_act          (act),
      .i_op           (op),
      .o_rpt          (rpt),
      .o_ce_any       (ce_any),
      .i_chain_shift  (chain_shift),
      .i_chain_dat    (chain_dat),
      .o_chain_dat    (chain_dat_out),
      .i_chain_tag    (chain_tag),
      .o_chain_tag    (chain_tag_out),
      .i_chain_sf     (chain_sf),
      .o_chain_sf     (chain_sf_out),
      .i_chain_spare  (chain_spare),
      .o_chain_spare  (chain_spare_out),
      .i_entry_load   (entry_load),
      .i_onl_cmd      (onl_cmd),
      .o_onl_rsp      (onl_rsp),
      .o_spare_map    (spare_map),
      .o_spare_entries(spare_entries)
  );

  // Settling as the specification gives it: from the end of every reset and
  // from the fall of a request whose synchronized acknowledge was low in its
  // last high cycle, until that acknowledge has been low for RET_ACK_MAX
  // consecutive cycles. A new start restarts the count.
  logic req_before;
  logic ack_before;
  logic settle_q;
  logic [6:0] low_cycles;
  logic [6:0] low_count;
  logic settle_start;
  logic settling;

  assign settle_start = rst_n && req_before && !ret_req && !ack_before;
  assign settling = settle_q || settle_start;
  assign low_count = settle_start ? 7'd0 : low_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_before <= 1'b0;
      ack_before <= 1'b0;
      settle_q <= 1'b1;
      low_cycles <= '0;
    end else begin
      req_before <= ret_req;
      ack_before <= ack_sync;
      if (settling) begin
        if (ack_sync) begin
          settle_q <= 1'b1;
          low_cycles <= '0;
        end else begin
          settle_q <= low_count != 7'(RET_ACK_MAX - 1);
          low_cycles <= low_count + 7'd1;
        end
      end
    end
  end

  // Checks. An acknowledge that rises unasked reaches the registered flag
  // one cycle after the synchronizer, as the specification allows, so the
  // acknowledge is taken from the cycle after it is seen.
  logic ack_seen;
  logic supply_away;
  logic any_ready;

  always @(posedge clk) begin
    ack_seen <= ack_sync;
  end

  assign supply_away = ret_req || ack_seen || settling || hold_ack;
  assign any_ready = (|dat_ready) || (|tag_ready) || (|sf_ready);

  always @(posedge clk) begin
    if (started) begin
      if (supply_away) assert (!ce_any && !any_ready);
      if (not_nominal) assert (!ce_any && !any_ready);
    end
  end

endmodule
