// Cover points of the online engine's migrations, taken from its log entries
module cnm_cover_migrate
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_log_valid,
    input log_kind_e i_log_kind,
    input logic [cnm_pkg::ROW_W-1:0] i_log_addr,
    input logic i_migrating,
    input logic [1:0] i_step,
    input logic i_reload
);

  c_mig_migrated :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATED);

  c_mig_refused_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_REFUSED &&
                  i_log_addr == 1);

  c_mig_refused_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_REFUSED &&
                  i_log_addr == 2);

  c_mig_refused_3 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_REFUSED &&
                  i_log_addr == 3);

  c_mig_spare_bad_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_SPARE_BAD &&
                  i_log_addr == 1);

  c_mig_spare_bad_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_SPARE_BAD &&
                  i_log_addr == 2);

  c_mig_stopped_0 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 0);

  c_mig_stopped_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 1);

  c_mig_stopped_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 2);

  // Step changes: the spare test and the copy passed
  c_mig_spare_pass :
  cover property (@(posedge i_clk) i_rst_n && i_migrating && i_step == 2'd1 ##1 i_step == 2'd2);

  c_mig_copy_pass :
  cover property (@(posedge i_clk) i_rst_n && i_migrating && i_step == 2'd2 ##1 i_step == 2'd3);

  c_mig_lock_timeout :
  cover property (@(posedge i_clk) i_rst_n && i_migrating && i_log_valid &&
                  i_log_kind == LOG_LOCK_TIMEOUT);

  // The engine sees a RELOAD and a logic BIST session alike (i_reload set)
  c_mig_stop_run_0 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 0 && !i_reload);

  c_mig_stop_reload_0 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 0 && i_reload);

  c_mig_stop_run_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 1 && !i_reload);

  c_mig_stop_reload_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 1 && i_reload);

  c_mig_stop_run_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 2 && !i_reload);

  c_mig_stop_reload_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 2 && i_reload);

  // A synchronous reset still sees the step it ends
  c_mig_reset_0 :
  cover property (@(posedge i_clk) !i_rst_n && i_migrating && i_step == 2'd0);

  c_mig_reset_1 :
  cover property (@(posedge i_clk) !i_rst_n && i_migrating && i_step == 2'd1);

  c_mig_reset_2 :
  cover property (@(posedge i_clk) !i_rst_n && i_migrating && i_step == 2'd2);

  c_mig_reset_3 :
  cover property (@(posedge i_clk) !i_rst_n && i_migrating && i_step == 2'd3);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_online cnm_cover_migrate u_cover_migrate (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_log_valid(log_valid_r),
    .i_log_kind (log_r.kind),
    .i_log_addr (log_r.addr),
    .i_migrating(migrating_r),
    .i_step     (mig_step_r),
    .i_reload   (i_reload)
);

`default_nettype wire
