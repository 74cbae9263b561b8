// Bank port testbench with the field build's entry load
module tb_bank_port_load;

  tb_bank_port #(.ENTRY_LOAD(1'b1)) u_tb ();

endmodule
