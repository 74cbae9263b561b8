// The online testbench with bank 0 built from the real bank port
module tb_cnm_online_bank;
  tb_cnm_online #(.REAL_BANK(1'b1)) u_tb ();
endmodule

// Copies the data collars' spare entries out of the bank port
module tb_spare_probe
  import cnm_pkg::*;
(
    input spare_entry_t [NUM_WAYS-1:0][NUM_SPARE_ROWS-1:0] i_spare
);
  always @(i_spare) tb_online_pkg::real_spare = i_spare;
endmodule

bind cnm_bank_port tb_spare_probe u_spare_probe (.i_spare(dat_spare));
