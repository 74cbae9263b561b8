// Types of the link between fail capture and redundancy analysis
package cnm_ra_pkg;
  import cnm_pkg::*;

  // Placeholder until the fail capture and analysis units define the link
  typedef struct packed {
    logic valid;
    logic [LANE_W-1:0] lane;
    logic [PHYS_ADDR_W-1:0] row;
    fail_rpt_t rpt;
  } lane_evt_t;

  typedef struct packed {
    logic valid;
    logic [LANE_W-1:0] lane;
    logic excl_valid;
    logic [BIT_IDX_W-1:0] excl_col;
    logic unrep;
  } lane_ctl_t;

endpackage
