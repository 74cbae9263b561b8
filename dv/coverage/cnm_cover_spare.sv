// Cover points of the shared spare arrays' fuse records, seen at the eFuse
module cnm_cover_spare
  import cnm_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input efuse_req_t i_req,
    input logic [31:0] i_word  // the addressed slot as it stands
);

  c_map_record_read :
  cover property (@(posedge i_clk) i_rst_n && i_req.req && !i_req.prog && i_word[31] &&
                  i_word[30:29] == FREC_MAP && !i_word[18]);

  c_bad_mark_read :
  cover property (@(posedge i_clk) i_rst_n && i_req.req && !i_req.prog && i_word[31] &&
                  i_word[30:29] == FREC_MAP && i_word[18]);

  // The seal goes last, so the other bits already show the record's kind
  c_map_record_sealed :
  cover property (@(posedge i_clk) i_rst_n && i_req.req && i_req.prog && i_req.bit_sel == 5'd31 &&
                  i_word[30:29] == FREC_MAP && i_word[30:8] != '0);

endmodule

// An unknown name in a connection is an error, not a new net
`default_nettype none

bind cnm_efuse_model cnm_cover_spare u_cover_spare (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_req),
    .i_word (array[i_req.addr])
);

`default_nettype wire
