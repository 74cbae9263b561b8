`timescale 1ns / 1ps
// Power controller of the array supply: screen and hold handshakes
package cnm_pm_bfm_pkg;

  typedef enum int {
    PM_KEEP,
    PM_NO_ACK,
    PM_LATE,
    PM_WITHDRAW,
    PM_STUCK_HIGH,
    PM_SPURIOUS
  } pm_mode_e;

  typedef enum int {
    HS_SCREEN,
    HS_HOLD,
    HS_SPURIOUS
  } pm_kind_e;

  // One handshake. Cycles are those of the harness counter, 0 when the
  // event did not happen. req_* are o_ret_req for a screen and the model's
  // own i_pm_hold_req for a hold.
  typedef struct {
    pm_kind_e kind;
    int unsigned level;
    longint unsigned req_rise;
    longint unsigned ack_rise;
    longint unsigned req_fall;
    longint unsigned ack_fall;
    longint unsigned hold_ack_rise;
    longint unsigned hold_ack_fall;
    longint unsigned low_cycles;  // cycles at SUPPLY_LOW
    bit withdrawn;  // the request fell before the acknowledge rose
    bit reset_seen;  // rst_n was low while the handshake was open
  } pm_rec_t;

endpackage

module cnm_pm_bfm
  import cnm_pkg::*;
  import cnm_pm_bfm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_ret_req,
    input  logic [RET_LEVEL_W-1:0] i_ret_level,
    output logic                   o_ret_ack,
    output logic                   o_pm_hold_req,
    input  logic                   i_pm_hold_ack
);

  typedef enum int {
    ST_IDLE,
    ST_RISE_WAIT,
    ST_DOWN,
    ST_LOW,
    ST_STUCK,
    ST_UP,
    ST_FALL_WAIT,
    ST_TAKEN_BACK,
    ST_SPURIOUS_WAIT,
    ST_SPURIOUS_HIGH
  } pm_state_e;

  // Settings
  int unsigned ack_rise_delay = 8;
  int unsigned ramp_cycles = 1000;
  int unsigned ack_fall_delay = 4;
  pm_mode_e mode = PM_KEEP;
  int unsigned late_delay = 200;
  int unsigned withdraw_after = 20;
  int unsigned spurious_after = 20;  // PM_SPURIOUS: cycles after the acknowledge fell
  int unsigned spurious_cycles = 8;
  longint unsigned wait_limit = 200_000;  // longest wait of a hold task

  // Records and counts
  pm_rec_t history[$];
  pm_rec_t open_rec;
  bit rec_open = 1'b0;
  int unsigned breaks = 0;  // contract breaks of the subsystem
  int unsigned tb_errors = 0;  // settings or task calls that cannot be kept
  int unsigned level_now = 0;
  cnm_fault_pkg::supply_e supply = cnm_fault_pkg::SUPPLY_NOMINAL;

  pm_state_e state = ST_IDLE;
  longint unsigned cycle = 0;
  int unsigned count = 0;
  int unsigned target = 0;
  bit owner_hold = 1'b0;
  bit hold_lower = 1'b0;
  int unsigned hold_level = 0;
  int unsigned spurious_pending = 0;
  bit req_q = 1'b0;
  bit hold_ack_q = 1'b0;
  int unsigned screen_level = 0;

  // Pins in the last cycles, [0] the present one. The subsystem decides in
  // cycle c - 1 on its synchronized inputs, which are the pins of c - 3.
  logic [3:0] ack_history = '0;
  logic [3:0] hold_history = '0;

  initial begin
    o_ret_ack = 1'b0;
    o_pm_hold_req = 1'b0;
  end

  function automatic void contract_break(input string what);
    breaks++;
    $display("ERROR %t cnm_pm_bfm: %s", $time, what);
  endfunction

  function automatic void tb_error(input string what);
    tb_errors++;
    $display("ERROR %t cnm_pm_bfm: %s", $time, what);
  endfunction

  function automatic void move_supply(input cnm_fault_pkg::supply_e next, input int unsigned level);
    supply = next;
    level_now = level;
    cnm_fault_pkg::supply_change(next, level);
  endfunction

  function automatic void open_record(input pm_kind_e kind, input int unsigned level);
    open_rec = '{kind: kind, level: level, req_rise: cycle, default: 0};
    rec_open = 1'b1;
  endfunction

  function automatic void close_record();
    if (!rec_open) return;
    history.push_back(open_rec);
    rec_open = 1'b0;
  endfunction

  function automatic void clear_history();
    history.delete();
  endfunction

  // The pin rises or falls in the cycle after the call
  function automatic void set_ack(input bit value);
    o_ret_ack <= value;
    if (!rec_open) return;
    if (value && open_rec.ack_rise == 0) open_rec.ack_rise = cycle + 1;
    if (!value) open_rec.ack_fall = cycle + 1;
  endfunction

  // Cycles from the request to the pin in KEEP mode, kept so that the
  // synchronized acknowledge is high within RET_ACK_MAX
  function automatic int unsigned rise_delay();
    int unsigned delay;
    case (mode)
      PM_LATE: delay = late_delay;
      default: delay = ack_rise_delay;
    endcase
    if (mode != PM_LATE && delay + 2 > RET_ACK_MAX) begin
      tb_error($sformatf("ack_rise_delay %0d breaks RET_ACK_MAX, %0d used", delay,
                         RET_ACK_MAX - 2));
      delay = RET_ACK_MAX - 2;
    end
    return (delay == 0) ? 1 : delay;
  endfunction

  // Whether the side that owns the lowering still wants it
  function automatic bit lowering_wanted(input bit req);
    return owner_hold ? hold_lower : req;
  endfunction

  always @(posedge i_clk) begin
    bit req;
    bit hold_ack;
    req = i_ret_req === 1'b1;
    hold_ack = i_pm_hold_ack === 1'b1;
    ack_history = {ack_history[2:0], o_ret_ack};
    hold_history = {hold_history[2:0], o_pm_hold_req};

    // Checks of the subsystem's side
    if (i_rst_n === 1'b1) begin
      if ($isunknown({i_ret_req, i_pm_hold_ack}))
        contract_break("o_ret_req or o_pm_hold_ack unknown out of reset");
      if (req && req_q && i_ret_level != RET_LEVEL_W'(screen_level)) begin
        contract_break($sformatf("o_ret_level changed to %0d under a high request, was %0d",
                                 i_ret_level, screen_level));
        screen_level = int'(i_ret_level);
      end
      if (req && !req_q) begin
        if ($isunknown(i_ret_level)) contract_break("o_ret_level unknown at the request");
        if (ack_history[3]) contract_break("o_ret_req raised before the acknowledge fell");
        else if (!(state inside {ST_IDLE, ST_SPURIOUS_WAIT}))
          contract_break("o_ret_req raised while the last handshake is still open");
      end
      if (req && hold_ack) contract_break("o_ret_req and o_pm_hold_ack high together");
      if (hold_ack && !hold_ack_q && hold_history[3:1] == '0)
        contract_break("o_pm_hold_ack raised without a hold request");
      if (!hold_ack && hold_ack_q) begin
        if (hold_history[3]) contract_break("o_pm_hold_ack dropped under a high hold request");
        else if (ack_history[3]) contract_break("o_pm_hold_ack dropped before the acknowledge fell");
      end
    end
    if (req && !req_q) screen_level = int'(i_ret_level);

    if (rec_open && i_rst_n !== 1'b1) open_rec.reset_seen = 1'b1;
    if (rec_open && open_rec.kind == HS_SCREEN && !req && req_q && open_rec.req_fall == 0) begin
      open_rec.req_fall = cycle;
      if (state == ST_RISE_WAIT) open_rec.withdrawn = 1'b1;
    end
    if (rec_open && open_rec.kind == HS_HOLD) begin
      if (hold_ack && !hold_ack_q && open_rec.hold_ack_rise == 0) open_rec.hold_ack_rise = cycle;
      if (!hold_ack && hold_ack_q) begin
        open_rec.hold_ack_fall = cycle;
        if (state == ST_IDLE && !o_ret_ack) close_record();
      end
    end
    if (supply == cnm_fault_pkg::SUPPLY_LOW && rec_open) open_rec.low_cycles++;

    count++;
    case (state)
      ST_IDLE, ST_SPURIOUS_WAIT: begin
        if (req) begin
          owner_hold = 1'b0;
          close_record();
          open_record(HS_SCREEN, int'(i_ret_level));
          count = 0;
          target = rise_delay();
          state = ST_RISE_WAIT;
        end else if (state == ST_SPURIOUS_WAIT) begin
          if (count + 1 >= spurious_after) begin
            close_record();
            open_record(HS_SPURIOUS, 0);
            set_ack(1'b1);
            count = 0;
            target = spurious_cycles;
            state = ST_SPURIOUS_HIGH;
          end
        end else if (hold_lower && hold_ack && o_pm_hold_req) begin
          owner_hold = 1'b1;
          set_ack(1'b1);
          count = 0;
          state = ST_DOWN;
        end else if (spurious_pending != 0) begin
          close_record();
          open_record(HS_SPURIOUS, 0);
          set_ack(1'b1);
          count = 0;
          target = spurious_pending;
          spurious_pending = 0;
          state = ST_SPURIOUS_HIGH;
        end
      end

      // The pin rises in cycle r + target, r the first cycle of the request
      ST_RISE_WAIT: begin
        if (mode == PM_NO_ACK) begin
          if (!req) begin
            close_record();
            state = ST_IDLE;
          end
        end else if (count + 1 >= target) begin
          set_ack(1'b1);
          count = 0;
          state = ST_DOWN;
        end
      end

      // The supply starts moving in the cycle after the pin rose
      ST_DOWN: begin
        if (count == 1) move_supply(cnm_fault_pkg::SUPPLY_MOVING,
                                    owner_hold ? hold_level : open_rec.level);
        if (mode == PM_WITHDRAW && !owner_hold && req && count >= withdraw_after) begin
          set_ack(1'b0);
          move_supply(cnm_fault_pkg::SUPPLY_NOMINAL, 0);
          state = ST_TAKEN_BACK;
        end else if (count >= 1 && !lowering_wanted(req)) begin
          count = 0;
          state = (mode == PM_STUCK_HIGH) ? ST_STUCK : ST_UP;
        end else if (count >= ramp_cycles) begin
          move_supply(cnm_fault_pkg::SUPPLY_LOW, owner_hold ? hold_level : open_rec.level);
          state = ST_LOW;
        end
      end

      ST_LOW: begin
        if (mode == PM_WITHDRAW && !owner_hold && req && count >= withdraw_after) begin
          set_ack(1'b0);
          move_supply(cnm_fault_pkg::SUPPLY_NOMINAL, 0);
          state = ST_TAKEN_BACK;
        end else if (!lowering_wanted(req)) begin
          count = 0;
          if (mode == PM_STUCK_HIGH) begin
            state = ST_STUCK;
          end else begin
            move_supply(cnm_fault_pkg::SUPPLY_MOVING, level_now);
            state = ST_UP;
          end
        end
      end

      // The supply stays away from nominal and the acknowledge high until
      // the test leaves PM_STUCK_HIGH
      ST_STUCK: begin
        if (mode != PM_STUCK_HIGH) begin
          move_supply(cnm_fault_pkg::SUPPLY_MOVING, level_now);
          count = 0;
          state = ST_UP;
        end
      end

      ST_UP: begin
        if (supply != cnm_fault_pkg::SUPPLY_MOVING)
          move_supply(cnm_fault_pkg::SUPPLY_MOVING, level_now);
        if (count >= ramp_cycles) begin
          move_supply(cnm_fault_pkg::SUPPLY_NOMINAL, 0);
          count = 0;
          state = ST_FALL_WAIT;
        end
      end

      // The pin falls ack_fall_delay cycles after the supply is nominal,
      // and never under a high request
      ST_FALL_WAIT: begin
        if (count + 1 >= ack_fall_delay && !req && (!owner_hold || !hold_lower)) begin
          set_ack(1'b0);
          count = 0;
          if (mode == PM_SPURIOUS && !owner_hold) begin
            state = ST_SPURIOUS_WAIT;
          end else begin
            if (!owner_hold || open_rec.hold_ack_fall != 0) close_record();
            state = ST_IDLE;
          end
        end
      end

      // PM_WITHDRAW: the level was taken back under the request
      ST_TAKEN_BACK: begin
        if (!req) begin
          close_record();
          state = ST_IDLE;
        end
      end

      // High for exactly `target` cycles
      default: begin
        if (count >= target) begin
          set_ack(1'b0);
          close_record();
          state = ST_IDLE;
        end
      end
    endcase

    req_q = req;
    hold_ack_q = hold_ack;
    cycle <= cycle + 1;
  end

  // The reset clears both outputs from its first cycle
  a_reset_clears :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_ret_req && !i_pm_hold_ack)
  else contract_break("o_ret_req or o_pm_hold_ack high in the cycle after a reset cycle");

  // Hold handshake
  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

  // Raises i_pm_hold_req and returns; the supply stays nominal
  task automatic hold_raise();
    @(negedge i_clk);
    if (o_pm_hold_req) tb_error("hold raised twice");
    close_record();
    open_record(HS_HOLD, hold_level);
    o_pm_hold_req = 1'b1;
  endtask

  // Raises the hold request, waits for o_pm_hold_ack, then lowers the supply
  // to `level` and returns with the acknowledge high
  task automatic hold_request(input int unsigned level = 1);
    longint unsigned start;
    hold_level = level;
    if (!o_pm_hold_req) hold_raise();
    open_rec.level = level;
    start = cycle;
    while (i_pm_hold_ack !== 1'b1 && cycle - start < wait_limit) @(posedge i_clk);
    if (i_pm_hold_ack !== 1'b1) begin
      tb_error($sformatf("o_pm_hold_ack not raised within %0d cycles", wait_limit));
      return;
    end
    hold_lower = 1'b1;
    while (o_ret_ack !== 1'b1 && cycle - start < wait_limit) @(posedge i_clk);
    @(negedge i_clk);
  endtask

  // Raises the supply, drops the acknowledge at nominal, then drops the
  // request and waits for o_pm_hold_ack to fall. With req_first the request
  // falls first and the task returns at once.
  task automatic hold_release(input bit req_first = 1'b0);
    longint unsigned start;
    @(negedge i_clk);
    hold_lower = 1'b0;
    if (req_first) begin
      o_pm_hold_req = 1'b0;
      if (rec_open) open_rec.req_fall = cycle;
      return;
    end
    start = cycle;
    while ((state != ST_IDLE || o_ret_ack) && cycle - start < wait_limit) @(posedge i_clk);
    @(negedge i_clk);
    o_pm_hold_req = 1'b0;
    if (rec_open) open_rec.req_fall = cycle;
    while (i_pm_hold_ack === 1'b1 && cycle - start < wait_limit) @(posedge i_clk);
    if (i_pm_hold_ack === 1'b1)
      tb_error($sformatf("o_pm_hold_ack still high %0d cycles after the release", wait_limit));
    @(negedge i_clk);
  endtask

  // Drops a hold request that may not have been acknowledged yet; the supply
  // never moved
  task automatic hold_withdraw();
    @(negedge i_clk);
    hold_lower = 1'b0;
    o_pm_hold_req = 1'b0;
    if (!rec_open || open_rec.kind != HS_HOLD) return;
    open_rec.req_fall = cycle;
    if (open_rec.hold_ack_rise == 0) begin
      open_rec.withdrawn = 1'b1;
      close_record();
    end
  endtask

  // An acknowledge pulse that no request asked for, supply nominal
  task automatic spurious_ack(input int unsigned cycles);
    @(negedge i_clk);
    if (state != ST_IDLE) tb_error("spurious acknowledge asked for during a handshake");
    spurious_pending = (cycles == 0) ? 1 : cycles;
    wait (state == ST_SPURIOUS_HIGH);
    wait (state == ST_IDLE);
    @(negedge i_clk);
  endtask

  // Synchronized acknowledge as the subsystem sees it, for the tests' timing
  function automatic longint unsigned sync_cycle(input longint unsigned pin_cycle);
    return (pin_cycle == 0) ? 0 : pin_cycle + 2;
  endfunction

  function automatic bit idle();
    return state == ST_IDLE && !o_ret_ack && !o_pm_hold_req;
  endfunction

endmodule
