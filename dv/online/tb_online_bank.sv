// Behavioural data port of one bank: 16 ways of 512 rows plus four spare
// rows, remap through spare entries, the one-cycle entry load and faults.
// The pair's spare array sits in the testbench package and takes the
// bank's requests flagged for the spare and those of the way its map names.
// A map load sets the map and, as every entry load, its spare entries.
module tb_online_bank
  import cnm_pkg::*;
  import tb_online_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_func_en,
    input  logic        i_func_mode,
    input  logic        i_not_nominal,
    input  dat_req_t    i_req,
    input  logic        i_spare,
    output logic        o_ready,
    output logic        o_test_mode,
    output dat_rdata_t  o_rdata,
    input  entry_load_t i_entry_load
);

  localparam int unsigned ROWS = DAT_ROWS + NUM_SPARE_ROWS;
  localparam int unsigned PAIR = BANK / 2;

  logic [DAT_BITS-1:0] mem[NUM_WAYS][ROWS];
  logic spare_valid[NUM_WAYS][NUM_SPARE_ROWS];
  logic [ROW_W-1:0] spare_row[NUM_WAYS][NUM_SPARE_ROWS];
  logic ready_q;
  logic func_mode_q;
  entry_load_t load_q;
  entry_load_t map_q;
  entry_load_t map_q2;

  assign o_ready = ready_q && i_func_en && i_rst_n && !i_not_nominal;
  assign o_test_mode = !func_mode_q;

  // Way SPARE_WAY stands for the pair's spare array
  function automatic int phys_row(int way, int row);
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (way == SPARE_WAY) begin
        if (spare_row_valid[PAIR][i] && spare_row_of[PAIR][i] == row) return DAT_ROWS + i;
      end else if (spare_valid[way][i] && spare_row[way][i] == row) begin
        return DAT_ROWS + i;
      end
    end
    return row;
  endfunction

  function automatic logic [DAT_BITS-1:0] cells(int way, int prow);
    return (way == SPARE_WAY) ? spare_mem[PAIR][prow] : mem[way][prow];
  endfunction

  function automatic void set_cells(int way, int prow, logic [DAT_BITS-1:0] word);
    if (way == SPARE_WAY) spare_mem[PAIR][prow] = word;
    else mem[way][prow] = word;
  endfunction

  function automatic bit fault_here(fault_t f, int way);
    if (way == SPARE_WAY) return f.bank == SPARE_BANK + int'(PAIR) && f.way == 0;
    return f.bank == BANK && f.way == way;
  endfunction

  // Write with the faults of this bank applied
  task automatic write_word(int way, int prow, logic [DAT_BITS-1:0] data);
    logic [DAT_BITS-1:0] old;
    logic [DAT_BITS-1:0] word;
    logic [DAT_BITS-1:0] victim;
    old  = cells(way, prow);
    word = data;
    foreach (faults[i]) begin
      if (!fault_here(faults[i], way)) continue;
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
        F_BRIDGE: begin
          if (faults[i].row == prow) word[faults[i].bit_idx] = data[faults[i].value];
        end
        default: ;
      endcase
    end
    set_cells(way, prow, word);
    foreach (faults[i]) begin
      if (!fault_here(faults[i], way) || faults[i].row2 != prow) continue;
      if (faults[i].kind == F_COUPLING && !old[0] && word[0]) begin
        victim = cells(way, faults[i].row);
        victim[faults[i].bit_idx] = ~victim[faults[i].bit_idx];
        set_cells(way, faults[i].row, victim);
      end
      if (faults[i].kind == F_ALIAS) begin
        set_cells(way, faults[i].row, word);
      end
    end
  endtask

  function automatic logic [DAT_BITS-1:0] read_word(int way, int prow);
    logic [DAT_BITS-1:0] word;
    string key;
    word = cells(way, prow);
    foreach (faults[i]) begin
      if (!fault_here(faults[i], way) || faults[i].row != prow) continue;
      if (faults[i].kind == F_STUCK) word[faults[i].bit_idx] = 1'(faults[i].value);
      if (faults[i].kind == F_TRANSIENT) begin
        key = row_key(faults[i].bank, way, prow);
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
    int way;
    if (!i_rst_n) begin
      ready_q <= 1'b0;
      func_mode_q <= 1'b0;
      load_q.valid <= 1'b0;
      map_q.valid <= 1'b0;
      map_q2.valid <= 1'b0;
    end else begin
      ready_q <= i_func_en;
      func_mode_q <= i_func_mode;
      load_q  <= i_entry_load;
      map_q   <= i_entry_load.map_load ? i_entry_load : '0;
      map_q2  <= map_q;
    end

    // The entry load lands one cycle after it was presented, as in the bank
    // port. A load for the spare array is taken by the bank it names.
    if (i_rst_n && load_q.valid && int'(load_q.bank) == BANK) begin
      if (load_q.to_spare) begin
        if (load_q.clear) spare_row_valid[PAIR][load_q.clear_spare] = 1'b0;
        if (!(load_q.clear && load_q.clear_spare == load_q.spare)) begin
          spare_row_valid[PAIR][load_q.spare] = 1'b1;
          spare_row_of[PAIR][load_q.spare] = load_q.row;
        end
      end else begin
        if (load_q.clear) spare_valid[load_q.way][load_q.clear_spare] = 1'b0;
        if (!(load_q.clear && load_q.clear_spare == load_q.spare)) begin
          spare_valid[load_q.way][load_q.spare] = 1'b1;
          spare_row[load_q.way][load_q.spare]   = load_q.row;
        end
      end
    end

    // A map load also loads the spare entry it names. Requests from the
    // second cycle after it use the new map, and both banks of the pair
    // keep the same copy.
    if (i_rst_n && map_q2.valid && int'(map_q2.bank) / 2 == PAIR) begin
      spare_map[PAIR] = map_q2.map;
    end

    o_rdata <= 'x;
    if (i_req.valid && o_ready) begin
      way = int'(i_req.way);
      if (i_spare || (spare_map[PAIR].valid && spare_map[PAIR].bank == 1'(BANK % 2) &&
                      spare_map[PAIR].way == i_req.way)) begin
        way = SPARE_WAY;
      end
      if (i_req.write) begin
        write_word(way, phys_row(way, int'(i_req.addr)), i_req.wdata);
      end else begin
        o_rdata <= read_word(way, phys_row(way, int'(i_req.addr)));
      end
    end
  end

endmodule
