// Redundancy analysis for the 32 lanes of a session. At run start each active
// lane's state is loaded from the repair image, with fused spares allocated,
// the fused column excluded and retired spares unusable. During the run one
// fail event per cycle is read, updated and written back through a two-port
// register file, forwarding around the write that the read cannot see yet.
// At run end the final allocation writes the result file and, after a retest,
// the repair image, judging hard defects against the first run's copy kept in
// a second register file. A lane serves four data arrays, so each active lane
// keeps the window of the id that activated it.
module cnm_ra
  import cnm_pkg::*;
  import cnm_ra_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  arr_type_e                      i_type,
    input  act_cmd_t                       i_act,
    input  logic                           i_run_start,
    input  logic                           i_run_second,
    input  logic                           i_screen,
    input  logic                           i_drop,
    input  logic                           i_rerun_final,
    output logic                           o_ready,
    input  logic                           i_run_end,
    output logic                           o_done,
    output logic                           o_commit,
    output logic      [NUM_LANES-1:0]      o_retest,
    input  lane_evt_t                      i_evt,
    output lane_ctl_t                      o_ctl,
    input  logic      [NUM_LANES-1:0]      i_overflow,
    input  logic      [NUM_LANES-1:0][7:0] i_fail_count,
    input  logic      [NUM_LANES-1:0]      i_spio_seen,
    output img_req_t                       o_img_req,
    input  img_rsp_t                       i_img_rsp,
    output res_wr_t                        o_res_wr,
    output logic                           o_res_first_unrep,
    output logic                           o_unrep,
    output logic                           o_transient
);

  typedef enum logic [2:0] {
    RA_IDLE,
    RA_LOAD,
    RA_RUN,
    RA_DRAIN,
    RA_FINAL
  } ra_phase_e;

  ra_phase_e phase_r;
  arr_type_e type_r;
  logic second_r;
  logic drop_r;
  logic ready_r;

  // Session membership from the activation bus
  logic [NUM_LANES-1:0] act_mask_r;
  logic [NUM_LANES-1:0][WINDOW_W-1:0] act_window_r;
  logic [LANE_W-1:0] act_lane;
  logic [NUM_LANES-1:0] active_r;
  logic single_r;

  assign act_lane = array_lane(i_act.id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_mask_r <= '0;
    end else if (i_act.clear) begin
      act_mask_r <= '0;
    end else if (i_act.valid) begin
      act_mask_r[act_lane] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_act.valid && !i_act.clear) begin
      act_window_r[act_lane] <= array_window(i_act.id);
    end
  end

  // Starting state from the image
  logic [NUM_LANES-1:0] load_todo_r;
  logic [LANE_W-1:0] load_lane;
  logic load_req_valid_r;
  logic [LANE_W-1:0] load_req_lane_r;
  logic [IMG_RD_LATENCY-1:0] load_pipe_valid_r;
  logic [IMG_RD_LATENCY-1:0][LANE_W-1:0] load_pipe_lane_r;
  // Only fused entries, retired spares and the column are loaded
  /* verilator lint_off UNUSEDSIGNAL */
  img_entry_t load_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  ra_state_t load_state;
  logic [LANE_W-1:0] load_rsp_lane;

  always_comb begin
    load_lane = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (load_todo_r[l]) load_lane = LANE_W'(l);
    end
  end

  assign load_entry = img_entry_t'(i_img_rsp.rdata);
  assign load_rsp_lane = load_pipe_lane_r[IMG_RD_LATENCY-1];

  // A spare row retired except in one column serves only under that column
  // fused, so it starts with that column as its summary
  logic [NUM_SPARE_ROWS-1:0] load_exception;

  always_comb begin
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      load_exception[i] = load_entry.retired[i] & ~load_entry.spare[i].valid &
                          load_entry.spare[i].row[RETIRE_COL_BIT] & load_entry.col.valid &
                          load_entry.col.fused & ~load_entry.spio_retired &
                          (load_entry.col.idx == load_entry.spare[i].row[BIT_IDX_W-1:0]);
    end
  end

  always_comb begin
    load_state = '0;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      load_state.spare_cols[i] = load_entry.retired[i] ? SUM_RETIRED : SUM_NONE;
      if (load_exception[i]) load_state.spare_cols[i] = COL_W'(load_entry.col.idx);
      load_state.slot[i].valid = load_entry.spare[i].valid & load_entry.spare[i].fused &
                                 ~load_entry.retired[i];
      load_state.slot[i].fused = 1'b1;
      load_state.slot[i].row = load_entry.spare[i].row;
    end
    // A retired spare I/O leaves the spare I/O itself as the only exclusion
    if (load_entry.spio_retired) begin
      load_state.excl_state = EXCL_FUSED;
      load_state.excl_col   = spio_col(type_r);
    end else if (load_entry.col.valid && load_entry.col.fused) begin
      load_state.excl_state = EXCL_FUSED;
      load_state.excl_col   = COL_W'(load_entry.col.idx);
    end
  end

  // Event pipeline: read, then update and write, with forwarding from the
  // write that the read cannot see yet. The update writes the register file
  // in its own cycle, so a read two cycles later already sees it.
  logic s1_valid_r;
  lane_evt_t s1_evt_r;
  logic s1_fwd_wr_r;
  ra_state_t wr_state_r;
  logic ram_we;
  logic [LANE_W-1:0] ram_waddr;
  ra_state_t ram_wdata;

  ra_state_t ram_rdata;
  ra_state_t first_rdata;
  ra_state_t s1_state;
  ra_state_t s1_next;
  logic evt_take;

  assign evt_take = i_evt.valid & (phase_r == RA_RUN);

  assign s1_state = s1_fwd_wr_r ? wr_state_r : ram_rdata;

  cnm_ra_update u_update (
      .i_type (type_r),
      .i_state(s1_state),
      .i_evt  (s1_evt_r),
      .o_state(s1_next)
  );

  // Final allocation
  logic final_start;
  logic final_rd_en;
  logic [LANE_W-1:0] final_rd_lane;
  logic first_wr_en;
  logic [LANE_W-1:0] first_wr_lane;
  ra_state_t first_wr_state;
  img_req_t final_img_req;
  logic final_done;

  assign final_start = (phase_r == RA_DRAIN) & ~s1_valid_r;

  cnm_ra_final u_final (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (final_start),
      .i_active        (active_r),
      .i_second        (second_r),
      .i_screen        (i_screen),
      .i_drop          (drop_r | i_drop),
      .i_single        (single_r),
      .i_rerun_final   (i_rerun_final),
      .i_clear         (i_act.clear),
      .i_type          (type_r),
      .i_window        (act_window_r),
      .o_rd_en         (final_rd_en),
      .o_rd_lane       (final_rd_lane),
      .i_state         (ram_rdata),
      .i_first         (first_rdata),
      .o_first_wr_en   (first_wr_en),
      .o_first_wr_lane (first_wr_lane),
      .o_first_wr_state(first_wr_state),
      .i_overflow      (i_overflow),
      .i_fail_count    (i_fail_count),
      .i_spio_seen     (i_spio_seen),
      .o_img_req       (final_img_req),
      .i_img_rsp       (i_img_rsp),
      .o_res_wr        (o_res_wr),
      .o_res_first_unrep(o_res_first_unrep),
      .o_done          (final_done),
      .o_commit        (o_commit),
      .o_retest        (o_retest),
      .o_unrep         (o_unrep),
      .o_transient     (o_transient)
  );

  // Phase control and pipeline registers
  lane_ctl_t ctl_r;
  logic ctl_change;

  assign ctl_change = (s1_next.excl_state != s1_state.excl_state) |
                      (s1_next.excl_col != s1_state.excl_col);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= RA_IDLE;
      type_r <= ARR_DAT;
      second_r <= 1'b0;
      drop_r <= 1'b0;
      ready_r <= 1'b0;
      active_r <= '0;
      single_r <= 1'b0;
      load_todo_r <= '0;
      load_req_valid_r <= 1'b0;
      load_pipe_valid_r <= '0;
      s1_valid_r <= 1'b0;
      s1_fwd_wr_r <= 1'b0;
      ctl_r <= '0;
    end else begin
      ctl_r <= '0;
      s1_valid_r <= evt_take;
      s1_fwd_wr_r <= evt_take & s1_valid_r & (s1_evt_r.lane == i_evt.lane);
      load_pipe_valid_r <= {
        load_pipe_valid_r[IMG_RD_LATENCY-2:0], load_req_valid_r & i_img_rsp.gnt
      };

      // Settings back to the lane
      if (s1_valid_r) begin
        if (ctl_change) begin
          ctl_r.valid <= 1'b1;
          ctl_r.lane <= s1_evt_r.lane;
          ctl_r.excl_valid <= (s1_next.excl_state == EXCL_SET) | (s1_next.excl_state == EXCL_FUSED);
          ctl_r.excl_col <= s1_next.excl_col;
          ctl_r.unrep <= s1_next.excl_state == EXCL_UNREP;
        end
      end

      // Image response
      if (load_pipe_valid_r[IMG_RD_LATENCY-1]) begin
        if (load_state.excl_state == EXCL_FUSED) begin
          ctl_r.valid <= 1'b1;
          ctl_r.lane <= load_rsp_lane;
          ctl_r.excl_valid <= 1'b1;
          ctl_r.excl_col <= load_state.excl_col;
          ctl_r.unrep <= 1'b0;
        end
      end

      case (phase_r)
        RA_IDLE: ;

        RA_LOAD: begin
          if (load_req_valid_r) begin
            if (i_img_rsp.gnt) begin
              load_req_valid_r <= 1'b0;
            end
          end else if (load_todo_r != '0) begin
            load_req_valid_r <= 1'b1;
            load_req_lane_r <= load_lane;
            load_todo_r[load_lane] <= 1'b0;
          end else if (load_pipe_valid_r == '0) begin
            ready_r <= 1'b1;
            phase_r <= RA_RUN;
          end
        end

        RA_RUN: begin
          if (i_run_end) phase_r <= RA_DRAIN;
        end

        RA_DRAIN: begin
          if (final_start) phase_r <= RA_FINAL;
        end

        RA_FINAL: begin
          if (final_done) phase_r <= RA_IDLE;
        end

        default: phase_r <= RA_IDLE;
      endcase

      // A session dropped after a supply handshake error still runs its load,
      // run and end as usual, so the scheduler needs no other path, but its
      // final allocation writes nothing. A drop comes as a pulse or a level
      // from the cycle of i_run_start, and is ignored once the final
      // allocation has written the session's first result, because its
      // results are then written whole rather than in part.
      if (i_drop && (phase_r inside {RA_LOAD, RA_RUN, RA_DRAIN} ||
                     (phase_r == RA_FINAL && !o_commit))) begin
        drop_r <= 1'b1;
      end

      if (i_run_start) begin
        phase_r <= RA_LOAD;
        type_r <= i_type;
        second_r <= i_run_second;
        drop_r <= i_drop;
        ready_r <= 1'b0;
        active_r <= act_mask_r;
        single_r <= $onehot(act_mask_r);
        load_todo_r <= act_mask_r;
        load_req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_take) begin
      s1_evt_r <= i_evt;
    end
    if (s1_valid_r) begin
      wr_state_r <= s1_next;
    end
    load_pipe_lane_r <= {load_pipe_lane_r[IMG_RD_LATENCY-2:0], load_req_lane_r};
  end

  // Lane state and the first run's copy
  logic ram_re;
  logic [LANE_W-1:0] ram_raddr;

  assign ram_re = evt_take | final_rd_en;
  assign ram_raddr = final_rd_en ? final_rd_lane : i_evt.lane;
  assign ram_we = s1_valid_r | load_pipe_valid_r[IMG_RD_LATENCY-1];
  assign ram_waddr = s1_valid_r ? s1_evt_r.lane : load_rsp_lane;
  assign ram_wdata = s1_valid_r ? s1_next : load_state;

  cnm_ram_1r1w #(
      .DEPTH(NUM_LANES),
      .WIDTH(RA_STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  cnm_ram_1r1w #(
      .DEPTH(NUM_LANES),
      .WIDTH(RA_STATE_W)
  ) u_first_ram (
      .i_clk  (i_clk),
      .i_re   (final_rd_en),
      .i_raddr(final_rd_lane),
      .o_rdata(first_rdata),
      .i_we   (first_wr_en),
      .i_waddr(first_wr_lane),
      .i_wdata(first_wr_state)
  );

  // Image port: reads while loading, writes from the final allocation
  always_comb begin
    if (phase_r == RA_LOAD) begin
      o_img_req = '0;
      o_img_req.valid = load_req_valid_r;
      o_img_req.id = lane_array(type_r, act_window_r[load_req_lane_r], load_req_lane_r);
    end else begin
      o_img_req = final_img_req;
    end
  end

  assign o_ready = ready_r;
  assign o_ctl   = ctl_r;
  assign o_done  = final_done;

  // Assertions
`ifndef SYNTHESIS
  a_evt_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.valid |-> phase_r == RA_RUN);
  a_no_write_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_r |-> !o_res_wr.valid && !(o_img_req.valid && o_img_req.write));
  a_evt_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.valid |-> active_r[i_evt.lane]);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_img_rsp.rvalid && phase_r == RA_LOAD |-> load_pipe_valid_r[IMG_RD_LATENCY-1]);
  a_load_rsp_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_pipe_valid_r[IMG_RD_LATENCY-1] |-> i_img_rsp.rvalid);
  a_img_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_img_req.valid && !i_img_rsp.gnt |=> o_img_req.valid && $stable(
      o_img_req.id
  ));
  a_no_row_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> rows_distinct(
      ram_wdata
  ));
  a_act_lane_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_act.valid && !i_act.clear |-> !act_mask_r[act_lane]);
  a_act_id_rebuilt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_act.valid |-> lane_array(
      array_type(i_act.id), array_window(i_act.id), act_lane
  ) == i_act.id);
  a_act_between_sessions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_act.valid || i_act.clear |-> phase_r == RA_IDLE);
  a_single_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s1_valid_r && load_pipe_valid_r[IMG_RD_LATENCY-1]));

  // No two slots for one row, and no table cell on a slot's row (the
  // function reads only rows)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rows_distinct(input ra_state_t s);
    for (int a = 0; a < NUM_SPARE_ROWS; a++) begin
      for (int b = a + 1; b < NUM_SPARE_ROWS; b++) begin
        if (s.slot[a].valid && s.slot[b].valid && s.slot[a].row == s.slot[b].row) return 1'b0;
      end
      for (int c = 0; c < RA_CELLS; c++) begin
        if (s.slot[a].valid && s.cells[c].valid && s.slot[a].row == s.cells[c].row) return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
