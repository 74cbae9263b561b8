// Cover points of the online engine's migrations, taken from its log entries
module cnm_cover_migrate
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_log_valid,
    input log_kind_e i_log_kind,
    input logic [cnm_pkg::ROW_W-1:0] i_log_addr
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

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_online cnm_cover_migrate u_cover_migrate (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_log_valid(log_valid_r),
    .i_log_kind (log_r.kind),
    .i_log_addr (log_r.addr)
);

`default_nettype wire
