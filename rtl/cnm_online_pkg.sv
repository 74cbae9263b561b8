// Types and codes of the online test engine and the per-bank online ports
package cnm_online_pkg;
  import cnm_pkg::*;

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned DAT_ARRAY_W = $clog2(NUM_DAT_ARRAYS);
  localparam int unsigned MISR_W = 32;
  localparam int unsigned HASH_W = 8;
  localparam logic [MISR_W-1:0] ONL_MISR_POLY = 32'h8020_0003;

  // Port state commands, broadcast by the engine and taken by the target bank
  typedef enum logic [2:0] {
    PCMD_NONE    = 3'd0,
    PCMD_BEGIN   = 3'd1,  // target way, every word in true polarity
    PCMD_ELEM    = 3'd2,  // element start: pointer, low and high side polarities
    PCMD_STEP    = 3'd3,  // pointer moves to the next word of the element
    PCMD_RESTORE = 3'd4,  // restore walk starts at the pointer
    PCMD_RSTEP   = 3'd5,  // restore pointer moves to the next word
    PCMD_END     = 3'd6   // slice over, no target
  } port_cmd_e;

  // Engine to online ports, one registered bus for all banks
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [WAY_W-1:0] way;
    port_cmd_e cmd;
    logic [ROW_W-1:0] ptr;
    logic low_pol;  // words below the pointer
    logic high_pol;  // words above the pointer
    logic cur_pol;  // word at the pointer
    logic op_valid;  // held until done
    logic op_write;
    logic op_spare;  // the operation addresses the pair's spare array
    logic [ROW_W-1:0] op_addr;
    logic [DAT_BITS-1:0] op_wdata;
    logic [7:0] starve;  // starvation interval, 1 to 255
    logic pin_valid;  // pin_data is the true word at pin_addr
    logic [ROW_W-1:0] pin_addr;
    logic [DAT_BITS-1:0] pin_data;
  } onl_cmd_t;

  // Online port to engine, one per bank
  typedef struct packed {
    logic done;  // the engine operation was taken in this cycle
    logic dropped;  // ... but it was a write and the port blocked it
    logic wr_hit;  // functional write to the target way in this cycle
    logic wr_current;  // ... to the word under restore, stored in true polarity
    logic [ROW_W-1:0] wr_addr;
    logic [DAT_BITS-1:0] wr_data;  // true data of that write
    logic [DAT_BITS-1:0] rdata;  // raw word of the engine read taken last cycle
  } onl_rsp_t;

  // One engine operation on the target array, held until the port takes it
  typedef struct packed {
    logic valid;
    logic write;
    logic spare;
    logic [ROW_W-1:0] addr;
    logic [DAT_BITS-1:0] wdata;
  } onl_op_t;

  // Log entry kinds
  typedef enum logic [3:0] {
    LOG_NONE            = 4'd0,
    LOG_NOT_INIT        = 4'd1,
    LOG_TRANSIENT       = 4'd2,
    LOG_UNLOCATED       = 4'd3,
    LOG_LOCK_TIMEOUT    = 4'd4,
    LOG_UNREPAIRABLE    = 4'd5,
    LOG_REPAIRED        = 4'd6,
    LOG_MIGRATED        = 4'd7,
    LOG_SPARE_BAD       = 4'd8,
    LOG_MIGRATE_REFUSED = 4'd9,
    LOG_MIGRATE_STOPPED = 4'd10
  } log_kind_e;

  // Addresses of the migration entries
  localparam logic [ROW_W-1:0] SPARE_BAD_TEST = ROW_W'(1);
  localparam logic [ROW_W-1:0] SPARE_BAD_COPY = ROW_W'(2);
  localparam logic [ROW_W-1:0] REFUSED_MAPPED = ROW_W'(1);
  localparam logic [ROW_W-1:0] REFUSED_BAD = ROW_W'(2);
  localparam logic [ROW_W-1:0] REFUSED_NOT_FREE = ROW_W'(3);

  typedef struct packed {
    log_kind_e kind;
    logic [DAT_ARRAY_W-1:0] id;
    logic [ROW_W-1:0] addr;
  } log_entry_t;

  localparam int unsigned LOG_DEPTH = 8;

  // Register offsets within the block at REG_ONL_BASE
  localparam logic [UNIT_REG_W-1:0] ONL_CTRL = 5'h00;
  localparam logic [UNIT_REG_W-1:0] ONL_MASK0 = 5'h01;  // to 0x04
  localparam logic [UNIT_REG_W-1:0] ONL_INTERVAL = 5'h05;
  localparam logic [UNIT_REG_W-1:0] ONL_STARVE = 5'h06;
  localparam logic [UNIT_REG_W-1:0] ONL_RETRY = 5'h07;
  localparam logic [UNIT_REG_W-1:0] ONL_TIMEOUT = 5'h08;
  localparam logic [UNIT_REG_W-1:0] ONL_STATUS = 5'h09;
  localparam logic [UNIT_REG_W-1:0] ONL_SLICES = 5'h0A;
  localparam logic [UNIT_REG_W-1:0] ONL_COUNTS = 5'h0B;
  localparam logic [UNIT_REG_W-1:0] ONL_LOG_STATUS = 5'h0C;
  localparam logic [UNIT_REG_W-1:0] ONL_LOG = 5'h0D;
  localparam logic [UNIT_REG_W-1:0] ONL_MIGRATE = 5'h0E;
  localparam logic [UNIT_REG_W-1:0] ONL_INIT0 = 5'h10;  // to 0x13

  // Reset values
  localparam logic [1:0] ONL_ALG_RESET = 2'd2;  // March C-
  localparam logic [23:0] ONL_INTERVAL_RESET = 24'd4096;
  localparam logic [7:0] ONL_STARVE_RESET = 8'd4;
  localparam logic [3:0] ONL_RETRY_RESET = 4'd3;
  localparam logic [23:0] ONL_TIMEOUT_RESET = 24'h10_0000;

  // Settings the engine takes from its register block
  typedef struct packed {
    logic enable;
    logic [1:0] alg;
    logic [NUM_DAT_ARRAYS-1:0] mask;
    logic [23:0] interval;
    logic [7:0] starve;
    logic [3:0] retry;
    logic [23:0] timeout;
  } onl_cfg_t;

  // Engine state shown in STATUS
  typedef enum logic [3:0] {
    ONL_IDLE    = 4'd0,
    ONL_WAIT    = 4'd1,
    ONL_BEGIN   = 4'd2,
    ONL_LOCK    = 4'd3,
    ONL_PRED    = 4'd4,
    ONL_TEST    = 4'd5,
    ONL_RESTORE = 4'd6,
    ONL_CHECK   = 4'd7,
    ONL_PIN_WB  = 4'd8,
    ONL_REPAIR  = 4'd9,
    ONL_END     = 4'd10,
    ONL_RELEASE = 4'd11,
    ONL_SPARE   = 4'd12,  // migration step 1, spare test
    ONL_COPY    = 4'd13,  // migration step 2, copy under the lock
    ONL_SWITCH  = 4'd14,  // migration step 3
    ONL_MAP     = 4'd15   // migration step 0, map word read
  } onl_state_e;

  // Command of ONL_MIGRATE
  typedef struct packed {
    logic valid;
    logic [BANK_W-1:0] bank;
    logic [WAY_W-1:0] way;
  } mig_cmd_t;

  // Transparent element: ops as in march_op_e with the value read as the
  // polarity relative to the word's own content (0 x, 1 ~x)
  typedef struct packed {
    logic last;  // last element of the algorithm
    logic down;
    logic [2:0] num_ops;
    march_op_e [MAX_OPS-1:0] ops;
    logic base_pol;  // polarity of every word when the element starts
    logic passed_pol;  // polarity a word is left in
  } telem_t;

  // Transparent forms of the ROM algorithms: the initial write element is
  // dropped. Either-direction elements run ascending.
  function automatic telem_t transparent_elem(input logic [1:0] alg, input logic [2:0] index);
    telem_t e;
    e = '0;
    case (alg)
      2'd0: begin  // MATS+
        case (index)
          3'd0: begin
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W1, OP_R0};
            e.passed_pol = 1'b1;
          end
          default: begin
            e.last = 1'b1;
            e.down = 1'b1;
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W0, OP_R1};
            e.base_pol = 1'b1;
          end
        endcase
      end
      2'd1: begin  // March X
        case (index)
          3'd0: begin
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W1, OP_R0};
            e.passed_pol = 1'b1;
          end
          3'd1: begin
            e.down = 1'b1;
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W0, OP_R1};
            e.base_pol = 1'b1;
          end
          default: begin
            e.last = 1'b1;
            e.num_ops = 3'd1;
            e.ops[0] = OP_R0;
          end
        endcase
      end
      2'd2: begin  // March C-
        case (index)
          3'd0: begin
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W1, OP_R0};
            e.passed_pol = 1'b1;
          end
          3'd1: begin
            e.num_ops  = 3'd2;
            e.ops[1:0] = {OP_W0, OP_R1};
            e.base_pol = 1'b1;
          end
          3'd2: begin
            e.down = 1'b1;
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W1, OP_R0};
            e.passed_pol = 1'b1;
          end
          3'd3: begin
            e.down = 1'b1;
            e.num_ops = 3'd2;
            e.ops[1:0] = {OP_W0, OP_R1};
            e.base_pol = 1'b1;
          end
          default: begin
            e.last = 1'b1;
            e.num_ops = 3'd1;
            e.ops[0] = OP_R0;
          end
        endcase
      end
      default: begin  // March B
        case (index)
          3'd0: begin
            e.num_ops = 3'd6;
            e.ops = {OP_W1, OP_R0, OP_W0, OP_R1, OP_W1, OP_R0};
            e.passed_pol = 1'b1;
          end
          3'd1: begin
            e.num_ops = 3'd3;
            e.ops[2:0] = {OP_W1, OP_W0, OP_R1};
            e.base_pol = 1'b1;
            e.passed_pol = 1'b1;
          end
          3'd2: begin
            e.down = 1'b1;
            e.num_ops = 3'd4;
            e.ops[3:0] = {OP_W0, OP_W1, OP_W0, OP_R1};
            e.base_pol = 1'b1;
          end
          default: begin
            e.last = 1'b1;
            e.down = 1'b1;
            e.num_ops = 3'd3;
            e.ops[2:0] = {OP_W0, OP_W1, OP_R0};
          end
        endcase
      end
    endcase
    return e;
  endfunction

  // Direction of an element, for the start address of the next one
  function automatic logic elem_down(input logic [1:0] alg, input logic [2:0] index);
    if (alg == 2'd0 || alg == 2'd1) return index == 3'd1;
    return index == 3'd2 || index == 3'd3;
  endfunction

  // Elements of the migration passes, with the word's content fixed at 0.
  // The spare test is March C- with its initial write element, and the copy
  // reads the way and writes the spare, then reads the spare back.
  function automatic telem_t migrate_elem(input logic copy, input logic [2:0] index);
    telem_t e;
    e = '0;
    if (copy) begin
      e.last = (index != '0);
      e.num_ops = (index == '0) ? 3'd2 : 3'd1;
      e.ops[1:0] = {OP_W0, OP_R0};
    end else if (index == '0) begin
      e.num_ops = 3'd1;
      e.ops[0]  = OP_W0;
    end else begin
      e = transparent_elem(2'd2, index - 3'd1);
    end
    return e;
  endfunction

  function automatic logic migrate_down(input logic copy, input logic [2:0] index);
    return !copy && index != '0 && elem_down(2'd2, index - 3'd1);
  endfunction

  // Folds of a 128-bit word. Every output bit is the XOR of an odd number
  // of data bits, so a fully inverted word always changes the fold.
  function automatic logic [MISR_W-1:0] misr_fold(input logic [DAT_BITS-1:0] word);
    logic [MISR_W-1:0] fold;
    for (int i = 0; i < MISR_W; i++) begin
      fold[i] = word[32*(i%4)+((i+1)%32)];
      for (int j = i; j < DAT_BITS; j += MISR_W) begin
        fold[i] ^= word[j];
      end
    end
    return fold;
  endfunction

  function automatic logic [HASH_W-1:0] hash_fold(input logic [DAT_BITS-1:0] word);
    logic [HASH_W-1:0] fold;
    for (int i = 0; i < HASH_W; i++) begin
      fold[i] = word[8*i+((i+1)%8)];
      for (int j = i; j < DAT_BITS; j += HASH_W) begin
        fold[i] ^= word[j];
      end
    end
    return fold;
  endfunction

  // Port state command as the engine registers it for the bus
  typedef struct packed {
    port_cmd_e cmd;
    logic [ROW_W-1:0] ptr;
    logic low;
    logic high;
    logic cur;
  } pcmd_t;

  function automatic pcmd_t port_cmd(input port_cmd_e cmd, input logic [ROW_W-1:0] ptr,
                                     input logic low, input logic high, input logic cur);
    return '{cmd: cmd, ptr: ptr, low: low, high: high, cur: cur};
  endfunction

  function automatic onl_op_t engine_op(input logic write, input logic [ROW_W-1:0] addr,
                                        input logic [DAT_BITS-1:0] wdata, input logic spare = 1'b0);
    return '{valid: 1'b1, write: write, spare: spare, addr: addr, wdata: wdata};
  endfunction

endpackage
