// The online testbench with bank 0 built from the real bank port
module tb_cnm_online_bank;
  tb_cnm_online #(.REAL_BANK(1'b1)) u_tb ();
endmodule
