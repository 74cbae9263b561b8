// Allocation of the shared spare arrays at the end of a pass with analysis.
// While the pass runs we watch the kept results as the analysis writes them
// and keep, per pair, the best data array that needs the spare (a need seen
// in both runs beats one seen in the kept run only, then the lower id), so
// the end of the pass needs no search. At the end each pair's map word is read
// from the image, a free spare is mapped, and for every valid map the
// replaced array's image entry loses its fuse candidates and the result
// entries of the replaced array and the spare are marked.
module cnm_spare_alloc
  import cnm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  res_wr_t                         i_res_wr,
    input  logic                            i_res_first_unrep,
    input  logic                            i_run_second,
    input  logic                            i_rerun_final,
    input  logic                            i_start,
    output logic                            o_done,
    output img_req_t                        o_img_req,
    input  img_rsp_t                        i_img_rsp,
    output res_wr_t                         o_res_wr,
    output res_rd_t                         o_res_rd,
    input  logic     [        RESULT_W-1:0] i_res_rdata,
    input  logic                            i_res_rvalid,
    output logic     [NUM_SPARE_ARRAYS-1:0] o_spare_usable,
    output logic                            o_in_use_unrep,
    output logic                            o_transient
);

  typedef enum logic [3:0] {
    A_IDLE,
    A_MAP_RD,
    A_MAP_WAIT,
    A_MAP_WR,
    A_IMG_RD,
    A_IMG_WAIT,
    A_IMG_WR,
    A_RES_RD,
    A_RES_WR,
    A_SPARE_RD,
    A_SPARE_WR,
    A_NEXT,
    A_DONE
  } alloc_state_e;

  // Data array of a pair: bank bit and way
  localparam int unsigned TARGET_W = 1 + WAY_W;

  typedef struct packed {
    logic valid;
    logic hard;
    logic [TARGET_W-1:0] target;
  } need_t;

  // Kept results of the pass, of which only the outcome is looked at
  /* verilator lint_off UNUSEDSIGNAL */
  result_t res;
  /* verilator lint_on UNUSEDSIGNAL */
  arr_type_e res_type;
  logic [PAIR_W-1:0] res_pair;
  logic [TARGET_W-1:0] res_target;
  logic res_final_unrep;
  logic res_hard;

  assign res = result_t'(i_res_wr.data);
  assign res_type = array_type(i_res_wr.id);
  assign res_pair = (res_type == ARR_SPARE) ? i_res_wr.id[PAIR_W-1:0] : i_res_wr.id[6:5];
  assign res_target = i_res_wr.id[TARGET_W-1:0];

  // A kept unrepairable result is a retest's, or an overflow that is not
  // run again. An overflow stands for a first run that was unrepairable too.
  assign res_final_unrep = res.unrepairable & (res.overflow ? i_rerun_final : i_run_second);
  assign res_hard = res.overflow | i_res_first_unrep;

  need_t [NUM_SPARE_ARRAYS-1:0] best_r;
  logic [NUM_SPARE_ARRAYS-1:0] other_need_r;
  logic [NUM_SPARE_ARRAYS-1:0] usable_r;
  logic [NUM_SPARE_ARRAYS-1:0] spare_unrep_r;
  logic fixed_unrep_r;

  need_t best;
  logic beats_best;

  assign best = best_r[res_pair];
  assign beats_best = !best.valid || (res_hard && !best.hard) ||
                      ((res_hard == best.hard) && (res_target < best.target));

  // End of the pass
  alloc_state_e state_r;
  logic [PAIR_W-1:0] pair_r;
  spare_map_t map_r;
  logic map_bad_r;
  logic new_map_r;
  logic mapped_r;
  logic [TARGET_W-1:0] target_r;
  logic [IMG_W-1:0] word_r;
  logic unrep_seen_r;
  logic transient_r;
  logic done_r;
  logic in_use_unrep_r;

  // Fused and candidate flags of a map word stay with the fuse controller
  /* verilator lint_off UNUSEDSIGNAL */
  img_map_t map_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  img_entry_t entry_rd;
  img_entry_t entry_clean;
  result_t res_rd;
  result_t res_marked;
  img_map_t new_word;
  need_t pair_best;
  logic spare_free;
  logic best_replaced;
  logic pair_unrep;

  assign map_rd = img_map_t'(i_img_rsp.rdata);
  assign entry_rd = img_entry_t'(i_img_rsp.rdata);
  assign res_rd = result_t'(i_res_rdata);
  assign pair_best = best_r[pair_r];
  assign spare_free = !map_rd.map.valid && !map_rd.bad && usable_r[pair_r];

  // A replaced array's allocations never spend fuse slots
  always_comb begin
    entry_clean = entry_rd;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      entry_clean.spare[i].cand = 1'b0;
    end
    entry_clean.col.cand = 1'b0;
  end

  // Map word of a new allocation, a fuse candidate for a hard need
  always_comb begin
    new_word = '0;
    new_word.cand = pair_best.hard;
    new_word.map.valid = 1'b1;
    new_word.map.bank = pair_best.target[WAY_W];
    new_word.map.way = pair_best.target[WAY_W-1:0];
  end

  // Result marks: replaced (with the spare's index) on the data array, in
  // use on the spare, and transient for a map given to a kept-only need
  always_comb begin
    res_marked = res_rd;
    if (state_r == A_SPARE_RD) begin
      res_marked.in_use = 1'b1;
    end else begin
      res_marked.replaced = 1'b1;
      res_marked.spare = pair_r;
      if (new_map_r && !pair_best.hard) res_marked.transient = 1'b1;
    end
  end

  // An array in use stays unrepairable: a need left without the spare, or
  // the mapped spare itself
  assign best_replaced = map_r.valid && ({map_r.bank, map_r.way} == pair_best.target);
  assign pair_unrep = (pair_best.valid && !new_map_r && !best_replaced) || other_need_r[pair_r] ||
                      (mapped_r && spare_unrep_r[pair_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r <= '0;
      other_need_r <= '0;
      usable_r <= '0;
      spare_unrep_r <= '0;
      fixed_unrep_r <= 1'b0;
    end else if (state_r == A_DONE) begin
      best_r <= '0;
      other_need_r <= '0;
      spare_unrep_r <= '0;
      fixed_unrep_r <= 1'b0;
    end else if (i_res_wr.valid) begin
      case (res_type)
        ARR_DAT: begin
          if (res_final_unrep) begin
            if (beats_best) begin
              best_r[res_pair] <= '{valid: 1'b1, hard: res_hard, target: res_target};
            end
            if (best.valid) other_need_r[res_pair] <= 1'b1;
          end
        end
        ARR_SPARE: begin
          usable_r[res_pair] <= !res.unrepairable;
          if (res_final_unrep) spare_unrep_r[res_pair] <= 1'b1;
        end
        default: begin
          if (res_final_unrep) fixed_unrep_r <= 1'b1;
        end
      endcase
    end
  end

  // Pair by pair: map word, then the replaced array's image entry and the two
  // result entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= A_IDLE;
      pair_r <= '0;
      map_r <= '0;
      map_bad_r <= 1'b0;
      new_map_r <= 1'b0;
      mapped_r <= 1'b0;
      target_r <= '0;
      word_r <= '0;
      unrep_seen_r <= 1'b0;
      transient_r <= 1'b0;
      done_r <= 1'b0;
      in_use_unrep_r <= 1'b0;
    end else begin
      transient_r <= 1'b0;
      done_r <= 1'b0;
      in_use_unrep_r <= 1'b0;
      case (state_r)
        A_IDLE: begin
          if (i_start) begin
            pair_r <= '0;
            unrep_seen_r <= fixed_unrep_r;
            state_r <= A_MAP_RD;
          end
        end

        A_MAP_RD: begin
          if (i_img_rsp.gnt) state_r <= A_MAP_WAIT;
        end

        A_MAP_WAIT: begin
          if (i_img_rsp.rvalid) begin
            map_r <= map_rd.map;
            map_bad_r <= map_rd.bad;
            new_map_r <= spare_free && pair_best.valid;
            mapped_r <= (map_rd.map.valid && !map_rd.bad) || (spare_free && pair_best.valid);
            target_r <= map_rd.map.valid ? {map_rd.map.bank, map_rd.map.way} : pair_best.target;
            word_r <= IMG_W'(new_word);
            if (spare_free && pair_best.valid) begin
              state_r <= A_MAP_WR;
            end else if (map_rd.map.valid && !map_rd.bad) begin
              state_r <= A_IMG_RD;
            end else begin
              state_r <= A_NEXT;
            end
          end
        end

        A_MAP_WR: begin
          transient_r <= i_img_rsp.gnt && !pair_best.hard;
          if (i_img_rsp.gnt) state_r <= A_IMG_RD;
        end

        A_IMG_RD: begin
          if (i_img_rsp.gnt) state_r <= A_IMG_WAIT;
        end

        A_IMG_WAIT: begin
          if (i_img_rsp.rvalid) begin
            word_r  <= IMG_W'(entry_clean);
            state_r <= A_IMG_WR;
          end
        end

        A_IMG_WR: begin
          if (i_img_rsp.gnt) state_r <= A_RES_RD;
        end

        A_RES_RD: begin
          if (i_res_rvalid) begin
            word_r  <= IMG_W'(res_marked);
            state_r <= A_RES_WR;
          end
        end

        A_RES_WR: begin
          state_r <= A_SPARE_RD;
        end

        A_SPARE_RD: begin
          if (i_res_rvalid) begin
            word_r  <= IMG_W'(res_marked);
            state_r <= A_SPARE_WR;
          end
        end

        A_SPARE_WR: begin
          state_r <= A_NEXT;
        end

        A_NEXT: begin
          unrep_seen_r <= unrep_seen_r || pair_unrep;
          pair_r <= pair_r + 1'b1;
          state_r <= (pair_r == PAIR_W'(NUM_SPARE_ARRAYS - 1)) ? A_DONE : A_MAP_RD;
        end

        A_DONE: begin
          done_r <= 1'b1;
          in_use_unrep_r <= unrep_seen_r;
          state_r <= A_IDLE;
        end

        default: state_r <= A_IDLE;
      endcase
    end
  end

  // Ports
  logic [ARRAY_ID_W-1:0] map_id;
  logic [ARRAY_ID_W-1:0] target_id;
  logic [ARRAY_ID_W-1:0] spare_id;

  assign map_id = ARRAY_ID_W'(IMG_MAP_BASE) + ARRAY_ID_W'(pair_r);
  assign target_id = {1'b0, pair_r, target_r};
  assign spare_id = ARRAY_ID_W'(SPARE_ID_BASE) + ARRAY_ID_W'(pair_r);

  always_comb begin
    o_img_req = '0;
    o_img_req.valid = (state_r == A_MAP_RD) || (state_r == A_MAP_WR) || (state_r == A_IMG_RD) ||
                      (state_r == A_IMG_WR);
    o_img_req.write = (state_r == A_MAP_WR) || (state_r == A_IMG_WR);
    o_img_req.id = ((state_r == A_MAP_RD) || (state_r == A_MAP_WR)) ? map_id : target_id;
    o_img_req.wdata = word_r;

    o_res_rd.valid = (state_r == A_RES_RD) || (state_r == A_SPARE_RD);
    o_res_rd.id = (state_r == A_SPARE_RD) ? spare_id : target_id;

    o_res_wr.valid = (state_r == A_RES_WR) || (state_r == A_SPARE_WR);
    o_res_wr.id = (state_r == A_SPARE_WR) ? spare_id : target_id;
    o_res_wr.data = word_r[RESULT_W-1:0];
  end

  assign o_done = done_r;
  assign o_spare_usable = usable_r;
  assign o_in_use_unrep = in_use_unrep_r;
  assign o_transient = transient_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == A_IDLE)
  else $error("spare allocation started while running");

  a_no_results_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_wr.valid |-> state_r == A_IDLE)
  else $error("analysis result written during the spare allocation");

  a_img_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_img_req.valid && !i_img_rsp.gnt |=> o_img_req.valid && $stable(
      o_img_req
  ))
  else $error("image request changed before its grant");

  a_res_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_rd.valid && !i_res_rvalid |=> o_res_rd.valid && $stable(
      o_res_rd.id
  ))
  else $error("result read changed before its data");

  a_new_map_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == A_MAP_WR |-> new_map_r && !map_r.valid && !map_bad_r && usable_r[pair_r])
  else $error("spare mapped while not free");

  a_target_in_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_wr.valid |-> array_type(
      o_res_wr.id
  ) inside {ARR_DAT, ARR_SPARE})
  else $error("allocation wrote the result of an array outside the pairs");
`endif

endmodule
