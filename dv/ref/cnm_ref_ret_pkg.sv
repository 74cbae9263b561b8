`timescale 1ns / 1ps
// Expected outcome of supply handshake errors and holds
package cnm_ref_ret_pkg;
  import cnm_pkg::*;
  import cnm_ref_pkg::*;

  // RET_STATUS fields
  localparam int unsigned RS_ID_LSB = 0;
  localparam int unsigned RS_CAUSE_LSB = 8;
  localparam int unsigned RS_REQ_BIT = 16;
  localparam int unsigned RS_ACK_BIT = 17;
  localparam int unsigned RS_NOT_NOMINAL_BIT = 18;
  localparam int unsigned RS_HOLD_ACK_BIT = 19;

  typedef struct {
    ret_cause_e cause;
    int unsigned id;  // first array not screened, RET_NO_ARRAY outside a session
    int session;  // index into cnm_ref_pkg::plan, -1 when none was in progress
    id_set_t written;  // arrays whose result entry and repair the RUN changed
    id_set_t kept;  // arrays of the range that keep their entry from before the RUN
  } ret_error_t;

  // Register values
  function automatic logic [31:0] pause_register(input int unsigned count,
                                                 input int unsigned prescale = 0);
    return {6'b0, RET_PRESCALE_W'(prescale), RET_COUNT_W'(count)};
  endfunction

  function automatic logic [31:0] timeout_readback(input logic [31:0] value);
    logic [RET_TIMEOUT_W-1:0] cycles;
    cycles = value[RET_TIMEOUT_W-1:0];
    return 32'((cycles < RET_TIMEOUT_MIN) ? RET_TIMEOUT_MIN : cycles);
  endfunction

  // Backgrounds a session runs: those of BGSEL that its widest array has
  function automatic int session_backgrounds(input id_set_t ids, input bit [NUM_BG-1:0] bgsel);
    int most;
    int codes;
    most = 1;
    for (int id = 0; id < NUM_ALL_ARRAYS; id++)
      if (ids[id] && num_backgrounds(id) > most) most = num_backgrounds(id);
    codes = 0;
    for (int code = 0; code < NUM_BG; code++) if (bgsel[code] && code < most) codes++;
    return (codes == 0) ? 1 : codes;
  endfunction

  // The array a session activates first: the lowest session position of its type
  function automatic int unsigned first_activated(input id_set_t ids);
    foreach (KIND_ORDER[k]) begin
      for (int p = 0; p < arrays_of_kind(KIND_ORDER[k]); p++)
        if (ids[array_at(KIND_ORDER[k], p)]) return array_at(KIND_ORDER[k], p);
    end
    return RET_NO_ARRAY;
  endfunction

  // Sessions of the plan that plan_run last made, in run order, with the
  // number of low-voltage pauses before each
  function automatic int session_of_pause(input int pause_index, input int pauses_per_pass,
                                          input bit [NUM_BG-1:0] bgsel);
    int counted;
    counted = 0;
    foreach (plan[s]) begin
      counted += pauses_per_pass * session_backgrounds(plan[s].ids, bgsel);
      if (pause_index < counted) return s;
    end
    return -1;
  endfunction

  // Outcome of an error while session `session` of the plan is in progress
  // (-1 before the first). Arrays of the earlier sessions keep their results.
  // Every array of that session or a later one, a retest or rerun of an
  // earlier array included, keeps its entry from before the RUN.
  function automatic ret_error_t run_error(input ret_cause_e cause, input int first,
                                           input int last, input int session);
    ret_error_t e;
    id_set_t range;
    id_set_t pending;
    e.cause = cause;
    e.session = session;
    e.id = (session < 0 || session >= plan.size()) ? RET_NO_ARRAY :
        first_activated(plan[session].ids);
    range = '0;
    for (int id = first; id <= last; id++) range[id] = 1'b1;
    e.written = '0;
    pending = '0;
    foreach (plan[s]) begin
      if (session >= 0 && s < session) e.written |= plan[s].ids;
      else pending |= plan[s].ids;
    end
    e.written &= range & ~pending;
    e.kept = range & ~e.written;
    return e;
  endfunction

  // The same for an error after session `next` - 1 ended and before session
  // `next` started, when no session is in progress
  function automatic ret_error_t between_error(input ret_cause_e cause, input int first,
                                               input int last, input int next);
    ret_error_t e;
    e = run_error(cause, first, last, next);
    e.id = RET_NO_ARRAY;
    e.session = -1;
    return e;
  endfunction

  // An error outside a RUN changes nothing but the status
  function automatic ret_error_t idle_error(input ret_cause_e cause);
    ret_error_t e;
    e.cause = cause;
    e.id = RET_NO_ARRAY;
    e.session = -1;
    e.written = '0;
    e.kept = '0;
    return e;
  endfunction

  // An error in the power-on flow, which goes on: RET_STATUS names the first
  // array of session `session` of the power-on plan, and nothing else changes
  function automatic ret_error_t flow_error(input ret_cause_e cause, input int session);
    ret_error_t e;
    e = idle_error(cause);
    e.session = session;
    if (session >= 0 && session < plan.size()) e.id = first_activated(plan[session].ids);
    return e;
  endfunction

  // Not-nominal flag of an acknowledge that rose unasked, in the cycles of
  // its first high and first low pin cycle. The flag follows the
  // synchronized acknowledge, two cycles behind the pin, one cycle later.
  function automatic longint unsigned spurious_flag_first(input longint unsigned pin_rise);
    return pin_rise + 3;
  endfunction

  function automatic longint unsigned spurious_flag_last(input longint unsigned pin_fall);
    return pin_fall + 2;
  endfunction

  // RET_STATUS bits [10:0] after the error
  function automatic logic [10:0] status_fields(input ret_error_t e);
    return {3'(e.cause), 8'(e.id)};
  endfunction

  // Cycle in which IRQ_STATUS bit 13 and an enabled o_irq rise, the cycle
  // after the error is detected, from the pin events of the power-controller
  // model. A timeout that starts in cycle s is detected in s + RET_TIMEOUT.
  // Rise timeout: s is the first cycle of the request.
  function automatic longint unsigned rise_timeout_irq(input longint unsigned request_rise,
                                                       input longint unsigned timeout);
    return request_rise + timeout + 1;
  endfunction

  // Fall timeout: s is the first cycle with the request low, or with the
  // synchronized hold request low (pin plus two cycles)
  function automatic longint unsigned fall_timeout_irq(input longint unsigned request_fall,
                                                       input longint unsigned timeout,
                                                       input bit hold);
    return request_fall + (hold ? 2 : 0) + timeout + 1;
  endfunction

  // Withdrawn and spurious: detected when the synchronized acknowledge
  // changes, two cycles after the pin
  function automatic longint unsigned pin_irq(input longint unsigned pin_cycle);
    return pin_cycle + 3;
  endfunction

  // Settling: the first array access after a reset or an unacknowledged
  // request comes RET_ACK_MAX cycles after the synchronized acknowledge was
  // last seen high, and not before the end of the reset plus RET_ACK_MAX
  function automatic longint unsigned settled_from(input longint unsigned reset_end,
                                                   input longint unsigned last_ack_fall);
    longint unsigned low_from;
    low_from = (last_ack_fall + 2 > reset_end) ? last_ack_fall + 2 : reset_end;
    return low_from + RET_ACK_MAX;
  endfunction

endpackage
