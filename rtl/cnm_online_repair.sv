// Soft repair of one row of the array under online test. It reads the
// array's repair image entry, which keeps fuse programming off the image until
// our last write, then under the way lock picks a free spare, loads it into
// the collar in one cycle (clearing the row's old spare in the same cycle) and
// tests it through the remapped row. The image is written back with the new
// entry and any retired spares marked as fuse candidates. When every free
// spare fails, the collar is put back before that write. A replaced way is
// served by its pair's spare array, so its repair works on the spare's entry.
module cnm_online_repair
  import cnm_pkg::*;
  import cnm_online_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control from the engine
    input logic              i_active,
    input logic              i_start,
    input logic              i_locked,
    input logic              i_fuse_busy,
    input logic [BANK_W-1:0] i_bank,
    input logic [ WAY_W-1:0] i_way,
    input logic              i_to_spare,
    input logic [ ROW_W-1:0] i_row,

    // Pinned true word and the engine's operation path
    input  logic                   i_pin_valid,
    input  logic    [DAT_BITS-1:0] i_pin,
    input  logic                   i_done,
    input  logic    [DAT_BITS-1:0] i_rdata,
    output onl_op_t                o_op,
    output logic                   o_pin,
    output logic    [DAT_BITS-1:0] o_pin_data,

    // Outcome
    output logic o_lock_wanted,
    output logic o_lock_drop,
    output logic o_done,
    output logic o_ok,

    // Collar and repair image
    output entry_load_t o_entry_load,
    output img_req_t    o_img_req,
    input  img_rsp_t    i_img_rsp,
    output logic        o_irq_repair
);

  // The entry load is registered in the bank port and lands in the collar
  // one cycle later, so the spare test waits before its first write
  localparam int unsigned SETTLE_CYCLES = 3;

  typedef enum logic [3:0] {
    RP_IDLE     = 4'd0,
    RP_IMG_RD   = 4'd1,
    RP_IMG_WAIT = 4'd2,
    RP_LOCK     = 4'd3,
    RP_RESTORE  = 4'd4,
    RP_PICK     = 4'd5,
    RP_COPY     = 4'd6,
    RP_LOAD     = 4'd7,
    RP_SETTLE   = 4'd8,
    RP_TEST     = 4'd9,
    RP_IMG_WR   = 4'd10
  } repair_e;

  // Steps of one engine operation
  typedef enum logic [2:0] {
    OS_ISSUE   = 3'd0,
    OS_WAIT    = 3'd1,
    OS_READ    = 3'd2,
    OS_CAPTURE = 3'd3,
    OS_CHECK   = 3'd4
  } op_step_e;

  repair_e state_r;
  op_step_e step_r;
  img_entry_t img_r;
  logic [NUM_SPARE_ROWS-1:0] bad_r;
  logic old_valid_r;
  logic [SPARE_W-1:0] old_r;
  logic cur_valid_r;
  logic [SPARE_W-1:0] cur_r;
  logic [SPARE_W-1:0] new_r;
  logic give_up_r;
  logic abandoned_r;
  logic loaded_r;
  logic [1:0] settle_r;
  logic phase_r;
  logic done_r;
  logic ok_r;
  logic irq_r;
  entry_load_t load_r;
  img_req_t img_req_r;

  logic old_found;
  logic [SPARE_W-1:0] old_index;
  logic free_found;
  logic [SPARE_W-1:0] free_index;
  logic [DAT_BITS-1:0] test_word;
  logic [ARRAY_ID_W-1:0] id;

  assign id = i_to_spare ? ARRAY_ID_W'(SPARE_ID_BASE) + ARRAY_ID_W'(i_bank[BANK_W-1:1]) :
      {1'b0, i_bank, i_way};

  // Phase 0 writes and reads back the inverse of the true word, phase 1 the
  // true word itself
  assign test_word = i_pin ^ {DAT_BITS{!phase_r}};

  // Spare choice: the row's current spare and the lowest free one. A free
  // spare is neither valid nor retired, and has not failed its test here.
  always_comb begin
    old_found  = 1'b0;
    old_index  = '0;
    free_found = 1'b0;
    free_index = '0;
    for (int i = NUM_SPARE_ROWS - 1; i >= 0; i--) begin
      if (img_r.spare[i].valid && !img_r.retired[i] && img_r.spare[i].row == i_row) begin
        old_found = 1'b1;
        old_index = SPARE_W'(i);
      end
      if (!img_r.spare[i].valid && !img_r.retired[i] && !bad_r[i]) begin
        free_found = 1'b1;
        free_index = SPARE_W'(i);
      end
    end
  end

  // Image entry after the repair. Spares that failed their test, and the
  // row's old spare once replaced, are retired with a retire record pending.
  function automatic img_entry_t new_entry(
      input img_entry_t entry, input logic add, input logic [SPARE_W-1:0] index,
      input logic [ROW_W-1:0] row, input logic retire_old, input logic [SPARE_W-1:0] old,
      input logic [NUM_SPARE_ROWS-1:0] bad);
    img_entry_t result;
    result = entry;
    for (int i = 0; i < NUM_SPARE_ROWS; i++) begin
      if (bad[i] || (retire_old && old == SPARE_W'(i))) begin
        result.retired[i] = 1'b1;
        result.spare[i].cand = 1'b1;
      end
    end
    if (add) begin
      result.spare[index] = '{valid: 1'b1, row: row, fused: 1'b0, cand: 1'b1};
    end
    return result;
  endfunction

  // The engine leaves the repair only through a lock timeout (before any
  // load), an offline operation or a reset, and the last two reset us. After
  // a timeout we still owe the image its write, so the entry is written back
  // as it was read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RP_IDLE;
      step_r <= OS_ISSUE;
      bad_r <= '0;
      old_valid_r <= 1'b0;
      cur_valid_r <= 1'b0;
      give_up_r <= 1'b0;
      abandoned_r <= 1'b0;
      loaded_r <= 1'b0;
      settle_r <= '0;
      phase_r <= 1'b0;
      done_r <= 1'b0;
      ok_r <= 1'b0;
      irq_r <= 1'b0;
      load_r.valid <= 1'b0;
      img_req_r.valid <= 1'b0;
      o_op.valid <= 1'b0;
      o_pin <= 1'b0;
    end else begin
      done_r <= 1'b0;
      irq_r <= 1'b0;
      load_r.valid <= 1'b0;
      o_op.valid <= 1'b0;
      o_pin <= 1'b0;

      case (state_r)
        RP_IDLE: begin
          if (i_start) begin
            state_r <= RP_IMG_RD;
            img_req_r <= '{valid: 1'b1, write: 1'b0, id: id, wdata: '0};
            bad_r <= '0;
            cur_valid_r <= 1'b0;
            give_up_r <= 1'b0;
            abandoned_r <= 1'b0;
            loaded_r <= 1'b0;
            ok_r <= 1'b0;
          end
        end

        // The image port grants this read only while fuse programming is
        // idle, and from the grant on programming waits for our last write
        RP_IMG_RD: begin
          if (i_img_rsp.gnt) begin
            img_req_r.valid <= 1'b0;
            state_r <= RP_IMG_WAIT;
          end
        end

        RP_IMG_WAIT: begin
          if (i_img_rsp.rvalid) begin
            img_r   <= img_entry_t'(i_img_rsp.rdata);
            state_r <= RP_LOCK;
          end
        end

        RP_LOCK: begin
          if (!i_active) begin
            abandoned_r <= 1'b1;
            give_up_r <= 1'b1;
            state_r <= RP_IMG_WR;
          end else if (i_locked) begin
            state_r <= RP_PICK;
          end
        end

        RP_PICK: begin
          if (!cur_valid_r && !loaded_r) begin
            old_valid_r <= old_found;
            old_r <= old_index;
            cur_valid_r <= old_found;
            cur_r <= old_index;
          end
          if (!free_found) begin
            give_up_r <= 1'b1;
            state_r <= loaded_r ? RP_RESTORE : RP_IMG_WR;
          end else begin
            new_r   <= free_index;
            step_r  <= OS_ISSUE;
            state_r <= i_pin_valid ? RP_LOAD : RP_COPY;
          end
        end

        // Take the true word from the array before the remap moves
        RP_COPY: begin
          case (step_r)
            OS_ISSUE: begin
              o_op   <= engine_op(1'b0, i_row, '0);
              step_r <= OS_WAIT;
            end
            OS_WAIT: begin
              if (i_done) begin
                step_r <= OS_CAPTURE;
              end
            end
            OS_CAPTURE: step_r <= OS_CHECK;
            default: begin
              o_pin <= 1'b1;
              o_pin_data <= i_rdata;
              state_r <= RP_LOAD;
            end
          endcase
        end

        RP_LOAD: begin
          load_r <= '{
              valid: 1'b1,
              bank: i_bank,
              way: i_way,
              spare: new_r,
              row: i_row,
              clear: cur_valid_r,
              clear_spare: cur_r,
              to_spare: i_to_spare,
              map_load: 1'b0,
              map: '0
          };
          cur_valid_r <= 1'b1;
          cur_r <= new_r;
          loaded_r <= 1'b1;
          settle_r <= '0;
          phase_r <= 1'b0;
          step_r <= OS_ISSUE;
          state_r <= RP_SETTLE;
        end

        // Every free spare failed. A row that was on a spare gets it back,
        // and otherwise the last spare tried is cleared alone.
        RP_RESTORE: begin
          load_r <= '{
              valid: 1'b1,
              bank: i_bank,
              way: i_way,
              spare: old_valid_r ? old_r : cur_r,
              row: i_row,
              clear: 1'b1,
              clear_spare: cur_r,
              to_spare: i_to_spare,
              map_load: 1'b0,
              map: '0
          };
          state_r <= RP_IMG_WR;
        end

        RP_SETTLE: begin
          settle_r <= settle_r + 2'd1;
          if (settle_r == 2'(SETTLE_CYCLES - 1)) begin
            state_r <= RP_TEST;
          end
        end

        // Each phase writes its word and reads it back
        RP_TEST: begin
          case (step_r)
            OS_ISSUE: begin
              o_op   <= engine_op(1'b1, i_row, test_word);
              step_r <= OS_WAIT;
            end
            OS_WAIT: begin
              if (i_done) begin
                step_r <= OS_READ;
                o_op   <= engine_op(1'b0, i_row, '0);
              end
            end
            OS_READ: begin
              if (i_done) begin
                step_r <= OS_CAPTURE;
              end
            end
            OS_CAPTURE: step_r <= OS_CHECK;
            default: begin
              step_r <= OS_ISSUE;
              if (i_rdata != test_word) begin
                bad_r[new_r] <= 1'b1;
                state_r <= RP_PICK;
              end else if (!phase_r) begin
                phase_r <= 1'b1;
              end else begin
                state_r <= RP_IMG_WR;
              end
            end
          endcase
        end

        // Last image access: the repaired entry, the retired spares of a
        // repair that gave up, or the entry as read
        default: begin  // RP_IMG_WR
          if (img_req_r.valid && i_img_rsp.gnt) begin
            img_req_r.valid <= 1'b0;
            ok_r <= !give_up_r;
            irq_r <= !give_up_r;
            done_r <= !abandoned_r;
            state_r <= RP_IDLE;
          end else begin
            img_req_r <= '{
                valid: 1'b1,
                write: 1'b1,
                id: id,
                wdata: new_entry(
                    img_r, !give_up_r, new_r, i_row, old_valid_r && !give_up_r, old_r, bad_r
                )
            };
          end
        end
      endcase
    end
  end

  assign o_lock_wanted = (state_r == RP_LOCK);

  // Fuse programming can hold the image read for as long as the eFuse stays
  // busy, so a lock kept from the retries is given back while we wait and
  // taken again once the read is granted
  assign o_lock_drop = (state_r == RP_IMG_RD) && i_fuse_busy && i_locked;
  assign o_done = done_r;
  assign o_ok = ok_r;
  assign o_entry_load = load_r;
  assign o_img_req = img_req_r;
  assign o_irq_repair = irq_r;

  // Assertions
  a_load_under_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_entry_load.valid |-> i_locked)
  else $error("online repair: entry load without the way lock");

  a_clear_only_on_give_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_entry_load.valid && o_entry_load.clear && o_entry_load.clear_spare == o_entry_load.spare
    |-> give_up_r && !old_valid_r)
  else $error("online repair: clear-only entry load outside a give-up");

  a_read_while_fuse_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_img_req.valid && !o_img_req.write && i_img_rsp.gnt |-> !i_fuse_busy)
  else $error("online repair: image read granted during fuse programming");

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == RP_IDLE)
  else $error("online repair: start while a repair is still open");

  a_img_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    o_img_req.valid && !i_img_rsp.gnt |=> o_img_req.valid && $stable(
      o_img_req
  ))
  else $error("online repair: image request changed before its grant");

  a_img_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
    state_r == RP_IMG_WAIT |-> ##[0:IMG_RD_LATENCY] i_img_rsp.rvalid)
  else $error("online repair: image read did not return");

  a_no_lock_while_fuse_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == RP_IMG_RD && i_fuse_busy |=> !i_locked || state_r != RP_IMG_RD)
  else $error("online repair: way lock held while fuse programming holds the image");

  a_irq_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_repair |=> !o_irq_repair)
  else $error("online repair: repair interrupt longer than one cycle");

endmodule
