// Element tables of the built-in March algorithms, in the notation and with the
// lengths of "Built-In Self-Test (BIST) overview", section 5
module cnm_march_rom
  import cnm_pkg::*;
(
  input  march_alg_e                   i_alg,
  output march_elem_t [MAX_ELEMS-1:0]  o_elems,
  output logic        [4:0]            o_num_elems
);

  function automatic march_elem_t elem(input march_dir_e dir, input logic [2:0] num_ops,
                                       input march_op_e op0, input march_op_e op1,
                                       input march_op_e op2, input march_op_e op3,
                                       input march_op_e op4, input march_op_e op5);
    march_elem_t e;
    e = '0;
    e.dir = dir;
    e.num_ops = num_ops;
    e.ops[0] = op0;
    e.ops[1] = op1;
    e.ops[2] = op2;
    e.ops[3] = op3;
    e.ops[4] = op4;
    e.ops[5] = op5;
    return e;
  endfunction

  // Common elements
  localparam march_elem_t E_W0 = elem(DIR_EITHER, 3'd1, OP_W0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_R0 = elem(DIR_EITHER, 3'd1, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_UP_W0 = elem(DIR_UP, 3'd1, OP_W0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_UP_R1 = elem(DIR_UP, 3'd1, OP_R1, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0);
  // Low-voltage pause: the pause bit and bit 6, the low bit of op 0
  localparam march_elem_t E_LV = march_elem_t'((32'd1 << ELEM_LV_BIT) | 32'h20);
  localparam march_elem_t E_UP_R0W1 = elem(DIR_UP, 3'd2, OP_R0, OP_W1, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_UP_R1W0 = elem(DIR_UP, 3'd2, OP_R1, OP_W0, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_DN_R0W1 = elem(DIR_DOWN, 3'd2, OP_R0, OP_W1, OP_R0, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_DN_R1W0 = elem(DIR_DOWN, 3'd2, OP_R1, OP_W0, OP_R0, OP_R0, OP_R0, OP_R0);

  // March B
  localparam march_elem_t E_B1 = elem(DIR_UP, 3'd6, OP_R0, OP_W1, OP_R1, OP_W0, OP_R0, OP_W1);
  localparam march_elem_t E_B2 = elem(DIR_UP, 3'd3, OP_R1, OP_W0, OP_W1, OP_R0, OP_R0, OP_R0);
  localparam march_elem_t E_B3 = elem(DIR_DOWN, 3'd4, OP_R1, OP_W0, OP_W1, OP_W0, OP_R0, OP_R0);
  localparam march_elem_t E_B4 = elem(DIR_DOWN, 3'd3, OP_R0, OP_W1, OP_W0, OP_R0, OP_R0, OP_R0);

  always_comb begin
    o_elems = '0;
    o_num_elems = 5'd1;
    o_elems[0] = E_W0;

    case (i_alg)
      // MATS+, 5n
      ALG_MATS_PLUS: begin
        o_num_elems = 5'd3;
        o_elems[1] = E_UP_R0W1;
        o_elems[2] = E_DN_R1W0;
      end

      // March X, 6n
      ALG_MARCH_X: begin
        o_num_elems = 5'd4;
        o_elems[1] = E_UP_R0W1;
        o_elems[2] = E_DN_R1W0;
        o_elems[3] = E_R0;
      end

      // March C-, 10n
      ALG_MARCH_CM: begin
        o_num_elems = 5'd6;
        o_elems[1] = E_UP_R0W1;
        o_elems[2] = E_UP_R1W0;
        o_elems[3] = E_DN_R0W1;
        o_elems[4] = E_DN_R1W0;
        o_elems[5] = E_R0;
      end

      // March B, 17n
      ALG_MARCH_B: begin
        o_num_elems = 5'd5;
        o_elems[1] = E_B1;
        o_elems[2] = E_B2;
        o_elems[3] = E_B3;
        o_elems[4] = E_B4;
      end

      // Retention, 4n and two low-voltage pauses
      ALG_RETENTION: begin
        o_num_elems = 5'd5;
        o_elems[0] = E_UP_W0;
        o_elems[1] = E_LV;
        o_elems[2] = E_UP_R0W1;
        o_elems[3] = E_LV;
        o_elems[4] = E_UP_R1;
      end

      // Initialization sweep (ALG_INIT) and unknown codes, 1n
      default: begin
        o_num_elems = 5'd1;
      end
    endcase
  end

endmodule
