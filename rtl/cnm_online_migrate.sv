// Image and map side of a field migration. It reads the spare's map word,
// which keeps fuse programming off the image until the word is written back,
// and judges whether the spare is free. It issues the two map loads of the
// migration, the spare test's map with valid clear and the switch, and ends
// with one write of the map word: as read, marked bad, or mapped.
module cnm_online_migrate
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control from the engine
    input logic              i_start,
    input logic              i_test_load,
    input logic              i_switch,
    input logic              i_close,
    input logic              i_bad,
    input logic [BANK_W-1:0] i_bank,
    input logic [ WAY_W-1:0] i_way,

    // Spares tested since power-on with a usable result, and the spare
    // entries of the pair's spare collar
    input logic         [NUM_SPARE_ARRAYS-1:0] i_spare_usable,
    input spare_entry_t [  NUM_SPARE_ROWS-1:0] i_spare_entries,

    // Map word read, and the refusal it gives (0 none, else the address of
    // MIGRATE_REFUSED)
    output logic             o_ready,
    output logic [ROW_W-1:0] o_refuse,
    output logic             o_holds,
    output logic             o_done,

    // Collar and repair image
    output entry_load_t o_entry_load,
    output img_req_t    o_img_req,
    input  img_rsp_t    i_img_rsp,
    output logic        o_irq_repair
);

  typedef enum logic [2:0] {
    MG_IDLE  = 3'd0,
    MG_READ  = 3'd1,
    MG_WAIT  = 3'd2,
    MG_HELD  = 3'd3,
    MG_WRITE = 3'd4
  } mig_e;

  typedef enum logic [1:0] {
    WB_AS_READ = 2'd0,
    WB_BAD     = 2'd1,
    WB_MAPPED  = 2'd2
  } write_back_e;

  mig_e state_r;
  write_back_e wb_r;
  logic close_r;
  logic load_r;
  logic switch_r;
  logic done_r;
  logic irq_r;
  img_map_t word;
  spare_map_t map_r;
  logic fused_r;
  logic cand_r;
  logic bad_r;

  logic [PAIR_W-1:0] pair;
  img_map_t wdata;

  assign pair = i_bank[BANK_W-1:1];
  assign word = img_map_t'(i_img_rsp.rdata);

  // verilator lint_off UNUSEDSIGNAL
  // The reserved bits of the map word read as 0 and are written as 0
  logic unused_reserved;
  assign unused_reserved = ^word.reserved;
  // verilator lint_on UNUSEDSIGNAL

  // Map word written at the end
  always_comb begin
    wdata = '0;
    wdata.map = map_r;
    wdata.fused = fused_r;
    wdata.cand = cand_r;
    wdata.bad = bad_r;
    case (wb_r)
      WB_BAD: begin
        wdata.bad  = 1'b1;
        wdata.cand = 1'b1;
      end
      WB_MAPPED: begin
        wdata.map   = '{valid: 1'b1, bank: i_bank[0], way: i_way};
        wdata.fused = 1'b0;
        wdata.cand  = 1'b1;
      end
      default: ;
    endcase
  end

  // The request follows the state, so it stays presented until its grant.
  // A close before the read is granted withdraws it, and there is nothing to
  // write back then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MG_IDLE;
      wb_r <= WB_AS_READ;
      close_r <= 1'b0;
      load_r <= 1'b0;
      switch_r <= 1'b0;
      done_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      irq_r  <= 1'b0;
      load_r <= i_test_load || i_switch;
      if (i_test_load || i_switch) begin
        switch_r <= i_switch;
      end
      if (i_close || i_switch) begin
        close_r <= 1'b1;
        wb_r <= i_switch ? WB_MAPPED : i_bad ? WB_BAD : WB_AS_READ;
      end

      case (state_r)
        MG_IDLE: begin
          if (i_start) begin
            state_r <= MG_READ;
            close_r <= 1'b0;
          end
        end
        MG_READ: begin
          if (i_img_rsp.gnt) begin
            state_r <= MG_WAIT;
          end else if (close_r) begin
            state_r <= MG_IDLE;
            done_r  <= 1'b1;
          end
        end
        MG_WAIT: begin
          if (i_img_rsp.rvalid) begin
            map_r   <= word.map;
            fused_r <= word.fused;
            cand_r  <= word.cand;
            bad_r   <= word.bad;
            state_r <= MG_HELD;
          end
        end
        MG_HELD: begin
          if (close_r) begin
            state_r <= MG_WRITE;
          end
        end
        default: begin  // MG_WRITE
          if (i_img_rsp.gnt) begin
            state_r <= MG_IDLE;
            done_r  <= 1'b1;
            irq_r   <= (wb_r == WB_MAPPED);
          end
        end
      endcase
    end
  end

  // Refusal: the map is valid, the spare is bad, or it is not usable
  always_comb begin
    o_refuse = '0;
    if (map_r.valid) begin
      o_refuse = REFUSED_MAPPED;
    end else if (bad_r) begin
      o_refuse = REFUSED_BAD;
    end else if (!i_spare_usable[pair]) begin
      o_refuse = REFUSED_NOT_FREE;
    end
  end

  assign o_ready = (state_r == MG_HELD) && !close_r;
  assign o_holds = (state_r != MG_IDLE);
  assign o_done = done_r;
  assign o_irq_repair = irq_r;

  always_comb begin
    o_img_req = '0;
    o_img_req.valid = (state_r == MG_READ) || (state_r == MG_WRITE);
    o_img_req.write = (state_r == MG_WRITE);
    o_img_req.id = ARRAY_ID_W'(IMG_MAP_BASE) + ARRAY_ID_W'(pair);
    o_img_req.wdata = IMG_W'(wdata);
  end

  // A map load also carries a spare entry load of the spare collar, and it
  // must change no remap. It clears the lowest entry the remap does not use,
  // or with all four in use sets entry 0 to the row it already holds.
  logic free_found;
  logic [SPARE_W-1:0] free_index;

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int i = NUM_SPARE_ROWS - 1; i >= 0; i--) begin
      if (!i_spare_entries[i].valid || i_spare_entries[i].retired) begin
        free_found = 1'b1;
        free_index = SPARE_W'(i);
      end
    end
  end

  always_comb begin
    o_entry_load = '0;
    o_entry_load.valid = load_r;
    o_entry_load.bank = i_bank;
    o_entry_load.way = i_way;
    o_entry_load.spare = free_index;
    o_entry_load.row = free_found ? '0 : i_spare_entries[0].row;
    o_entry_load.clear = free_found;
    o_entry_load.clear_spare = free_index;
    o_entry_load.to_spare = 1'b1;
    o_entry_load.map_load = 1'b1;
    o_entry_load.map = '{valid: switch_r, bank: i_bank[0], way: i_way};
  end

  // Assertions
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == MG_IDLE)
  else $error("online migration: start while a migration holds the image");

  a_loads_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_test_load || i_switch |-> state_r == MG_HELD && !close_r)
  else $error("online migration: map load without the map word held");

  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_img_req.valid && o_img_req.write |-> $past(
      state_r
  ) inside {MG_HELD, MG_WRITE})
  else $error("online migration: map word written without having been read");

  a_image_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {MG_WAIT, MG_HELD} |-> !(o_img_req.valid && !o_img_req.write))
  else $error("online migration: a second map read while the image is held");

  a_map_load_keeps_remap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_entry_load.valid |-> o_entry_load.clear ? o_entry_load.clear_spare == o_entry_load.spare &&
        (!i_spare_entries[o_entry_load.spare].valid || i_spare_entries[o_entry_load.spare].retired) :
        o_entry_load.spare == '0 && i_spare_entries[0].valid && !i_spare_entries[0].retired)
  else $error("online migration: map load that would change the spare's remap");

  a_irq_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_repair |=> !o_irq_repair)
  else $error("online migration: repair interrupt longer than one cycle");

endmodule
