// Logic BIST unit test with the power-on defaults as reset values
module tb_cnm_lbist_defaults;
  import cnm_pkg::*;

  localparam lbist_cfg_t DEFAULT_CFG = '{
      ctrl: 32'h0010_040D,
      shift: 11'd1024,
      patterns: 16'd256,
      seed: 32'h0000_0001,
      mask: 32'h0000_0000,
      expect_sig: 32'h0000_0000
  };

  tb_cnm_lbist #(.RESET_CFG(DEFAULT_CFG)) u_tb ();

endmodule
