// Cover points of the offline commands that stop a migration, by step
module cnm_cover_migrate_stop
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_log_valid,
    input log_kind_e i_log_kind,
    input logic [cnm_pkg::ROW_W-1:0] i_log_addr,
    input logic [1:0] i_flow
);

  // Flows of the scheduler: 1 RUN, 2 RELOAD, 3 logic BIST
  c_mig_run_stop_0 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 0 && i_flow == 2'd1);

  c_mig_reload_stop_0 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 0 && i_flow == 2'd2);

  c_mig_lbist_stop_0 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 0 && i_flow == 2'd3);

  c_mig_run_stop_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 1 && i_flow == 2'd1);

  c_mig_reload_stop_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 1 && i_flow == 2'd2);

  c_mig_lbist_stop_1 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 1 && i_flow == 2'd3);

  c_mig_run_stop_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 2 && i_flow == 2'd1);

  c_mig_reload_stop_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 2 && i_flow == 2'd2);

  c_mig_lbist_stop_2 :
  cover property (@(posedge i_clk) i_rst_n && i_log_valid && i_log_kind == LOG_MIGRATE_STOPPED &&
                  i_log_addr == 2 && i_flow == 2'd3);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_mbist_field cnm_cover_migrate_stop u_cover_migrate_stop (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_log_valid(u_core.g_field.u_online.log_valid_r),
    .i_log_kind (u_core.g_field.u_online.log_r.kind),
    .i_log_addr (u_core.g_field.u_online.log_r.addr),
    .i_flow     (u_core.u_sched.flow_q)
);

`default_nettype wire
