// Bank pair and spare testbench with the field build's entry and map loads
module tb_spare_pair_load;

  tb_spare_pair #(.ENTRY_LOAD(1'b1)) u_tb ();

endmodule
