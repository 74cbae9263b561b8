// Behavioural data port of one bank: 16 ways of 512 rows plus four spare
// rows, remap through spare entries, the one-cycle entry load and faults
module tb_online_bank
  import cnm_pkg::*;
  import tb_online_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_func_en,
    input  dat_req_t    i_req,
    output logic        o_ready,
    output dat_rdata_t  o_rdata,
    input  entry_load_t i_entry_load
);

  localparam int unsigned ROWS = DAT_ROWS + NUM_SPARE_ROWS;

  logic [DAT_BITS-1:0] mem[NUM_WAYS][ROWS];
  logic spare_valid[NUM_WAYS][NUM_SPARE_ROWS];
  logic [ROW_W-1:0] spare_row[NUM_WAYS][NUM_SPARE_ROWS];
  logic ready_q;
  entry_load_t load_q;

  assign o_ready = ready_q && i_func_en && i_rst_n;

  function automatic int phys_row(int way, int row);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (spare_valid[way][i] && spare_row[way][i] == row) return DAT_ROWS + i;
    end
    return row;
  endfunction

  // Write with the faults of this bank applied
  task automatic write_word(int way, int prow, logic [DAT_BITS-1:0] data);
    logic [DAT_BITS-1:0] old;
    logic [DAT_BITS-1:0] word;
    old  = mem[way][prow];
    word = data;
    foreach (faults[i]) begin
      if (faults[i].bank != BANK || faults[i].way != way) continue;
      case (faults[i].kind)
        F_STUCK: begin
          if (faults[i].row == prow) word[faults[i].bit_idx] = 1'(faults[i].value);
        end
        F_TRANSITION: begin
          if (faults[i].row == prow && old[faults[i].bit_idx] != 1'(faults[i].value) &&
              word[faults[i].bit_idx] == 1'(faults[i].value)) begin
            word[faults[i].bit_idx] = old[faults[i].bit_idx];
          end
        end
        default: ;
      endcase
    end
    mem[way][prow] = word;
    foreach (faults[i]) begin
      if (faults[i].bank != BANK || faults[i].way != way || faults[i].row2 != prow) continue;
      if (faults[i].kind == F_COUPLING && !old[0] && word[0]) begin
        mem[way][faults[i].row][faults[i].bit_idx] = ~mem[way][faults[i].row][faults[i].bit_idx];
      end
      if (faults[i].kind == F_ALIAS) begin
        mem[way][faults[i].row] = word;
      end
    end
  endtask

  function automatic logic [DAT_BITS-1:0] read_word(int way, int prow);
    logic [DAT_BITS-1:0] word;
    string key;
    word = mem[way][prow];
    foreach (faults[i]) begin
      if (faults[i].bank != BANK || faults[i].way != way || faults[i].row != prow) continue;
      if (faults[i].kind == F_STUCK) word[faults[i].bit_idx] = 1'(faults[i].value);
      if (faults[i].kind == F_TRANSIENT) begin
        key = row_key(BANK, way, prow);
        if (!reads.exists(key)) reads[key] = 0;
        reads[key]++;
        if (reads[key] == faults[i].count) word[faults[i].bit_idx] = ~word[faults[i].bit_idx];
      end
    end
    return word;
  endfunction

  // Backdoor for the testbench
  function automatic void set_spare(int way, int index, logic valid, int row);
    spare_valid[way][index] = valid;
    spare_row[way][index]   = ROW_W'(row);
  endfunction

  initial begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
        spare_valid[w][i] = 1'b0;
        spare_row[w][i]   = '0;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_q <= 1'b0;
      load_q.valid <= 1'b0;
    end else begin
      ready_q <= i_func_en;
      load_q  <= i_entry_load;
    end

    // The entry load lands one cycle after it was presented, as in the bank port
    if (i_rst_n && load_q.valid && int'(load_q.bank) == BANK) begin
      if (load_q.clear) spare_valid[load_q.way][load_q.clear_spare] = 1'b0;
      if (!(load_q.clear && load_q.clear_spare == load_q.spare)) begin
        spare_valid[load_q.way][load_q.spare] = 1'b1;
        spare_row[load_q.way][load_q.spare]   = load_q.row;
      end
    end

    o_rdata <= 'x;
    if (i_req.valid && o_ready) begin
      if (i_req.write) begin
        write_word(int'(i_req.way), phys_row(int'(i_req.way), int'(i_req.addr)), i_req.wdata);
      end else begin
        o_rdata <= read_word(int'(i_req.way), phys_row(int'(i_req.way), int'(i_req.addr)));
      end
    end
  end

endmodule
