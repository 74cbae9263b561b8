// Session scheduler. After reset it clears the result file and the repair
// image, loads the fuses, tests every array (March C- with redundancy analysis,
// or the initialization sweep) in sessions of at most the budget, loads and
// checks the repair chain and enables the functional ports. First-run sessions
// walk each type's session order (data, spare, tag, snoop filter), in which 32
// consecutive positions sit on 32 distinct lanes, and activate the arrays of
// the range one id per cycle. Each lane remembers the window of its array, so
// a retest names its failing lanes by id, and overflowed arrays are rerun
// after the pass in pairs, then alone. The spare arrays are then allocated.
// A logic BIST session of the cache controller is a fourth offline flow: the
// scheduler accepts it, stops the ports and hands the controller to cnm_lbist
// until it reports the end, also in the power-on flow after the fuse load.
// For low-voltage screening it copies the RUN's pause, level and timeout,
// stops a RUN on a supply handshake error, keeps array work and the ports
// off while the supply is not nominal, and hands the arrays to the power
// controller for its hold once no power-on flow or RUN needs them.
module cnm_sched
  import cnm_pkg::*;
  import cnm_ra_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_bist_on_reset,
    input  logic                        i_lbist_on_reset,
    input  logic       [           5:0] i_budget,
    input  march_alg_e                  i_alg,
    input  logic                        i_row_fast,
    input  logic       [    NUM_BG-1:0] i_bg_mask,
    input  logic       [ARRAY_ID_W-1:0] i_range_first,
    input  logic       [ARRAY_ID_W-1:0] i_range_last,
    input  logic                        i_cmd_run,
    input  logic                        i_cmd_reload,
    input  logic                        i_cmd_lbist,
    input  logic                        i_fuse_busy,
    output logic                        o_func_en,
    output logic                        o_func_mode,
    output logic                        o_onl_stop,
    output logic                        o_onl_hold,
    input  logic                        i_onl_idle,
    output logic                        o_reload,
    output act_cmd_t                    o_act,
    output arr_type_e                   o_type,
    output logic                        o_march_start,
    output march_alg_e                  o_march_alg,
    output logic                        o_march_row_fast,
    output logic       [    NUM_BG-1:0] o_march_bg_mask,
    input  logic                        i_march_busy,
    input  logic                        i_march_done,
    input  logic                        i_lanes_idle,
    input  logic       [ NUM_LANES-1:0] i_lanes_overflow,
    output logic                        o_run_start,
    output logic                        o_run_second,
    input  logic                        i_ra_ready,
    output logic                        o_run_end,
    input  logic                        i_ra_done,
    input  logic       [ NUM_LANES-1:0] i_ra_retest,
    output logic                        o_rerun_final,
    output logic                        o_alloc_start,
    input  logic                        i_alloc_done,
    output logic                        o_img_clear,
    input  logic                        i_img_clear_done,
    output logic                        o_res_clear,
    input  logic                        i_res_clear_done,
    output logic                        o_fuse_load,
    input  logic                        i_fuse_load_done,
    output logic                        o_chain_load,
    input  logic                        i_chain_done,
    input  logic                        i_chain_err,
    input  logic                        i_lbist_cfg_ok,
    output logic                        o_lbist_accept,
    output logic                        o_lbist_poweron,
    output logic                        o_lbist_start,
    input  logic                        i_lbist_done,
    output logic                        o_lbist_quiet,
    output logic                        o_busy,
    output logic                        o_poweron_done,
    output logic       [          31:0] o_poweron_cycles,
    output logic                        o_run_done,
    output logic                        o_cmd_err,

    // Low-voltage retention screening
    input  march_elem_t [    MAX_ELEMS-1:0] i_elems,
    input  logic        [              4:0] i_num_elems,
    input  ret_pause_t                      i_ret_pause,
    input  logic        [  RET_LEVEL_W-1:0] i_ret_level,
    input  logic        [RET_TIMEOUT_W-1:0] i_ret_timeout,
    output ret_pause_t                      o_ret_pause,
    output logic        [  RET_LEVEL_W-1:0] o_ret_level,
    output logic        [RET_TIMEOUT_W-1:0] o_ret_timeout,
    output logic                            o_screen_run,
    input  logic                            i_not_nominal,
    input  logic                            i_ret_err,
    output logic        [   ARRAY_ID_W-1:0] o_ret_id,
    output logic                            o_march_abort,
    output logic                            o_session_drop,
    input  logic                            i_hold_req,
    input  logic                            i_hold_ack,
    output logic                            o_hold_ready
);

  // Overflow map: four data windows, then the spare, tag and snoop-filter
  // lanes
  localparam int unsigned NUM_DAT_WINDOWS = NUM_DAT_ARRAYS / NUM_LANES;  // 4
  localparam int unsigned MAP_SPARE = NUM_DAT_WINDOWS;
  localparam int unsigned MAP_TAG = NUM_DAT_WINDOWS + 1;
  localparam int unsigned MAP_SF = NUM_DAT_WINDOWS + 2;
  localparam int unsigned NUM_MAP_WORDS = NUM_DAT_WINDOWS + 3;
  localparam int unsigned MAP_W = 3;
  localparam int unsigned MAX_BUDGET = NUM_LANES;
  localparam int unsigned BUDGET_W = 6;
  localparam logic [ARRAY_ID_W-1:0] LAST_ID = ARRAY_ID_W'(NUM_ALL_ARRAYS - 1);
  localparam logic [NUM_BG-1:0] BG_MASK_SOLID = NUM_BG'(1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_START_PASS,
    ST_SEEK,
    ST_ACT_CLEAR,
    ST_WALK,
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
    ST_RERUN_PARTNER,
    ST_RERUN_PICK,
    ST_SOLO_NEXT,
    ST_ALLOC_START,
    ST_ALLOC_WAIT,
    ST_CHAIN_START,
    ST_CHAIN_WAIT,
    ST_ONL_STOP,
    ST_LBIST_RUN,
    ST_LBIST_END,
    ST_HOLD_WAIT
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
    FLOW_RELOAD,
    FLOW_LBIST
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

  // One result per function, so that coverage counts every arm
  function automatic logic [BUDGET_W-1:0] clamp_budget(input logic [5:0] b);
    logic [BUDGET_W-1:0] budget;
    if (b == '0) begin
      budget = BUDGET_W'(1);
    end else if (b > 6'(MAX_BUDGET)) begin
      budget = BUDGET_W'(MAX_BUDGET);
    end else begin
      budget = BUDGET_W'(b);
    end
    return budget;
  endfunction

  // A table element that is a pause with the low-voltage bit set
  function automatic logic table_has_lv(input march_elem_t [MAX_ELEMS-1:0] elems,
                                        input logic [4:0] num);
    logic lv;
    lv = 1'b0;
    for (int unsigned e = 0; e < MAX_ELEMS; e++) begin
      if (5'(e) < num && elems[e].pause && elems[e][ELEM_LV_BIT]) lv = 1'b1;
    end
    return lv;
  endfunction

  function automatic logic [ARRAY_ID_W-1:0] type_size(input arr_type_e t);
    logic [ARRAY_ID_W-1:0] size;
    case (t)
      ARR_DAT:   size = ARRAY_ID_W'(NUM_DAT_ARRAYS);
      ARR_SPARE: size = ARRAY_ID_W'(NUM_SPARE_ARRAYS);
      ARR_TAG:   size = ARRAY_ID_W'(NUM_TAG_ARRAYS);
      default:   size = ARRAY_ID_W'(NUM_SF_ARRAYS);
    endcase
    return size;
  endfunction

  function automatic logic [ARRAY_ID_W-1:0] type_first_id(input arr_type_e t);
    logic [ARRAY_ID_W-1:0] id;
    case (t)
      ARR_DAT:   id = '0;
      ARR_SPARE: id = ARRAY_ID_W'(SPARE_ID_BASE);
      ARR_TAG:   id = ARRAY_ID_W'(TAG_ID_BASE);
      default:   id = ARRAY_ID_W'(SF_ID_BASE);
    endcase
    return id;
  endfunction

  function automatic logic [MAP_W-1:0] map_word(input arr_type_e t, input logic [WINDOW_W-1:0] w);
    logic [MAP_W-1:0] word;
    case (t)
      ARR_DAT:   word = MAP_W'(w);
      ARR_SPARE: word = MAP_W'(MAP_SPARE);
      ARR_TAG:   word = MAP_W'(MAP_TAG);
      default:   word = MAP_W'(MAP_SF);
    endcase
    return word;
  endfunction

  function automatic arr_type_e word_type(input logic [MAP_W-1:0] word);
    arr_type_e t;
    if (word < MAP_W'(NUM_DAT_WINDOWS)) begin
      t = ARR_DAT;
    end else if (word == MAP_W'(MAP_SPARE)) begin
      t = ARR_SPARE;
    end else if (word == MAP_W'(MAP_TAG)) begin
      t = ARR_TAG;
    end else begin
      t = ARR_SF;
    end
    return t;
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
  logic [ARRAY_ID_W-1:0] range_first_q;
  logic [ARRAY_ID_W-1:0] range_last_q;
  logic [ARRAY_ID_W-1:0] pos_q;
  logic [ARRAY_ID_W-1:0] start_q;
  logic [BUDGET_W-1:0] count_q;

  logic [NUM_LANES-1:0] sess_mask_q;
  logic [NUM_LANES-1:0][WINDOW_W-1:0] lane_window_q;
  logic [NUM_LANES-1:0] act_left_q;
  logic [NUM_LANES-1:0] res_retest_q;
  logic [NUM_LANES-1:0] res_ovf_q;

  logic [NUM_MAP_WORDS-1:0][NUM_LANES-1:0] ovf_map_q;
  logic [MAP_W-1:0] rerun_w_q;
  logic [MAP_W-1:0] partner_w_q;
  logic [NUM_LANES-1:0] rerun_first_q;
  logic [NUM_LANES-1:0] rerun_partner_q;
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
  logic alloc_start_q;
  logic busy_q;
  logic poweron_active_q;
  logic poweron_done_q;
  logic [31:0] poweron_cycles_q;
  logic run_done_q;
  logic cmd_err_q;

  // Logic BIST session
  logic lbist_start_q;
  logic lbist_end_q;
  logic lbist_ran_q;
  logic lbist_func_en_q;

  // Screening copies of the RUN, handshake errors and the hold
  ret_pause_t ret_pause_q;
  logic [RET_LEVEL_W-1:0] ret_level_q;
  logic [RET_TIMEOUT_W-1:0] ret_timeout_q;
  logic screen_run_q;
  logic ret_stop_q;
  logic [ARRAY_ID_W-1:0] sess_id_q;
  logic hold_q;
  logic hold_acked_q;
  logic hold_stop_q;

  // Straps, sampled in the first cycle after reset and held to the next reset
  logic strap_seen_q;
  logic bist_strap_q;
  logic lbist_strap_q;
  logic bist_strap;
  logic lbist_strap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strap_seen_q  <= 1'b0;
      bist_strap_q  <= 1'b0;
      lbist_strap_q <= 1'b0;
    end else if (!strap_seen_q) begin
      strap_seen_q  <= 1'b1;
      bist_strap_q  <= i_bist_on_reset;
      lbist_strap_q <= i_lbist_on_reset;
    end
  end

  assign bist_strap  = strap_seen_q ? bist_strap_q : i_bist_on_reset;
  assign lbist_strap = strap_seen_q ? lbist_strap_q : i_lbist_on_reset;

  // Session order walk
  logic [ARRAY_ID_W-1:0] walk_id;
  logic [LANE_W-1:0] walk_lane;
  logic walk_sel;
  logic type_in_range;
  logic [ARRAY_ID_W-1:0] pos_next;
  logic [BUDGET_W-1:0] count_next;
  logic walk_end;

  assign walk_id = session_array(type_q, pos_q);
  assign walk_lane = array_lane(walk_id);
  assign walk_sel = (walk_id >= range_first_q) && (walk_id <= range_last_q);
  assign type_in_range = (range_first_q < type_first_id(
      type_q
  ) + type_size(
      type_q
  )) && (range_last_q >= type_first_id(
      type_q
  ));
  assign pos_next = pos_q + ARRAY_ID_W'(1);
  assign count_next = count_q + BUDGET_W'(walk_sel);

  // A session stops short of the position 32 past its first array, where
  // the lanes would start to repeat
  assign walk_end = (count_next == budget_q) || (pos_next == type_size(
      type_q
  )) || (pos_next - start_q == ARRAY_ID_W'(NUM_LANES));

  // Activation by lane mask, for retests and reruns
  logic [NUM_LANES-1:0] act_low;
  logic [LANE_W-1:0] act_lane;
  logic [ARRAY_ID_W-1:0] act_id;

  assign act_low  = lowest_bit(act_left_q);
  assign act_lane = lane_index(act_low);
  assign act_id   = lane_array(type_q, lane_window_q[act_lane], act_lane);

  // Rerun pairs from the overflow map. The partner is the next entry of the
  // same window, or else the first entry of a later data window on another lane.
  logic [NUM_LANES-1:0] rerun_word;
  logic [NUM_LANES-1:0] rerun_low;
  logic [NUM_LANES-1:0] rerun_same;
  logic [NUM_LANES-1:0] partner_cand;
  logic [NUM_LANES-1:0] solo_pick;

  logic [2**MAP_W-1:0][NUM_LANES-1:0] map_ext;
  logic [NUM_LANES-1:0] rerun_word_q;
  logic scan_wait_q;

  // The scanned map word is registered to keep the word select off the two
  // lowest-bit picks, so the scan waits a cycle after each move.
  assign map_ext = $bits(map_ext)'(ovf_map_q);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rerun_word_q <= '0;
    end else begin
      rerun_word_q <= map_ext[rerun_w_q];
    end
  end

  assign rerun_word = rerun_word_q;
  assign rerun_low = lowest_bit(rerun_word);
  assign rerun_same = lowest_bit(rerun_word & ~rerun_low);
  assign partner_cand = lowest_bit(map_ext[partner_w_q] & ~rerun_first_q);
  assign solo_pick = ((solo_mask_q & rerun_first_q) != '0) ? rerun_first_q : lowest_bit(
      solo_mask_q
  );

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
          rt_state_q  <= RT_WAIT_CLEAR;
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
          rt_state_q  <= RT_WAIT_FUSE;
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
  logic lbist_ok;
  logic lbist_poweron_ok;

  assign cmd_any = i_cmd_run || i_cmd_reload;
  assign run_ok = i_cmd_run && (state_q == ST_IDLE) && !i_fuse_busy &&
                  (i_range_first <= i_range_last) && (i_range_last <= LAST_ID);
  assign reload_ok = i_cmd_reload && !i_cmd_run && (state_q == ST_IDLE) && !i_fuse_busy;

  // A session shares its command write with a RUN or RELOAD only to be refused
  assign lbist_ok = i_cmd_lbist && !cmd_any && (state_q == ST_IDLE) && !i_fuse_busy &&
                    i_lbist_cfg_ok;

  // Power-on session, once, after the fuse load. The power-on settings are
  // checked at elaboration, so it is never refused.
  assign lbist_poweron_ok = (state_q == ST_START_PASS) && lbist_strap && !lbist_ran_q &&
                            (rt_state_q == RT_DONE);

  // A handshake error stops a RUN from the cycle in which it is accepted
  logic run_err;
  logic run_stop;

  assign run_err  = i_ret_err && (run_ok || (flow_q == FLOW_RUN && state_q != ST_IDLE));
  assign run_stop = ret_stop_q || run_err;

  // Main sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_q <= ST_START_PASS;
      flow_q <= FLOW_POWERON;
      phase_q <= PH_PASS;
      with_ra_q <= 1'b0;
      budget_q <= BUDGET_W'(1);
      range_first_q <= '0;
      range_last_q <= '0;
      pos_q <= '0;
      start_q <= '0;
      count_q <= '0;
      sess_mask_q <= '0;
      lane_window_q <= '0;
      act_left_q <= '0;
      res_retest_q <= '0;
      res_ovf_q <= '0;
      ovf_map_q <= '0;
      rerun_w_q <= '0;
      scan_wait_q <= 1'b1;
      partner_w_q <= '0;
      rerun_first_q <= '0;
      rerun_partner_q <= '0;
      pair_multi_q <= 1'b0;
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
      alloc_start_q <= 1'b0;
      busy_q <= 1'b1;
      poweron_active_q <= 1'b1;
      poweron_done_q <= 1'b0;
      poweron_cycles_q <= '0;
      run_done_q <= 1'b0;
      cmd_err_q <= 1'b0;
      lbist_start_q <= 1'b0;
      lbist_end_q <= 1'b0;
      lbist_ran_q <= 1'b0;
      lbist_func_en_q <= 1'b0;
      ret_pause_q <= '{prescale: '0, count: RET_PAUSE_RESET};
      ret_level_q <= '0;
      screen_run_q <= 1'b0;
      ret_stop_q <= 1'b0;
    end else begin
      act_q <= '0;
      march_start_q <= 1'b0;
      run_start_q <= 1'b0;
      run_end_q <= 1'b0;
      chain_load_q <= 1'b0;
      alloc_start_q <= 1'b0;
      run_done_q <= 1'b0;
      cmd_err_q <= (cmd_any && !run_ok && !reload_ok) || (i_cmd_lbist && !lbist_ok);
      lbist_start_q <= 1'b0;
      lbist_end_q <= 1'b0;
      if (run_err) ret_stop_q <= 1'b1;

      if (poweron_active_q) begin
        poweron_cycles_q <= poweron_cycles_q + 32'd1;
      end

      case (state_q)
        // Wait for commands
        ST_IDLE: begin
          // A running online slice is ended first, with the ports up
          if (run_ok) begin
            flow_q <= FLOW_RUN;
            busy_q <= 1'b1;
            with_ra_q <= 1'b1;
            march_alg_q <= i_alg;
            march_row_fast_q <= i_row_fast;
            march_bg_mask_q <= i_bg_mask;
            budget_q <= clamp_budget(i_budget);
            range_first_q <= i_range_first;
            range_last_q <= i_range_last;
            type_q <= ARR_DAT;
            pos_q <= '0;
            phase_q <= PH_PASS;
            ovf_map_q <= '0;
            rerun_w_q <= '0;
            ret_pause_q <= i_ret_pause;
            ret_level_q <= i_ret_level;
            screen_run_q <= (i_alg == ALG_RETENTION) ||
                            (i_alg == ALG_TABLE && table_has_lv(i_elems, i_num_elems));
            ret_stop_q <= i_ret_err;
            // A RUN accepted during a hold waits for its end
            if (hold_q) begin
              state_q <= ST_HOLD_WAIT;
            end else if (i_onl_idle) begin
              func_en_q <= 1'b0;
              state_q   <= ST_SEEK;
            end else begin
              state_q <= ST_ONL_STOP;
            end
          end else if (reload_ok) begin
            flow_q <= FLOW_RELOAD;
            busy_q <= 1'b1;
            if (i_onl_idle) begin
              func_en_q <= 1'b0;
              state_q   <= ST_CHAIN_START;
            end else begin
              state_q <= ST_ONL_STOP;
            end
          end else if (lbist_ok) begin
            flow_q <= FLOW_LBIST;
            busy_q <= 1'b1;
            lbist_func_en_q <= func_en_q;
            if (i_onl_idle) begin
              func_en_q <= 1'b0;
              lbist_start_q <= 1'b1;
              state_q <= ST_LBIST_RUN;
            end else begin
              state_q <= ST_ONL_STOP;
            end
          end
        end

        ST_ONL_STOP: begin
          if (i_onl_idle) begin
            func_en_q <= 1'b0;
            lbist_start_q <= (flow_q == FLOW_LBIST);
            case (flow_q)
              FLOW_RUN: state_q <= run_stop ? ST_ALLOC_START : ST_SEEK;
              FLOW_LBIST: state_q <= ST_LBIST_RUN;
              default: state_q <= ST_CHAIN_START;
            endcase
          end
        end

        // The ports stay down from the end of the hold. No slice starts
        // meanwhile, because the online engine is held in this state.
        ST_HOLD_WAIT: begin
          if (run_stop) begin
            func_en_q <= 1'b0;
            state_q   <= ST_ALLOC_START;
          end else if (!hold_q) begin
            func_en_q <= 1'b0;
            state_q   <= i_onl_idle ? ST_SEEK : ST_ONL_STOP;
          end
        end

        // Logic BIST session. The ports come back as they were before it,
        // so a session after a failed chain check leaves them off.
        ST_LBIST_RUN: begin
          if (i_lbist_done) begin
            lbist_end_q <= 1'b1;
            if (flow_q == FLOW_LBIST) begin
              func_en_q <= lbist_func_en_q;
              busy_q <= 1'b0;
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_LBIST_END;
            end
          end
        end

        // The power-on pass starts in the cycle after the results are set
        ST_LBIST_END: begin
          state_q <= ST_START_PASS;
        end

        // Power-on pass, after the fuse load when it uses the analysis and
        // after the logic BIST session when the strap asks for one
        ST_START_PASS: begin
          if (lbist_strap && !lbist_ran_q) begin
            if (lbist_poweron_ok) begin
              lbist_ran_q <= 1'b1;
              lbist_start_q <= 1'b1;
              state_q <= ST_LBIST_RUN;
            end
          end else if (!bist_strap || rt_state_q == RT_DONE) begin
            with_ra_q <= bist_strap;
            march_alg_q <= bist_strap ? ALG_MARCH_CM : ALG_INIT;
            march_row_fast_q <= 1'b0;
            march_bg_mask_q <= BG_MASK_SOLID;
            budget_q <= clamp_budget(i_budget);
            range_first_q <= '0;
            range_last_q <= LAST_ID;
            type_q <= ARR_DAT;
            pos_q <= '0;
            phase_q <= PH_PASS;
            ovf_map_q <= '0;
            rerun_w_q <= '0;
            state_q <= ST_SEEK;
          end
        end

        // First array of the next first-run session, type by type
        ST_SEEK: begin
          if (run_stop) begin
            state_q <= ST_ALLOC_START;
          end else if (!type_in_range || pos_q == type_size(type_q)) begin
            pos_q <= '0;
            if (type_q == ARR_DAT) begin
              type_q <= ARR_SPARE;
            end else if (type_q == ARR_SPARE) begin
              type_q <= ARR_TAG;
            end else if (type_q == ARR_TAG) begin
              type_q <= ARR_SF;
            end else begin
              scan_wait_q <= 1'b1;
              state_q <= with_ra_q ? ST_RERUN_SCAN : ST_CHAIN_START;
            end
          end else if (walk_sel) begin
            start_q <= pos_q;
            count_q <= '0;
            sess_mask_q <= '0;
            run_second_q <= 1'b0;
            phase_q <= PH_PASS;
            state_q <= ST_ACT_CLEAR;
          end else begin
            pos_q <= pos_next;
          end
        end

        // Activation
        ST_ACT_CLEAR: begin
          act_q.clear <= 1'b1;
          res_retest_q <= '0;
          res_ovf_q <= '0;
          if (run_stop) begin
            state_q <= ST_ALLOC_START;
          end else begin
            state_q <= (phase_q == PH_PASS && !run_second_q) ? ST_WALK : ST_ACT_IDS;
          end
        end

        ST_WALK: begin
          if (walk_sel) begin
            act_q.valid <= 1'b1;
            act_q.id <= walk_id;
            sess_mask_q[walk_lane] <= 1'b1;
            lane_window_q[walk_lane] <= array_window(walk_id);
          end
          count_q <= count_next;
          pos_q   <= pos_next;
          if (run_stop) begin
            state_q <= ST_ALLOC_START;
          end else if (walk_end) begin
            state_q <= with_ra_q ? ST_RUN_START : ST_MARCH_START;
          end
        end

        ST_ACT_IDS: begin
          act_q.valid <= 1'b1;
          act_q.id <= act_id;
          act_left_q <= act_left_q & ~act_low;
          // Retests and reruns, so always with the analysis
          if (run_stop) begin
            state_q <= ST_ALLOC_START;
          end else if ((act_left_q & ~act_low) == '0) begin
            state_q <= ST_RUN_START;
          end
        end

        // Run with analysis
        ST_RUN_START: begin
          if (run_stop) begin
            state_q <= ST_ALLOC_START;
          end else begin
            run_start_q <= 1'b1;
            state_q <= ST_RUN_GAP;
          end
        end

        // The analysis still shows ready from the previous run in this cycle
        ST_RUN_GAP: begin
          state_q <= ST_WAIT_READY;
        end

        // The arrays are touched only at the nominal supply. A dropped run
        // still ends through the analysis, which writes nothing for it.
        ST_WAIT_READY: begin
          if (i_ra_ready && run_stop) begin
            state_q <= ST_WAIT_IDLE;
          end else if (i_ra_ready && !i_not_nominal) begin
            march_start_q <= 1'b1;
            state_q <= ST_WAIT_MARCH;
          end
        end

        ST_MARCH_START: begin
          if (!i_not_nominal) begin
            march_start_q <= 1'b1;
            state_q <= ST_WAIT_MARCH;
          end
        end

        ST_WAIT_MARCH: begin
          if (i_march_done || run_stop) begin
            state_q <= with_ra_q ? ST_WAIT_IDLE : ST_SESSION_END;
          end
        end

        ST_WAIT_IDLE: begin
          if (i_lanes_idle && !i_march_busy) begin
            run_end_q <= 1'b1;
            state_q   <= ST_WAIT_RA;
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
            for (int unsigned l = 0; l < NUM_LANES; l++) begin
              if (res_ovf_q[l]) begin
                ovf_map_q[map_word(type_q, lane_window_q[l])][l] <= 1'b1;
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
            state_q <= ST_SEEK;
          end else begin
            state_q <= ST_SOLO_NEXT;
          end

          // No later session, retest or rerun after a handshake error
          if (run_stop) state_q <= ST_ALLOC_START;
        end

        // Overflow reruns in pairs on distinct lanes
        ST_RERUN_SCAN: begin
          if (scan_wait_q) begin
            scan_wait_q <= 1'b0;
          end else if (32'(rerun_w_q) >= NUM_MAP_WORDS) begin
            state_q <= ST_ALLOC_START;
          end else if (rerun_word == '0) begin
            rerun_w_q   <= rerun_w_q + MAP_W'(1);
            scan_wait_q <= 1'b1;
          end else if (budget_q == BUDGET_W'(1)) begin
            rerun_first_q <= rerun_low;
            rerun_partner_q <= '0;
            partner_w_q <= rerun_w_q;
            state_q <= ST_RERUN_PICK;
          end else begin
            rerun_first_q <= rerun_low;
            rerun_partner_q <= rerun_same;
            partner_w_q <= rerun_w_q;
            if (rerun_same == '0 && 32'(rerun_w_q) + 1 < NUM_DAT_WINDOWS) begin
              partner_w_q <= rerun_w_q + MAP_W'(1);
              state_q <= ST_RERUN_PARTNER;
            end else begin
              state_q <= ST_RERUN_PICK;
            end
          end
        end

        ST_RERUN_PARTNER: begin
          rerun_partner_q <= partner_cand;
          if (partner_cand == '0 && 32'(partner_w_q) + 1 < NUM_DAT_WINDOWS) begin
            partner_w_q <= partner_w_q + MAP_W'(1);
          end else begin
            state_q <= ST_RERUN_PICK;
          end
        end

        ST_RERUN_PICK: begin
          for (int unsigned w = 0; w < NUM_MAP_WORDS; w++) begin
            logic [NUM_LANES-1:0] taken;
            taken = '0;
            if (MAP_W'(w) == rerun_w_q) taken = taken | rerun_first_q;
            if (MAP_W'(w) == partner_w_q) taken = taken | rerun_partner_q;
            ovf_map_q[w] <= ovf_map_q[w] & ~taken;
          end
          for (int unsigned l = 0; l < NUM_LANES; l++) begin
            if (rerun_first_q[l]) lane_window_q[l] <= rerun_w_q[WINDOW_W-1:0];
            if (rerun_partner_q[l]) lane_window_q[l] <= partner_w_q[WINDOW_W-1:0];
          end
          sess_mask_q <= rerun_first_q | rerun_partner_q;
          act_left_q <= rerun_first_q | rerun_partner_q;
          pair_multi_q <= (rerun_partner_q != '0);
          type_q <= word_type(rerun_w_q);
          run_second_q <= 1'b0;
          phase_q <= PH_PAIR;
          state_q <= ST_ACT_CLEAR;
        end

        // Members of a pair that overflowed again, one at a time, first
        // member first
        ST_SOLO_NEXT: begin
          if (solo_mask_q != '0) begin
            solo_mask_q <= solo_mask_q & ~solo_pick;
            sess_mask_q <= solo_pick;
            act_left_q <= solo_pick;
            run_second_q <= 1'b0;
            phase_q <= PH_SOLO;
            state_q <= ST_ACT_CLEAR;
          end else begin
            scan_wait_q <= 1'b1;
            state_q <= ST_RERUN_SCAN;
          end
        end

        // Spare arrays, after the last run of a pass with the analysis
        ST_ALLOC_START: begin
          if (rt_state_q == RT_DONE) begin
            alloc_start_q <= 1'b1;
            state_q <= ST_ALLOC_WAIT;
          end
        end

        ST_ALLOC_WAIT: begin
          if (i_alloc_done) state_q <= ST_CHAIN_START;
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
            run_done_q <= (flow_q != FLOW_POWERON);
            ret_stop_q <= 1'b0;
            screen_run_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // Reruns are skipped after a handshake error as well
      if (run_stop && state_q inside {ST_RERUN_SCAN, ST_RERUN_PARTNER, ST_RERUN_PICK,
                                      ST_SOLO_NEXT}) begin
        state_q <= ST_ALLOC_START;
      end
    end
  end

  // The timeout copy follows the register while no command runs, so a wait
  // outside a RUN uses the present value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_timeout_q <= RET_TIMEOUT_RESET;
    end else if (!busy_q) begin
      ret_timeout_q <= i_ret_timeout;
    end
  end

  // First array activated in the session in progress, for RET_STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_id_q <= RET_NO_ARRAY;
    end else if (state_q inside {ST_IDLE, ST_ACT_CLEAR, ST_SESSION_END, ST_ALLOC_START}) begin
      sess_id_q <= RET_NO_ARRAY;
    end else if (act_q.valid && sess_id_q == RET_NO_ARRAY) begin
      sess_id_q <= act_q.id;
    end
  end

  assign o_ret_id = (act_q.valid && sess_id_q == RET_NO_ARRAY) ? act_q.id : sess_id_q;

  // Hold for the power controller. An online slice is ended as for a RUN,
  // and a power-on flow or RUN in progress is waited for. A RELOAD or logic
  // BIST session touches no array, so the hold may start under it.
  logic array_flow;
  logic hold_free;
  logic hold_stop;
  logic hold_block;

  assign array_flow = (state_q != ST_IDLE) && (flow_q == FLOW_POWERON || flow_q == FLOW_RUN) &&
                      !(state_q == ST_CHAIN_WAIT && i_chain_done);
  assign hold_free = i_onl_idle && !array_flow && !run_ok;
  assign hold_stop = !i_onl_idle && ((i_hold_req && !hold_q) || hold_stop_q);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_q       <= 1'b0;
      hold_acked_q <= 1'b0;
      hold_stop_q  <= 1'b0;
    end else begin
      hold_stop_q <= hold_stop;
      if (!hold_q) begin
        hold_q       <= i_hold_req && hold_free;
        hold_acked_q <= 1'b0;
      end else begin
        hold_q       <= i_hold_req || i_hold_ack;
        hold_acked_q <= hold_acked_q || i_hold_ack;
      end
    end
  end

  // The ports come back in the cycle in which the acknowledge has fallen
  assign hold_block = hold_q && (i_hold_req || i_hold_ack || !hold_acked_q);

  // The ports' ready sees the supply and the hold. Test mode in the bank
  // ports and the online engine see only the offline flows, because the
  // arrays keep their words through a flag or a hold. The engine's slices
  // are held off by o_onl_hold in a hold, and it stalls by itself while the
  // supply is not nominal. A falling func_mode would clear its initialized
  // vector and every slice state as for a RUN.
  assign o_func_en = func_en_q && !i_not_nominal && !hold_block && (state_q != ST_HOLD_WAIT);
  assign o_func_mode = func_en_q;
  assign o_onl_stop = (state_q == ST_ONL_STOP) || hold_stop;

  // The engine must not take an array in the cycle a command is accepted,
  // because the command has already seen it idle, nor while a hold is asked
  // for or held
  assign o_onl_hold = run_ok || reload_ok || lbist_ok || i_hold_req || hold_q ||
                      (state_q == ST_HOLD_WAIT);
  assign o_hold_ready = hold_q;

  // The engine stops at once on an error. The analysis closes the session
  // in progress without results.
  assign o_march_abort = run_stop && (state_q == ST_WAIT_MARCH || state_q == ST_WAIT_IDLE);
  assign o_session_drop = run_stop && (state_q inside {ST_RUN_GAP, ST_WAIT_READY, ST_WAIT_MARCH,
                                                       ST_WAIT_IDLE, ST_WAIT_RA});
  assign o_ret_pause = ret_pause_q;
  assign o_ret_level = ret_level_q;
  assign o_ret_timeout = ret_timeout_q;
  assign o_screen_run = screen_run_q;

  // A reload and a logic BIST session leave every array word as it was, so
  // the online engine keeps its initialized vector through them
  assign o_reload = (flow_q == FLOW_RELOAD) || (flow_q == FLOW_LBIST);
  assign o_act = act_q;
  assign o_type = type_q;
  assign o_march_start = march_start_q;
  assign o_march_alg = march_alg_q;
  assign o_march_row_fast = march_row_fast_q;
  assign o_march_bg_mask = march_bg_mask_q;
  assign o_run_start = run_start_q;
  assign o_run_second = run_second_q;
  assign o_run_end = run_end_q;
  assign o_alloc_start = alloc_start_q;

  // An overflow in this session is not run again
  assign o_rerun_final = (phase_q == PH_SOLO) || (phase_q == PH_PAIR && !pair_multi_q);
  assign o_img_clear = img_clear_q;
  assign o_res_clear = res_clear_q;
  assign o_fuse_load = fuse_load_q;
  assign o_chain_load = chain_load_q;
  assign o_busy = busy_q;
  assign o_poweron_done = poweron_done_q;
  assign o_poweron_cycles = poweron_cycles_q;
  assign o_run_done = run_done_q;
  assign o_cmd_err = cmd_err_q;

  assign o_lbist_accept = lbist_ok || lbist_poweron_ok;
  assign o_lbist_poweron = lbist_poweron_ok;
  assign o_lbist_start = lbist_start_q;

  // From cycle 0 to the cycle in which the results are set, which is the
  // cycle before the ports are ready again
  assign o_lbist_quiet = (state_q == ST_LBIST_RUN) || lbist_end_q;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] sva_act_lanes_q;
  logic [BUDGET_W:0] sva_act_count_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_act.clear) begin
      sva_act_lanes_q <= '0;
      sva_act_count_q <= '0;
    end else if (o_act.valid) begin
      sva_act_lanes_q[array_lane(o_act.id)] <= 1'b1;
      sva_act_count_q <= sva_act_count_q + 1'b1;
    end
  end

  a_act_ids_with_ra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_q == ST_ACT_IDS |-> with_ra_q)
  else $error("sched: activation by id without the analysis");

  a_act_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_act.clear && o_act.valid))
  else $error("activation clear and id together");

  a_act_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_act.valid |-> array_type(
      o_act.id
  ) == o_type && o_act.id <= LAST_ID)
  else $error("activated id outside the session type");

  a_act_lane_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act.valid |-> !sva_act_lanes_q[array_lane(
      o_act.id
  )])
  else $error("two arrays of a session on one lane");

  // A session never holds two arrays of one lane, whatever built it
  a_session_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_start || o_march_start |-> $countones(
      sva_act_lanes_q
  ) == int'(sva_act_count_q))
  else $error("session holds two arrays of one lane");

  a_alloc_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_start |-> with_ra_q && (flow_q == FLOW_POWERON || flow_q == FLOW_RUN) &&
                      rt_state_q == RT_DONE)
  else $error("spare allocation outside a pass with the analysis");

  a_alloc_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_done |-> state_q == ST_ALLOC_WAIT)
  else $error("unexpected spare allocation done");

  a_act_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_start || o_march_start |-> sva_act_count_q != '0 &&
                                     sva_act_count_q <= (BUDGET_W + 1)'(budget_q))
  else $error("session empty or over the budget");

  a_act_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act.valid |-> o_act.id >= range_first_q && o_act.id <= range_last_q)
  else $error("activated id outside the range");

  a_act_offline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act.valid || o_act.clear || o_march_start || o_chain_load |-> !o_func_en)
  else $error("offline step with the functional ports enabled");

  a_run_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_run_start |-> !i_march_busy && with_ra_q)
  else $error("run start during a March run");

  a_ra_ready_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_start |=> !i_ra_ready)
  else $error("analysis ready still high after run start");

  a_march_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_march_start |-> !i_march_busy && (!with_ra_q || $past(
      i_ra_ready
  )))
  else $error("march start before the analysis is ready");

  a_march_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_march_done |-> state_q == ST_WAIT_MARCH)
  else $error("unexpected march done");

  a_march_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_march_busy |-> $stable(
      o_march_alg
  ) && $stable(
      o_march_row_fast
  ) && $stable(
      o_march_bg_mask
  ) && $stable(
      o_type
  ))
  else $error("March configuration changed during a run");

  a_run_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_end |-> $past(
      i_lanes_idle
  ) && !i_march_busy)
  else $error("run end before the lanes are idle");

  a_ra_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ra_done |-> state_q == ST_WAIT_RA)
  else $error("unexpected analysis done");

  a_run_second_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q inside {ST_RUN_GAP, ST_WAIT_READY, ST_WAIT_MARCH, ST_WAIT_IDLE,
                    ST_WAIT_RA} |-> $stable(
      o_run_second
  ) && $stable(
      o_type
  ))
  else $error("run_second or type changed during a run");

  a_retest_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q == ST_SESSION_END && !run_second_q && res_retest_q != '0 |->
        (res_retest_q & ~sess_mask_q) == '0 && (res_retest_q & res_ovf_q) == '0)
  else $error("retest lane outside the session or overflowed");

  a_rerun_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_q != PH_PASS && o_run_start |-> $countones(
      sess_mask_q
  ) <= 2)
  else $error("rerun session of more than two arrays");

  a_rerun_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_q == ST_RERUN_PICK |-> $onehot(
      rerun_first_q
  ) && $onehot0(
      rerun_partner_q
  ) && (rerun_first_q & rerun_partner_q) == '0)
  else $error("rerun pair on one lane");

  a_clear_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_img_clear_done || i_res_clear_done |-> rt_state_q == RT_WAIT_CLEAR)
  else $error("unexpected clear done");

  a_fuse_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fuse_load_done |-> rt_state_q == RT_WAIT_FUSE)
  else $error("unexpected fuse load done");

  a_onl_stop_ports_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q == ST_ONL_STOP |-> func_en_q && o_busy)
  else $error("ports stopped while the online slice is ended");

  a_hold_stop_ports_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_stop |-> func_en_q)
  else $error("ports stopped while a slice is ended for the hold");

  a_func_en_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_not_nominal || i_hold_ack |-> !o_func_en)
  else $error("ports enabled while the supply is not nominal");

  a_march_start_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_march_start |-> $past(
      !i_not_nominal
  ) && !ret_stop_q)
  else $error("March run started off the nominal supply or after a handshake error");

  a_hold_no_array_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_ready |-> !i_march_busy && !o_march_start && !o_run_start && !o_act.valid &&
                     (!o_func_en || !i_hold_req && !i_hold_ack && hold_acked_q))
  else $error("hold ready with array work in progress");

  a_hold_wait_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_q == ST_HOLD_WAIT |-> o_busy &&
                                                            flow_q == FLOW_RUN && !o_func_en)
  else $error("hold wait outside a RUN or with the ports up");

  a_stop_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_stop_q |-> flow_q == FLOW_RUN &&
                                                    state_q != ST_IDLE)
  else $error("handshake stop outside a RUN");

  a_screen_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_screen_run |-> flow_q == FLOW_RUN &&
                                                    o_busy)
  else $error("screen flag outside a RUN");

  a_chain_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chain_done |-> state_q == ST_CHAIN_WAIT)
  else $error("unexpected chain done");

  a_lbist_accept_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbist_accept |-> !run_ok && !reload_ok && !(lbist_ok && lbist_poweron_ok))
  else $error("logic BIST session accepted with another command");

  a_lbist_accept_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lbist_accept |=> o_busy)
  else $error("BUSY low after a logic BIST session was accepted");

  a_lbist_accept_settings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbist_accept && !o_lbist_poweron |-> i_lbist_cfg_ok && !i_fuse_busy && !o_busy)
  else $error("logic BIST session accepted against the command checks");

  a_lbist_start_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lbist_start |-> $past(
      o_lbist_accept
  ) || $past(
      state_q == ST_ONL_STOP
  ))
  else $error("logic BIST start without an accepted session");

  a_lbist_start_ports_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbist_start |-> !o_func_en && o_busy && state_q == ST_LBIST_RUN)
  else $error("logic BIST start with the ports enabled");

  a_lbist_offline_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbist_quiet |-> (!o_func_en || lbist_end_q) && !o_act.valid && !o_act.clear &&
                      !o_march_start && !o_run_start && !o_run_end && !o_chain_load &&
                      !o_fuse_load && !o_img_clear && !o_res_clear)
  else $error("offline step or ports enabled during a logic BIST session");

  a_lbist_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lbist_done |-> state_q == ST_LBIST_RUN)
  else $error("unexpected logic BIST done");

  // A hold acknowledged under the session and the flag keep the ports down
  a_lbist_end_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q == ST_LBIST_RUN && i_lbist_done && flow_q == FLOW_LBIST
    |=> !o_busy && o_func_mode == lbist_func_en_q &&
        (o_func_en == lbist_func_en_q || i_not_nominal || hold_block))
  else $error("BUSY or the ports not back in the cycle after the session ends");

  a_lbist_end_poweron :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_q == ST_LBIST_RUN && i_lbist_done && flow_q == FLOW_POWERON
    |=> o_busy && !o_func_en ##1 state_q == ST_START_PASS)
  else $error("power-on flow did not go on after its logic BIST session");

  a_lbist_poweron_after_fuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbist_poweron |-> rt_state_q == RT_DONE && flow_q == FLOW_POWERON)
  else $error("power-on logic BIST session before the fuse load ended");

  a_lbist_strap_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strap_seen_q |=> $stable(
      {bist_strap, lbist_strap}
  ))
  else $error("straps changed after the first cycle out of reset");

  a_poweron_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_func_en && !poweron_active_q |=> $stable(
      o_poweron_cycles
  ))
  else $error("power-on cycle count moved after the flow");
`endif

endmodule
