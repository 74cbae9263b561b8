// Session scheduler. After reset it clears the result file and the repair
// image, loads the fuses, tests every array (March C- with redundancy analysis,
// or the initialization sweep) in sessions of at most the budget, loads and
// checks the repair chain and enables the functional ports. A session is a
// lane mask with a base id. First runs take consecutive ids of one type,
// retests take the failing lanes of the run just finished, and arrays that
// overflowed their lane are rerun after the pass in pairs, then alone.
module cnm_sched
  import cnm_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_bist_on_reset,
  input  logic [5:0]             i_budget,
  input  march_alg_e             i_alg,
  input  logic                   i_row_fast,
  input  logic [NUM_BG-1:0]      i_bg_mask,
  input  logic [ARRAY_ID_W-1:0]  i_range_first,
  input  logic [ARRAY_ID_W-1:0]  i_range_last,
  input  logic                   i_cmd_run,
  input  logic                   i_cmd_reload,
  input  logic                   i_fuse_busy,
  output logic                   o_func_en,
  output act_cmd_t               o_act,
  output arr_type_e              o_type,
  output logic                   o_march_start,
  output march_alg_e             o_march_alg,
  output logic                   o_march_row_fast,
  output logic [NUM_BG-1:0]      o_march_bg_mask,
  input  logic                   i_march_busy,
  input  logic                   i_march_done,
  input  logic                   i_lanes_idle,
  input  logic [NUM_LANES-1:0]   i_lanes_overflow,
  output logic                   o_run_start,
  output logic                   o_run_second,
  input  logic                   i_ra_ready,
  output logic                   o_run_end,
  input  logic                   i_ra_done,
  input  logic [NUM_LANES-1:0]   i_ra_retest,
  output logic                   o_img_clear,
  input  logic                   i_img_clear_done,
  output logic                   o_res_clear,
  input  logic                   i_res_clear_done,
  output logic                   o_fuse_load,
  input  logic                   i_fuse_load_done,
  output logic                   o_chain_load,
  input  logic                   i_chain_done,
  input  logic                   i_chain_err,
  output logic                   o_busy,
  output logic                   o_poweron_done,
  output logic [31:0]            o_poweron_cycles,
  output logic                   o_run_done,
  output logic                   o_cmd_err
);

  localparam int unsigned NUM_WINDOWS = (NUM_ARRAYS + NUM_LANES - 1) / NUM_LANES;  // 6
  localparam int unsigned WINDOW_W = ARRAY_ID_W - LANE_W;
  localparam int unsigned MAX_BUDGET = NUM_LANES;
  localparam int unsigned BUDGET_W = 6;
  localparam logic [ARRAY_ID_W-1:0] LAST_ID = ARRAY_ID_W'(NUM_ARRAYS - 1);
  localparam logic [ARRAY_ID_W-1:0] LAST_DAT_ID = ARRAY_ID_W'(TAG_ID_BASE - 1);
  localparam logic [ARRAY_ID_W-1:0] LAST_TAG_ID = ARRAY_ID_W'(SF_ID_BASE - 1);
  localparam logic [NUM_BG-1:0] BG_MASK_SOLID = NUM_BG'(1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_START_PASS,
    ST_PLAN_END,
    ST_PLAN_MASK,
    ST_ACT_CLEAR,
    ST_ACT_IDS,
    ST_RUN_START,
    ST_RUN_GAP,
    ST_WAIT_READY,
    ST_MARCH_START,
    ST_WAIT_MARCH,
    ST_WAIT_IDLE,
    ST_WAIT_RA,
    ST_SESSION_END,
    ST_RERUN_SCAN,
    ST_RERUN_PICK,
    ST_SOLO_NEXT,
    ST_CHAIN_START,
    ST_CHAIN_WAIT
  } state_e;

  typedef enum logic [2:0] {
    RT_CLEAR,
    RT_WAIT_CLEAR,
    RT_FUSE,
    RT_WAIT_FUSE,
    RT_DONE
  } repair_state_e;

  typedef enum logic [1:0] {
    FLOW_POWERON,
    FLOW_RUN,
    FLOW_RELOAD
  } flow_e;

  typedef enum logic [1:0] {
    PH_PASS,
    PH_PAIR,
    PH_SOLO
  } phase_e;

  function automatic logic [NUM_LANES-1:0] lowest_bit(input logic [NUM_LANES-1:0] m);
    return m & (~m + NUM_LANES'(1));
  endfunction

  function automatic logic [LANE_W-1:0] lane_index(input logic [NUM_LANES-1:0] onehot);
    logic [LANE_W-1:0] idx;
    idx = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (onehot[l]) idx = idx | LANE_W'(l);
    end
    return idx;
  endfunction

  function automatic logic [BUDGET_W-1:0] clamp_budget(input logic [5:0] b);
    if (b == '0) return BUDGET_W'(1);
    if (b > 6'(MAX_BUDGET)) return BUDGET_W'(MAX_BUDGET);
    return b;
  endfunction

  // State
  state_e state_q;
  repair_state_e rt_state_q;
  flow_e flow_q;
  phase_e phase_q;
  logic with_ra_q;
  logic img_clear_seen_q;
  logic res_clear_seen_q;

  logic [BUDGET_W-1:0] budget_q;
  logic [ARRAY_ID_W-1:0] pass_cur_q;
  logic [ARRAY_ID_W-1:0] pass_last_q;
  logic [ARRAY_ID_W-1:0] plan_end_q;

  logic [ARRAY_ID_W-1:0] sess_base_q;
  logic [NUM_LANES-1:0] sess_mask_q;
  logic [NUM_LANES-1:0] act_left_q;
  logic [NUM_LANES-1:0] res_retest_q;
  logic [NUM_LANES-1:0] res_ovf_q;

  logic [NUM_WINDOWS-1:0][NUM_LANES-1:0] ovf_map_q;
  logic [WINDOW_W-1:0] rerun_w_q;
  logic pair_multi_q;
  logic [NUM_LANES-1:0] solo_mask_q;

  // Outputs held in registers
  logic func_en_q;
  act_cmd_t act_q;
  arr_type_e type_q;
  logic march_start_q;
  march_alg_e march_alg_q;
  logic march_row_fast_q;
  logic [NUM_BG-1:0] march_bg_mask_q;
  logic run_start_q;
  logic run_second_q;
  logic run_end_q;
  logic img_clear_q;
  logic res_clear_q;
  logic fuse_load_q;
  logic chain_load_q;
  logic busy_q;
  logic poweron_active_q;
  logic poweron_done_q;
  logic [31:0] poweron_cycles_q;
  logic run_done_q;
  logic cmd_err_q;

  // Session planning
  logic [ARRAY_ID_W-1:0] type_last;
  logic [ARRAY_ID_W-1:0] budget_last;
  logic [ARRAY_ID_W-1:0] plan_end;
  logic [BUDGET_W-1:0] plan_len;
  logic [NUM_LANES-1:0] plan_mask;

  always_comb begin
    if (pass_cur_q <= LAST_DAT_ID) type_last = LAST_DAT_ID;
    else if (pass_cur_q <= LAST_TAG_ID) type_last = LAST_TAG_ID;
    else type_last = LAST_ID;
    budget_last = pass_cur_q + ARRAY_ID_W'(budget_q) - ARRAY_ID_W'(1);
    plan_end = budget_last;
    if (pass_last_q < plan_end) plan_end = pass_last_q;
    if (type_last < plan_end) plan_end = type_last;
  end

  assign plan_len = BUDGET_W'(plan_end_q - pass_cur_q) + BUDGET_W'(1);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_plan_mask
    logic [LANE_W-1:0] offset;
    assign offset = LANE_W'(l) - pass_cur_q[LANE_W-1:0];
    assign plan_mask[l] = ({1'b0, offset} < plan_len);
  end

  // Activation ids, one lane per cycle
  logic [NUM_LANES-1:0] act_low;
  logic [LANE_W-1:0] act_lane;
  logic [ARRAY_ID_W-1:0] act_id;

  assign act_low = lowest_bit(act_left_q);
  assign act_lane = lane_index(act_low);
  assign act_id = {sess_base_q[ARRAY_ID_W-1:LANE_W] +
                   WINDOW_W'(act_lane < sess_base_q[LANE_W-1:0]), act_lane};

  // Rerun pairs from the overflow map. The partner of the lowest entry is the
  // next entry of its window, or else an entry of the next data window on a
  // lower lane, which the session base then places in that window.
  logic [2**WINDOW_W-1:0][NUM_LANES-1:0] map_ext;
  logic [NUM_LANES-1:0] rerun_word;
  logic [NUM_LANES-1:0] rerun_next_word;
  logic [NUM_LANES-1:0] rerun_first_q;
  logic [NUM_LANES-1:0] rerun_same_q;
  logic [LANE_W-1:0] rerun_first_lane;
  logic [NUM_LANES-1:0] rerun_cross;
  logic [NUM_LANES-1:0] rerun_pair;
  logic [NUM_LANES-1:0] solo_low;

  assign map_ext = $bits(map_ext)'(ovf_map_q);
  assign rerun_word = map_ext[rerun_w_q];
  assign rerun_next_word = (32'(rerun_w_q) + 1 < NUM_DAT_ARRAYS / NUM_LANES) ?
      map_ext[rerun_w_q+WINDOW_W'(1)] : '0;
  assign rerun_first_lane = lane_index(rerun_first_q);
  assign rerun_cross = (rerun_same_q == '0) ?
      lowest_bit(rerun_next_word & (rerun_first_q - NUM_LANES'(1))) : '0;
  assign rerun_pair = rerun_first_q | rerun_same_q | rerun_cross;
  assign solo_low = lowest_bit(solo_mask_q);

  // Lanes of the session base that sit in the next window
  logic [NUM_LANES-1:0] wrap_lanes;
  logic [NUM_WINDOWS-1:0][NUM_LANES-1:0] id_exists;

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_id_exists
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      assign id_exists[w][l] = (w * NUM_LANES + l < NUM_ARRAYS);
    end
  end

  assign wrap_lanes = (NUM_LANES'(1) << sess_base_q[LANE_W-1:0]) - NUM_LANES'(1);

  // Repair track: clears, then the fuse load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_state_q <= RT_CLEAR;
      img_clear_seen_q <= 1'b0;
      res_clear_seen_q <= 1'b0;
      img_clear_q <= 1'b0;
      res_clear_q <= 1'b0;
      fuse_load_q <= 1'b0;
    end else begin
      img_clear_q <= 1'b0;
      res_clear_q <= 1'b0;
      fuse_load_q <= 1'b0;
      case (rt_state_q)
        RT_CLEAR: begin
          img_clear_q <= 1'b1;
          res_clear_q <= 1'b1;
          rt_state_q <= RT_WAIT_CLEAR;
        end
        RT_WAIT_CLEAR: begin
          img_clear_seen_q <= img_clear_seen_q || i_img_clear_done;
          res_clear_seen_q <= res_clear_seen_q || i_res_clear_done;
          if ((img_clear_seen_q || i_img_clear_done) && (res_clear_seen_q || i_res_clear_done)) begin
            rt_state_q <= RT_FUSE;
          end
        end
        RT_FUSE: begin
          fuse_load_q <= 1'b1;
          rt_state_q <= RT_WAIT_FUSE;
        end
        RT_WAIT_FUSE: begin
          if (i_fuse_load_done) rt_state_q <= RT_DONE;
        end
        default: begin
          rt_state_q <= RT_DONE;
        end
      endcase
    end
  end

  // Commands
  logic cmd_any;
  logic run_ok;
  logic reload_ok;

  assign cmd_any = i_cmd_run || i_cmd_reload;
  assign run_ok = i_cmd_run && (state_q == ST_IDLE) && !i_fuse_busy &&
                  (i_range_first <= i_range_last) && (i_range_last <= LAST_ID);
  assign reload_ok = i_cmd_reload && !i_cmd_run && (state_q == ST_IDLE) && !i_fuse_busy;

  // Main sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_q <= ST_START_PASS;
      flow_q <= FLOW_POWERON;
      phase_q <= PH_PASS;
      with_ra_q <= 1'b0;
      budget_q <= BUDGET_W'(1);
      pass_cur_q <= '0;
      pass_last_q <= '0;
      plan_end_q <= '0;
      sess_base_q <= '0;
      sess_mask_q <= '0;
      act_left_q <= '0;
      res_retest_q <= '0;
      res_ovf_q <= '0;
      ovf_map_q <= '0;
      rerun_w_q <= '0;
      pair_multi_q <= 1'b0;
      rerun_first_q <= '0;
      rerun_same_q <= '0;
      solo_mask_q <= '0;
      func_en_q <= 1'b0;
      act_q <= '0;
      type_q <= ARR_DAT;
      march_start_q <= 1'b0;
      march_alg_q <= ALG_MARCH_CM;
      march_row_fast_q <= 1'b0;
      march_bg_mask_q <= BG_MASK_SOLID;
      run_start_q <= 1'b0;
      run_second_q <= 1'b0;
      run_end_q <= 1'b0;
      chain_load_q <= 1'b0;
      busy_q <= 1'b1;
      poweron_active_q <= 1'b1;
      poweron_done_q <= 1'b0;
      poweron_cycles_q <= '0;
      run_done_q <= 1'b0;
      cmd_err_q <= 1'b0;
    end else begin
      act_q <= '0;
      march_start_q <= 1'b0;
      run_start_q <= 1'b0;
      run_end_q <= 1'b0;
      chain_load_q <= 1'b0;
      run_done_q <= 1'b0;
      cmd_err_q <= cmd_any && !run_ok && !reload_ok;

      if (poweron_active_q) begin
        poweron_cycles_q <= poweron_cycles_q + 32'd1;
      end

      case (state_q)
        // Wait for commands
        ST_IDLE: begin
          if (run_ok) begin
            flow_q <= FLOW_RUN;
            func_en_q <= 1'b0;
            busy_q <= 1'b1;
            with_ra_q <= 1'b1;
            march_alg_q <= i_alg;
            march_row_fast_q <= i_row_fast;
            march_bg_mask_q <= i_bg_mask;
            budget_q <= clamp_budget(i_budget);
            pass_cur_q <= i_range_first;
            pass_last_q <= i_range_last;
            phase_q <= PH_PASS;
            ovf_map_q <= '0;
            rerun_w_q <= '0;
            state_q <= ST_PLAN_END;
          end else if (reload_ok) begin
            flow_q <= FLOW_RELOAD;
            func_en_q <= 1'b0;
            busy_q <= 1'b1;
            state_q <= ST_CHAIN_START;
          end
        end

        // Power-on pass, after the fuse load when it uses the analysis
        ST_START_PASS: begin
          if (!i_bist_on_reset || rt_state_q == RT_DONE) begin
            with_ra_q <= i_bist_on_reset;
            march_alg_q <= i_bist_on_reset ? ALG_MARCH_CM : ALG_INIT;
            march_row_fast_q <= 1'b0;
            march_bg_mask_q <= BG_MASK_SOLID;
            budget_q <= clamp_budget(i_budget);
            pass_cur_q <= '0;
            pass_last_q <= LAST_ID;
            phase_q <= PH_PASS;
            ovf_map_q <= '0;
            rerun_w_q <= '0;
            state_q <= ST_PLAN_END;
          end
        end

        // Next first-run session of the pass
        ST_PLAN_END: begin
          plan_end_q <= plan_end;
          if (pass_cur_q > pass_last_q) begin
            state_q <= with_ra_q ? ST_RERUN_SCAN : ST_CHAIN_START;
          end else begin
            state_q <= ST_PLAN_MASK;
          end
        end

        ST_PLAN_MASK: begin
          sess_base_q <= pass_cur_q;
          sess_mask_q <= plan_mask;
          act_left_q <= plan_mask;
          type_q <= array_type(pass_cur_q);
          run_second_q <= 1'b0;
          phase_q <= PH_PASS;
          state_q <= ST_ACT_CLEAR;
        end

        // Activation
        ST_ACT_CLEAR: begin
          act_q.clear <= 1'b1;
          res_retest_q <= '0;
          res_ovf_q <= '0;
          state_q <= ST_ACT_IDS;
        end

        ST_ACT_IDS: begin
          act_q.valid <= 1'b1;
          act_q.id <= act_id;
          act_left_q <= act_left_q & ~act_low;
          if ((act_left_q & ~act_low) == '0) begin
            state_q <= with_ra_q ? ST_RUN_START : ST_MARCH_START;
          end
        end

        // Run with analysis
        ST_RUN_START: begin
          run_start_q <= 1'b1;
          state_q <= ST_RUN_GAP;
        end

        // The analysis still shows ready from the previous run in this cycle
        ST_RUN_GAP: begin
          state_q <= ST_WAIT_READY;
        end

        ST_WAIT_READY: begin
          if (i_ra_ready) begin
            march_start_q <= 1'b1;
            state_q <= ST_WAIT_MARCH;
          end
        end

        ST_MARCH_START: begin
          march_start_q <= 1'b1;
          state_q <= ST_WAIT_MARCH;
        end

        ST_WAIT_MARCH: begin
          if (i_march_done) begin
            state_q <= with_ra_q ? ST_WAIT_IDLE : ST_SESSION_END;
          end
        end

        ST_WAIT_IDLE: begin
          if (i_lanes_idle) begin
            run_end_q <= 1'b1;
            state_q <= ST_WAIT_RA;
          end
        end

        ST_WAIT_RA: begin
          if (i_ra_done) begin
            res_retest_q <= i_ra_retest & sess_mask_q & ~i_lanes_overflow;
            res_ovf_q <= i_lanes_overflow & sess_mask_q;
            state_q <= ST_SESSION_END;
          end
        end

        // Retest right after a first run, otherwise move on
        ST_SESSION_END: begin
          if (phase_q == PH_PASS) begin
            for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
              if (WINDOW_W'(w) == sess_base_q[ARRAY_ID_W-1:LANE_W]) begin
                ovf_map_q[w] <= ovf_map_q[w] | (res_ovf_q & ~wrap_lanes & id_exists[w]);
              end
              if (WINDOW_W'(w) == sess_base_q[ARRAY_ID_W-1:LANE_W] + WINDOW_W'(1)) begin
                ovf_map_q[w] <= ovf_map_q[w] | (res_ovf_q & wrap_lanes & id_exists[w]);
              end
            end
          end
          if (phase_q == PH_PAIR && pair_multi_q) begin
            solo_mask_q <= (run_second_q ? solo_mask_q : '0) | res_ovf_q;
          end else if (phase_q == PH_PAIR) begin
            solo_mask_q <= '0;
          end

          if (!run_second_q && res_retest_q != '0) begin
            sess_mask_q <= res_retest_q;
            act_left_q <= res_retest_q;
            run_second_q <= 1'b1;
            state_q <= ST_ACT_CLEAR;
          end else if (phase_q == PH_PASS) begin
            pass_cur_q <= plan_end_q + ARRAY_ID_W'(1);
            state_q <= ST_PLAN_END;
          end else begin
            state_q <= ST_SOLO_NEXT;
          end
        end

        // Overflow reruns in pairs on distinct lanes
        ST_RERUN_SCAN: begin
          if (32'(rerun_w_q) >= NUM_WINDOWS) begin
            state_q <= ST_CHAIN_START;
          end else if (rerun_word == '0) begin
            rerun_w_q <= rerun_w_q + WINDOW_W'(1);
          end else begin
            rerun_first_q <= lowest_bit(rerun_word);
            rerun_same_q <= lowest_bit(rerun_word & ~lowest_bit(rerun_word));
            state_q <= ST_RERUN_PICK;
          end
        end

        ST_RERUN_PICK: begin
          for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
            if (WINDOW_W'(w) == rerun_w_q) begin
              ovf_map_q[w] <= rerun_word & ~rerun_pair;
            end
            if (WINDOW_W'(w) == rerun_w_q + WINDOW_W'(1)) begin
              ovf_map_q[w] <= ovf_map_q[w] & ~rerun_cross;
            end
          end
          sess_base_q <= {rerun_w_q, rerun_first_lane};
          sess_mask_q <= rerun_pair;
          act_left_q <= rerun_pair;
          pair_multi_q <= (rerun_pair != rerun_first_q);
          type_q <= array_type({rerun_w_q, LANE_W'(0)});
          run_second_q <= 1'b0;
          phase_q <= PH_PAIR;
          state_q <= ST_ACT_CLEAR;
        end

        // Members of a pair that overflowed again, one at a time
        ST_SOLO_NEXT: begin
          if (solo_mask_q != '0) begin
            solo_mask_q <= solo_mask_q & ~solo_low;
            sess_mask_q <= solo_low;
            act_left_q <= solo_low;
            run_second_q <= 1'b0;
            phase_q <= PH_SOLO;
            state_q <= ST_ACT_CLEAR;
          end else begin
            state_q <= ST_RERUN_SCAN;
          end
        end

        // Repair chain load and check
        ST_CHAIN_START: begin
          if (rt_state_q == RT_DONE) begin
            chain_load_q <= 1'b1;
            state_q <= ST_CHAIN_WAIT;
          end
        end

        ST_CHAIN_WAIT: begin
          if (i_chain_done) begin
            func_en_q <= !i_chain_err;
            busy_q <= 1'b0;
            poweron_active_q <= 1'b0;
            if (flow_q == FLOW_POWERON) poweron_done_q <= 1'b1;
            run_done_q <= (flow_q == FLOW_RUN);
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign o_func_en = func_en_q;
  assign o_act = act_q;
  assign o_type = type_q;
  assign o_march_start = march_start_q;
  assign o_march_alg = march_alg_q;
  assign o_march_row_fast = march_row_fast_q;
  assign o_march_bg_mask = march_bg_mask_q;
  assign o_run_start = run_start_q;
  assign o_run_second = run_second_q;
  assign o_run_end = run_end_q;
  assign o_img_clear = img_clear_q;
  assign o_res_clear = res_clear_q;
  assign o_fuse_load = fuse_load_q;
  assign o_chain_load = chain_load_q;
  assign o_busy = busy_q;
  assign o_poweron_done = poweron_done_q;
  assign o_poweron_cycles = poweron_cycles_q;
  assign o_run_done = run_done_q;
  assign o_cmd_err = cmd_err_q;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] sva_act_lanes_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_act.clear) begin
      sva_act_lanes_q <= '0;
    end else if (o_act.valid) begin
      sva_act_lanes_q[o_act.id[LANE_W-1:0]] <= 1'b1;
    end
  end

  a_act_one_kind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_act.clear && o_act.valid))
    else $error("activation clear and id together");

  a_act_type : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act.valid |-> array_type(o_act.id) == o_type && o_act.id <= LAST_ID)
    else $error("activated id outside the session type");

  a_act_lane_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act.valid |-> !sva_act_lanes_q[o_act.id[LANE_W-1:0]])
    else $error("two arrays of a session on one lane");

  a_act_offline : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act.valid || o_act.clear || o_march_start || o_chain_load |-> !o_func_en)
    else $error("offline step with the functional ports enabled");

  a_run_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_start |-> !i_march_busy && with_ra_q)
    else $error("run start during a March run");

  a_ra_ready_drops : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_start |=> !i_ra_ready)
    else $error("analysis ready still high after run start");

  a_march_start_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_march_start |-> !i_march_busy && (!with_ra_q || $past(i_ra_ready)))
    else $error("march start before the analysis is ready");

  a_march_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_march_done |-> state_q == ST_WAIT_MARCH)
    else $error("unexpected march done");

  a_march_cfg_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_march_busy |-> $stable(o_march_alg) && $stable(o_march_row_fast) &&
                     $stable(o_march_bg_mask) && $stable(o_type))
    else $error("March configuration changed during a run");

  a_run_end_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_end |-> $past(i_lanes_idle) && !i_march_busy)
    else $error("run end before the lanes are idle");

  a_ra_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ra_done |-> state_q == ST_WAIT_RA)
    else $error("unexpected analysis done");

  a_run_second_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q inside {ST_RUN_GAP, ST_WAIT_READY, ST_WAIT_MARCH, ST_WAIT_IDLE,
                    ST_WAIT_RA} |-> $stable(o_run_second) && $stable(o_type))
    else $error("run_second or type changed during a run");

  a_retest_subset : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q == ST_SESSION_END && !run_second_q && res_retest_q != '0 |->
        (res_retest_q & ~sess_mask_q) == '0 && (res_retest_q & res_ovf_q) == '0)
    else $error("retest lane outside the session or overflowed");

  a_rerun_size : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_q != PH_PASS && o_run_start |-> $countones(sess_mask_q) <= 2)
    else $error("rerun session of more than two arrays");

  a_clear_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_img_clear_done || i_res_clear_done |-> rt_state_q == RT_WAIT_CLEAR)
    else $error("unexpected clear done");

  a_fuse_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fuse_load_done |-> rt_state_q == RT_WAIT_FUSE)
    else $error("unexpected fuse load done");

  a_chain_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chain_done |-> state_q == ST_CHAIN_WAIT)
    else $error("unexpected chain done");

  a_poweron_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_func_en && !poweron_active_q |=> $stable(o_poweron_cycles))
    else $error("power-on cycle count moved after the flow");
`endif

endmodule
