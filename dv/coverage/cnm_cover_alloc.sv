// Cover points of the spare allocation's outcomes
module cnm_cover_alloc
  import cnm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Needs as the kept results arrive
    input logic i_need,
    input logic i_need_hard,
    input logic i_best_valid,
    input logic i_best_hard,
    input logic i_beats_best,

    // Map word of a pair at the end of the pass
    input logic i_decide,
    input logic i_pair_need,
    input logic i_pair_need_hard,
    input logic i_map_valid,
    input logic i_map_bad,
    input logic i_usable,
    input logic i_spare_unrep,

    // Pair closed
    input logic i_next,
    input logic i_mapped,
    input logic i_pair_unrep
);

  logic free;
  assign free = !i_map_valid && !i_map_bad && i_usable;

  // Needs of one pair
  c_alloc_hard_beats_kept :
  cover property (@(posedge i_clk) i_rst_n && i_need && i_best_valid && i_need_hard && !i_best_hard);

  c_alloc_kept_loses_to_hard :
  cover property (@(posedge i_clk) i_rst_n && i_need && i_best_valid && !i_need_hard && i_best_hard);

  c_alloc_tie_lower_id :
  cover property (@(posedge i_clk) i_rst_n && i_need && i_best_valid &&
                  i_need_hard == i_best_hard && i_beats_best);

  c_alloc_tie_higher_id :
  cover property (@(posedge i_clk) i_rst_n && i_need && i_best_valid &&
                  i_need_hard == i_best_hard && !i_beats_best);

  // Map decisions
  c_alloc_hard_map :
  cover property (@(posedge i_clk) i_rst_n && i_decide && free && i_pair_need && i_pair_need_hard);

  c_alloc_kept_map :
  cover property (@(posedge i_clk) i_rst_n && i_decide && free && i_pair_need && !i_pair_need_hard);

  c_alloc_spare_bad :
  cover property (@(posedge i_clk) i_rst_n && i_decide && i_pair_need && !i_map_valid && i_map_bad);

  c_alloc_spare_untested :
  cover property (@(posedge i_clk) i_rst_n && i_decide && i_pair_need && !i_map_valid &&
                  !i_map_bad && !i_usable && !i_spare_unrep);

  c_alloc_spare_unrep :
  cover property (@(posedge i_clk) i_rst_n && i_decide && i_pair_need && !i_map_valid &&
                  !i_map_bad && !i_usable && i_spare_unrep);

  c_alloc_map_kept :
  cover property (@(posedge i_clk) i_rst_n && i_decide && i_map_valid && !i_map_bad);

  c_alloc_mapped_unrep :
  cover property (@(posedge i_clk) i_rst_n && i_next && i_mapped && i_spare_unrep && i_pair_unrep);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_spare_alloc cnm_cover_alloc u_cover_alloc (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_need          (i_res_wr.valid && res_type == ARR_DAT && res_final_unrep),
    .i_need_hard     (res_hard),
    .i_best_valid    (best.valid),
    .i_best_hard     (best.hard),
    .i_beats_best    (beats_best),
    .i_decide        (state_r == A_MAP_WAIT && i_img_rsp.rvalid),
    .i_pair_need     (pair_best.valid),
    .i_pair_need_hard(pair_best.hard),
    .i_map_valid     (map_rd.map.valid),
    .i_map_bad       (map_rd.bad),
    .i_usable        (usable_r[pair_r]),
    .i_spare_unrep   (spare_unrep_r[pair_r]),
    .i_next          (state_r == A_NEXT),
    .i_mapped        (mapped_r),
    .i_pair_unrep    (pair_unrep)
);

`default_nettype wire
