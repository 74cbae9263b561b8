// Binds of the test plan's cover points into the units where they show

bind cnm_online cnm_cover_online u_cover_online (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_test_hit    (hit_q && state_r == ONL_TEST),
    .i_alg         (alg_r),
    .i_elem        (elem_r),
    .i_past_half   (addr_r > (LAST_WORD >> 1)),
    .i_lock_timeout(log_valid_r && log_r.kind == LOG_LOCK_TIMEOUT)
);

// A functional read of the word whose engine write is waiting
bind cnm_online_port cnm_cover_online_port u_cover_online_port (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_snoop_rmw(active_r && !restoring_r && eng_pending && i_cmd.op_write &&
                 i_cmd.op_addr == ptr_r && func_go && !i_dat_req.write && func_target &&
                 i_dat_req.addr == ptr_r)
);

bind cnm_ra cnm_cover_ra u_cover_ra (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_spare_row_fault(i_evt.valid && !i_evt.col_mr &&
                       i_evt.row >= ((i_type == ARR_DAT) ? cnm_pkg::DAT_ROWS : cnm_pkg::TAG_ROWS)),
    .i_unrepairable   (o_unrep)
);

bind cnm_fuse_ctrl cnm_cover_fuse_ctrl u_cover_fuse_ctrl (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_programming(state_r inside {ST_PROG_CRC, ST_PROG_SLOT, ST_PROG_BIT,
                                   ST_VERIFY, ST_SEAL, ST_SEAL_VERIFY})
);

bind cnm_recorder cnm_cover_recorder u_cover_recorder (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wrap_write(write && wr_ptr_r == PTR_LAST),
    .i_freeze    (freeze_now),
    .i_trigger   (trig_now),
    .i_loss_head (can_write && head.loss)
);

bind cnm_sched cnm_cover_sched u_cover_sched (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_session_start(o_march_start),
    .i_budget       (6'(budget_q))
);
