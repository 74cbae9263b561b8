// The recorder unit test at the small size used for proofs
module tb_cnm_recorder_small;

  tb_cnm_recorder #(
      .BANKS      (2),
      .FIFO_SLOTS (4),
      .RAM_RECORDS(16)
  ) u_tb ();

endmodule
