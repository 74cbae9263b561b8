// Types, widths and register map of the coherence-event recorder
package cnm_rec_pkg;
  import cnm_pkg::*;

  // Field widths
  localparam int unsigned REC_SEQ_W = 16;  // wraps
  localparam int unsigned REC_DELTA_W = 12;  // saturates
  localparam int unsigned REC_RUN_W = 8;  // events of one loss run
  localparam int unsigned REC_LOSS_W = 16;  // saturates
  localparam int unsigned REC_BANK_W = 3;
  localparam int unsigned REC_LIMIT_W = 10;  // PRE, POST and RD_INDEX
  localparam int unsigned REC_KINDS = 2 ** EVT_TYPE_W;

  // Stream signature, x^32 + x^22 + x^2 + x + 1 in the signature unit's tap form
  localparam int unsigned REC_MISR_W = 32;
  localparam logic [REC_MISR_W-1:0] REC_MISR_POLY = 32'h8020_0003;
  localparam logic [REC_MISR_W-1:0] REC_MISR_SEED = 32'h0000_0000;

  // Event as it appears in records, the MISR and the trigger match
  typedef struct packed {
    logic [REC_BANK_W-1:0] bank;  // [18:16]
    logic [EVT_TYPE_W-1:0] kind;  // [15:13]
    logic [SET_W-1:0] set;  // [12:6]
    logic [WAY_W-1:0] way;  // [5:2]
    logic [EVT_OWN_W-1:0] own;  // [1:0]
  } rec_evt_t;

  localparam int unsigned REC_EVT_W = $bits(rec_evt_t);  // 19

  // FIFO entry. A loss entry keeps its count in the low bits of evt, and
  // the sequence numbers are regenerated at the head.
  typedef struct packed {
    logic loss;
    logic trig;
    logic [REC_DELTA_W-1:0] delta;
    rec_evt_t evt;
  } rec_entry_t;

  // Record in the RAM
  typedef struct packed {
    logic loss;  // [63]
    rec_evt_t evt;  // [62:44], 0 in a loss record
    logic [3:0] reserved_hi;  // [43:40]
    logic [REC_RUN_W-1:0] count;  // [39:32], 0 in a normal record
    logic [3:0] reserved_lo;  // [31:28]
    logic [REC_DELTA_W-1:0] delta;  // [27:16]
    logic [REC_SEQ_W-1:0] seq;  // [15:0]
  } rec_record_t;

  localparam int unsigned REC_RECORD_W = $bits(rec_record_t);  // 64

  // Register offsets within the block at REG_REC_BASE
  localparam logic [UNIT_REG_W-1:0] REC_CTRL = 5'h00;
  localparam logic [UNIT_REG_W-1:0] REC_STATUS = 5'h01;
  localparam logic [UNIT_REG_W-1:0] REC_FILTER = 5'h02;
  localparam logic [UNIT_REG_W-1:0] REC_SET = 5'h03;
  localparam logic [UNIT_REG_W-1:0] REC_TRIG_VAL = 5'h04;
  localparam logic [UNIT_REG_W-1:0] REC_TRIG_MSK = 5'h05;
  localparam logic [UNIT_REG_W-1:0] REC_PRE = 5'h06;
  localparam logic [UNIT_REG_W-1:0] REC_POST = 5'h07;
  localparam logic [UNIT_REG_W-1:0] REC_COUNT = 5'h08;
  localparam logic [UNIT_REG_W-1:0] REC_LOSS = 5'h09;
  localparam logic [UNIT_REG_W-1:0] REC_SEQ = 5'h0A;
  localparam logic [UNIT_REG_W-1:0] REC_MISR = 5'h0B;
  localparam logic [UNIT_REG_W-1:0] REC_RD_INDEX = 5'h0C;
  localparam logic [UNIT_REG_W-1:0] REC_RD_LO = 5'h0D;
  localparam logic [UNIT_REG_W-1:0] REC_RD_HI = 5'h0E;

  // REC_CTRL bits
  localparam int unsigned REC_CTRL_ENABLE = 0;
  localparam int unsigned REC_CTRL_TRIG_EN = 1;
  localparam int unsigned REC_CTRL_TRIGGER = 4;
  localparam int unsigned REC_CTRL_FREEZE = 5;
  localparam int unsigned REC_CTRL_RESTART = 6;

  // REC_STATUS bits
  localparam int unsigned REC_ST_FROZEN = 0;
  localparam int unsigned REC_ST_TRIGGERED = 1;
  localparam int unsigned REC_ST_WRAPPED = 2;
  localparam int unsigned REC_ST_LOSS = 3;
  localparam int unsigned REC_ST_WR_PTR = 16;

  // Word folded into the MISR for one event: a marker bit above the event,
  // rotated by four bits per bank so that banks land on different bits
  function automatic logic [REC_MISR_W-1:0] rec_misr_word(input rec_evt_t evt);
    logic [REC_MISR_W-1:0] word;
    int unsigned shift;
    word  = REC_MISR_W'({1'b1, evt});
    shift = (4 * int'(evt.bank)) % REC_MISR_W;
    return (word << shift) | (word >> ((REC_MISR_W - shift) % REC_MISR_W));
  endfunction

endpackage
