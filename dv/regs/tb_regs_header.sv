// Software register header against the package
module tb_regs_header;
  import cnm_pkg::*;
  import cnm_online_pkg::*;
  import cnm_rec_pkg::*;

  import "DPI-C" function int cnm_header_count();
  import "DPI-C" function string cnm_header_name(input int index);
  import "DPI-C" function int unsigned cnm_header_value(input int index);

  localparam int unsigned WATCHDOG_CYCLES = 1000;

  int errors = 0;
  int checked = 0;

  // Cycle watchdog
  logic clk = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL regs_header: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      $error("watchdog expired");
      $finish;
    end
  end

  function automatic int unsigned bit_of(input int unsigned position);
    return 32'd1 << position;
  endfunction

  // Lowest set bit of a field mask
  function automatic int unsigned lsb_of(input logic [63:0] mask);
    for (int i = 0; i < 64; i++) begin
      if (mask[i]) return i;
    end
    return 64;
  endfunction

  // Fields of the packed register and entry layouts, located by setting them
  function automatic logic [31:0] elem_mask(input string field);
    march_elem_t elem;
    elem = '0;
    case (field)
      "num_ops":   elem.num_ops = '1;
      "dir":       elem.dir = march_dir_e'('1);
      "pause":     elem.pause = 1'b1;
      "ops":       elem.ops = '1;
      "pause_len": elem.pause_len = '1;
      default:     ;
    endcase
    return 32'(elem);
  endfunction

  function automatic logic [31:0] ret_pause_mask(input string field);
    ret_pause_t pause;
    pause = '0;
    case (field)
      "count":    pause.count = '1;
      "prescale": pause.prescale = '1;
      default:    ;
    endcase
    return 32'(pause);
  endfunction

  function automatic logic [31:0] result_mask(input string field);
    result_t result;
    result = '0;
    case (field)
      "tested":       result.tested = 1'b1;
      "failed":       result.failed = 1'b1;
      "unrepairable": result.unrepairable = 1'b1;
      "transient":    result.transient = 1'b1;
      "overflow":     result.overflow = 1'b1;
      "repaired":     result.repaired = 1'b1;
      "rows_used":    result.rows_used = '1;
      "spio_used":    result.spio_used = 1'b1;
      "spare_bad":    result.spare_bad = '1;
      "spio_bad":     result.spio_bad = 1'b1;
      "hard":         result.hard = 1'b1;
      "fail_count":   result.fail_count = '1;
      "replaced":     result.replaced = 1'b1;
      "spare":        result.spare = '1;
      "in_use":       result.in_use = 1'b1;
      default:        ;
    endcase
    return 32'(result);
  endfunction

  function automatic logic [63:0] record_mask(input string field);
    rec_record_t record;
    record = '0;
    case (field)
      "seq":   record.seq = '1;
      "delta": record.delta = '1;
      "count": record.count = '1;
      "evt":   record.evt = '1;
      "loss":  record.loss = 1'b1;
      default: ;
    endcase
    return 64'(record);
  endfunction

  function automatic logic [31:0] event_mask(input string field);
    rec_evt_t evt;
    evt = '0;
    case (field)
      "own":  evt.own = '1;
      "way":  evt.way = '1;
      "set":  evt.set = '1;
      "kind": evt.kind = '1;
      "bank": evt.bank = '1;
      default: ;
    endcase
    return 32'(evt);
  endfunction

  function automatic int unsigned online_reg(input logic [UNIT_REG_W-1:0] offset);
    return 4 * (REG_ONL_BASE + offset);
  endfunction

  function automatic int unsigned recorder_reg(input logic [UNIT_REG_W-1:0] offset);
    return 4 * (REG_REC_BASE + offset);
  endfunction

  function automatic int unsigned lbist_reg(input logic [UNIT_REG_W-1:0] offset);
    return 4 * (REG_LBIST_BASE + offset);
  endfunction

  function automatic logic [31:0] lbist_ctrl_mask(input string field);
    lbist_ctrl_t ctrl;
    ctrl = '0;
    case (field)
      "captures": ctrl.captures = '1;
      "tp_en":    ctrl.tp_en = 1'b1;
      "repeat":   ctrl.repeat_run = 1'b1;
      "div":      ctrl.div = '1;
      "dead":     ctrl.dead = '1;
      "rst_len":  ctrl.rst_len = '1;
      default:    ;
    endcase
    return 32'(ctrl);
  endfunction

  function automatic logic [63:0] image_mask(input string field, input int spare);
    img_entry_t entry;
    entry = '0;
    case (field)
      "spare":        entry.spare[spare] = '1;
      "spare_row":    entry.spare[spare].row = '1;
      "spare_fused":  entry.spare[spare].fused = 1'b1;
      "spare_cand":   entry.spare[spare].cand = 1'b1;
      "spare_valid":  entry.spare[spare].valid = 1'b1;
      "col_valid":    entry.col.valid = 1'b1;
      "col_idx":      entry.col.idx = '1;
      "col_fused":    entry.col.fused = 1'b1;
      "col_cand":     entry.col.cand = 1'b1;
      "retired":      entry.retired = '1;
      "spio_retired": entry.spio_retired = 1'b1;
      default:        ;
    endcase
    return 64'(entry);
  endfunction

  function automatic logic [63:0] map_mask(input string field);
    img_map_t word;
    word = '0;
    case (field)
      "way":   word.map.way = '1;
      "bank":  word.map.bank = 1'b1;
      "valid": word.map.valid = 1'b1;
      "fused": word.fused = 1'b1;
      "cand":  word.cand = 1'b1;
      "bad":   word.bad = 1'b1;
      default: ;
    endcase
    return 64'(word);
  endfunction

  // SPARE_MAP byte: the collar map's fields, then cand and bad above them
  function automatic logic [31:0] spare_byte_mask(input string field);
    spare_map_t map;
    map = '0;
    case (field)
      "way":   map.way = '1;
      "bank":  map.bank = 1'b1;
      "valid": map.valid = 1'b1;
      "cand":  return 32'd1 << SPARE_MAP_W;
      "bad":   return 32'd1 << (SPARE_MAP_W + 1);
      default: ;
    endcase
    return 32'(map);
  endfunction

  function automatic logic [31:0] record_field(input string field);
    fuse_rec_t rec;
    rec = '0;
    case (field)
      "seal":    rec.seal = 1'b1;
      "kind":    rec.kind = fuse_kind_e'('1);
      "id":      rec.id = '1;
      "spare":   rec.spare = '1;
      "addr":    rec.addr = '1;
      "crc":     rec.crc = '1;
      "map_bad": rec.addr = ROW_W'(1) << (ROW_W - 1);
      default:   ;
    endcase
    return 32'(rec);
  endfunction

  function automatic logic [31:0] migrate_cmd_mask(input string field);
    mig_cmd_t cmd;
    cmd = '0;
    case (field)
      "way":  cmd.way = '1;
      "bank": cmd.bank = '1;
      default: ;
    endcase
    return 32'(cmd);
  endfunction

  // Value the package gives for a header name; found is 0 for an unknown name
  function automatic int unsigned expected(input string name, output bit found);
    found = 1'b1;
    case (name)
      "CNM_REG_ID":                        return 4 * REG_ID;
      "CNM_REG_CTRL":                      return 4 * REG_CTRL;
      "CNM_REG_STATUS":                    return 4 * REG_STATUS;
      "CNM_REG_BUDGET":                    return 4 * REG_BUDGET;
      "CNM_REG_ALGO":                      return 4 * REG_ALGO;
      "CNM_REG_BGSEL":                     return 4 * REG_BGSEL;
      "CNM_REG_RANGE":                     return 4 * REG_RANGE;
      "CNM_REG_POWERON":                   return 4 * REG_POWERON;
      "CNM_REG_FUSE":                      return 4 * REG_FUSE;
      "CNM_REG_SEL":                       return 4 * REG_SEL;
      "CNM_REG_RESULT":                    return 4 * REG_RESULT;
      "CNM_REG_IMAGE_LO":                  return 4 * REG_IMAGE_LO;
      "CNM_REG_IMAGE_HI":                  return 4 * REG_IMAGE_HI;
      "CNM_REG_ELEM(0)":                   return 4 * REG_ELEM0;
      "CNM_REG_ELEM(15)":                  return 4 * (REG_ELEM0 + MAX_ELEMS - 1);
      "CNM_NUM_ELEMS":                     return MAX_ELEMS;
      "CNM_REG_IRQ_STATUS":                return 4 * REG_IRQ_STATUS;
      "CNM_REG_IRQ_ENABLE":                return 4 * REG_IRQ_ENABLE;
      "CNM_REG_ONL_BASE":                  return 4 * REG_ONL_BASE;
      "CNM_REG_REC_BASE":                  return 4 * REG_REC_BASE;
      "CNM_REG_LBIST_BASE":                return 4 * REG_LBIST_BASE;
      "CNM_UNIT_BLOCK_SIZE":               return 4 * (1 << UNIT_REG_W);
      "CNM_REG_WORD(CNM_REG_IRQ_ENABLE)":  return REG_IRQ_ENABLE;
      "CNM_ID_VALUE":                      return REG_ID_VALUE;
      "CNM_CTRL_RUN":                      return bit_of(CTRL_RUN);
      "CNM_CTRL_FUSE_PROG":                return bit_of(CTRL_FUSE_PROG);
      "CNM_CTRL_RELOAD":                   return bit_of(CTRL_RELOAD);
      "CNM_CTRL_LBIST":                    return bit_of(CTRL_LBIST);
      "CNM_ST_BUSY":                       return bit_of(ST_BUSY);
      "CNM_ST_FUNC_READY":                 return bit_of(ST_FUNC_READY);
      "CNM_ST_POWERON_DONE":               return bit_of(ST_POWERON_DONE);
      "CNM_ST_RUN_DONE":                   return bit_of(ST_RUN_DONE);
      "CNM_ST_UNREPAIRABLE":               return bit_of(ST_UNREPAIRABLE);
      "CNM_ST_TRANSIENT":                  return bit_of(ST_TRANSIENT);
      "CNM_ST_CHAIN_ERR":                  return bit_of(ST_CHAIN_ERR);
      "CNM_ST_FUSE_BUSY":                  return bit_of(ST_FUSE_BUSY);
      "CNM_ST_FUSE_DONE":                  return bit_of(ST_FUSE_DONE);
      "CNM_ST_FUSE_ERR":                   return bit_of(ST_FUSE_ERR);
      "CNM_ST_FUSE_FULL":                  return bit_of(ST_FUSE_FULL);
      "CNM_ST_PORT_ERR":                   return bit_of(ST_PORT_ERR);
      "CNM_ST_CMD_ERR":                    return bit_of(ST_CMD_ERR);
      "CNM_IRQ_POWERON_DONE":              return bit_of(IRQ_POWERON_DONE);
      "CNM_IRQ_RUN_DONE":                  return bit_of(IRQ_RUN_DONE);
      "CNM_IRQ_UNREPAIRABLE":              return bit_of(IRQ_UNREPAIRABLE);
      "CNM_IRQ_CHAIN_ERR":                 return bit_of(IRQ_CHAIN_ERR);
      "CNM_IRQ_FUSE_DONE":                 return bit_of(IRQ_FUSE_DONE);
      "CNM_IRQ_FUSE_ERR":                  return bit_of(IRQ_FUSE_ERR);
      "CNM_IRQ_PORT_ERR":                  return bit_of(IRQ_PORT_ERR);
      "CNM_IRQ_CMD_ERR":                   return bit_of(IRQ_CMD_ERR);
      "CNM_IRQ_ONL_REPAIR":                return bit_of(IRQ_ONL_REPAIR);
      "CNM_IRQ_ONL_ERROR":                 return bit_of(IRQ_ONL_ERROR);
      "CNM_IRQ_REC_TRIGGER":               return bit_of(IRQ_REC_TRIGGER);
      "CNM_IRQ_REC_FROZEN":                return bit_of(IRQ_REC_FROZEN);
      "CNM_IRQ_LBIST_DONE":                return bit_of(IRQ_LBIST_DONE);
      "CNM_NUM_IRQ":                       return NUM_IRQ;
      "CNM_IRQ_RET_ERR":                   return bit_of(IRQ_RET_ERR);
      "CNM_ST_RET_ERR":                    return bit_of(ST_RET_ERR);
      "CNM_ALG_RETENTION":                 return ALG_RETENTION;
      "CNM_ELEM_LV":                       return bit_of(ELEM_LV_BIT);
      "CNM_REG_RET_PAUSE":                 return 4 * REG_RET_PAUSE;
      "CNM_REG_RET_LEVEL":                 return 4 * REG_RET_LEVEL;
      "CNM_REG_RET_TIMEOUT":               return 4 * REG_RET_TIMEOUT;
      "CNM_REG_RET_STATUS":                return 4 * REG_RET_STATUS;
      "CNM_RET_PAUSE_COUNT_MASK":          return ret_pause_mask("count");
      "CNM_RET_PAUSE_PRESCALE_LSB":        return lsb_of(64'(ret_pause_mask("prescale")));
      "CNM_RET_PAUSE_PRESCALE_MASK":       return ret_pause_mask("prescale");
      "CNM_RET_LEVEL_MASK":                return (1 << RET_LEVEL_W) - 1;
      "CNM_RET_TIMEOUT_MASK":              return (1 << RET_TIMEOUT_W) - 1;
      "CNM_RET_TIMEOUT_MIN":               return RET_TIMEOUT_MIN;
      "CNM_RET_NO_ARRAY":                  return RET_NO_ARRAY;
      "CNM_RET_CAUSE_NONE":                return RET_CAUSE_NONE;
      "CNM_RET_CAUSE_RISE":                return RET_CAUSE_RISE;
      "CNM_RET_CAUSE_FALL":                return RET_CAUSE_FALL;
      "CNM_RET_CAUSE_WITHDRAW":            return RET_CAUSE_WITHDRAW;
      "CNM_RET_CAUSE_SPURIOUS":            return RET_CAUSE_SPURIOUS;
      // RET_STATUS has no package layout, so its bits are those of the
      // specification's register table
      "CNM_RET_ST_ID_MASK":                return (1 << ARRAY_ID_W) - 1;
      "CNM_RET_ST_CAUSE_LSB":              return 8;
      "CNM_RET_ST_CAUSE_MASK":             return ((1 << $bits(ret_cause_e)) - 1) << 8;
      "CNM_RET_ST_REQ":                    return bit_of(16);
      "CNM_RET_ST_ACK":                    return bit_of(17);
      "CNM_RET_ST_NOT_NOMINAL":            return bit_of(18);
      "CNM_RET_ST_HOLD_ACK":               return bit_of(19);
      "CNM_BUDGET_MASK":                   return (1 << BUDGET_FIELD_W) - 1;
      "CNM_BUDGET_MAX":                    return BUDGET_LIMIT;
      "CNM_ALGO_ALG_MASK":                 return ((1 << $bits(march_alg_e)) - 1) << ALGO_ALG_LSB;
      "CNM_ALGO_ROW_FAST":                 return bit_of(ALGO_ROW_FAST_BIT);
      "CNM_ALGO_NUM_ELEMS_LSB":            return ALGO_NUM_ELEMS_LSB;
      "CNM_ALGO_NUM_ELEMS_MASK":           return ((1 << ALGO_NUM_ELEMS_W) - 1) << ALGO_NUM_ELEMS_LSB;
      "CNM_ALG_MATS_PLUS":                 return ALG_MATS_PLUS;
      "CNM_ALG_MARCH_X":                   return ALG_MARCH_X;
      "CNM_ALG_MARCH_CM":                  return ALG_MARCH_CM;
      "CNM_ALG_MARCH_B":                   return ALG_MARCH_B;
      "CNM_ALG_INIT":                      return ALG_INIT;
      "CNM_ALG_TABLE":                     return ALG_TABLE;
      "CNM_BG_SOLID":                      return BG_SOLID;
      "CNM_BG_CHECKER":                    return BG_CHECKER;
      "CNM_BG_ROW_STRIPE":                 return BG_ROW_STRIPE;
      "CNM_BG_COL_STRIPE":                 return BG_COL_STRIPE;
      "CNM_BG_INTRA":                      return BG_INTRA;
      "CNM_NUM_BG":                        return NUM_BG;
      "CNM_RANGE_FIRST_LSB":               return RANGE_FIRST_LSB;
      "CNM_RANGE_LAST_LSB":                return RANGE_LAST_LSB;
      "CNM_NUM_ARRAYS":                    return NUM_ARRAYS;
      "CNM_FUSE_USED_LSB":                 return FUSE_USED_LSB;
      "CNM_FUSE_BAD_LSB":                  return FUSE_BAD_LSB;
      "CNM_ELEM_NUM_OPS_MASK":             return elem_mask("num_ops");
      "CNM_ELEM_DIR_LSB":                  return lsb_of(64'(elem_mask("dir")));
      "CNM_ELEM_DIR_UP":                   return DIR_UP;
      "CNM_ELEM_DIR_DOWN":                 return DIR_DOWN;
      "CNM_ELEM_DIR_EITHER":               return DIR_EITHER;
      "CNM_ELEM_PAUSE":                    return elem_mask("pause");
      "CNM_ELEM_OPS_LSB":                  return lsb_of(64'(elem_mask("ops")));
      "CNM_ELEM_OP_R0":                    return OP_R0;
      "CNM_ELEM_OP_R1":                    return OP_R1;
      "CNM_ELEM_OP_W0":                    return OP_W0;
      "CNM_ELEM_OP_W1":                    return OP_W1;
      "CNM_ELEM_PAUSE_LEN_LSB":            return lsb_of(64'(elem_mask("pause_len")));
      "CNM_RES_TESTED":                    return result_mask("tested");
      "CNM_RES_FAILED":                    return result_mask("failed");
      "CNM_RES_UNREPAIRABLE":              return result_mask("unrepairable");
      "CNM_RES_TRANSIENT":                 return result_mask("transient");
      "CNM_RES_OVERFLOW":                  return result_mask("overflow");
      "CNM_RES_REPAIRED":                  return result_mask("repaired");
      "CNM_RES_ROWS_USED_LSB":             return lsb_of(64'(result_mask("rows_used")));
      "CNM_RES_SPIO_USED":                 return result_mask("spio_used");
      "CNM_RES_SPARE_BAD_LSB":             return lsb_of(64'(result_mask("spare_bad")));
      "CNM_RES_SPIO_BAD":                  return result_mask("spio_bad");
      "CNM_RES_HARD":                      return result_mask("hard");
      "CNM_RES_FAIL_COUNT_LSB":            return lsb_of(64'(result_mask("fail_count")));
      "CNM_IMG_SPARE_LSB(0)":              return lsb_of(image_mask("spare", 0));
      "CNM_IMG_SPARE_LSB(3)":              return lsb_of(image_mask("spare", 3));
      "CNM_IMG_SPARE_ROW_LSB(0)":          return lsb_of(image_mask("spare_row", 0));
      "CNM_IMG_SPARE_ROW_LSB(3)":          return lsb_of(image_mask("spare_row", 3));
      "CNM_IMG_SPARE_FUSED(0)":            return lsb_of(image_mask("spare_fused", 0));
      "CNM_IMG_SPARE_FUSED(3)":            return lsb_of(image_mask("spare_fused", 3));
      "CNM_IMG_SPARE_CAND(0)":             return lsb_of(image_mask("spare_cand", 0));
      "CNM_IMG_SPARE_CAND(3)":             return lsb_of(image_mask("spare_cand", 3));
      "CNM_IMG_SPARE_VALID(0)":            return lsb_of(image_mask("spare_valid", 0));
      "CNM_IMG_SPARE_VALID(3)":            return lsb_of(image_mask("spare_valid", 3));
      "CNM_IMG_COL_VALID":                 return lsb_of(image_mask("col_valid", 0));
      "CNM_IMG_COL_IDX_LSB":               return lsb_of(image_mask("col_idx", 0));
      "CNM_IMG_COL_FUSED":                 return lsb_of(image_mask("col_fused", 0));
      "CNM_IMG_COL_CAND":                  return lsb_of(image_mask("col_cand", 0));
      "CNM_IMG_RETIRED_LSB":               return lsb_of(image_mask("retired", 0));
      "CNM_IMG_SPIO_RETIRED":              return lsb_of(image_mask("spio_retired", 0));
      "CNM_ONL_CTRL":                      return online_reg(ONL_CTRL);
      "CNM_ONL_MASK(0)":                   return online_reg(ONL_MASK0);
      "CNM_ONL_MASK(3)":                   return online_reg(ONL_MASK0 + 5'd3);
      "CNM_ONL_INTERVAL":                  return online_reg(ONL_INTERVAL);
      "CNM_ONL_STARVE":                    return online_reg(ONL_STARVE);
      "CNM_ONL_RETRY":                     return online_reg(ONL_RETRY);
      "CNM_ONL_TIMEOUT":                   return online_reg(ONL_TIMEOUT);
      "CNM_ONL_STATUS":                    return online_reg(ONL_STATUS);
      "CNM_ONL_SLICES":                    return online_reg(ONL_SLICES);
      "CNM_ONL_COUNTS":                    return online_reg(ONL_COUNTS);
      "CNM_ONL_LOG_STATUS":                return online_reg(ONL_LOG_STATUS);
      "CNM_ONL_LOG":                       return online_reg(ONL_LOG);
      "CNM_ONL_INIT(0)":                   return online_reg(ONL_INIT0);
      "CNM_ONL_INIT(3)":                   return online_reg(ONL_INIT0 + 5'd3);
      "CNM_REC_CTRL":                      return recorder_reg(REC_CTRL);
      "CNM_REC_STATUS":                    return recorder_reg(REC_STATUS);
      "CNM_REC_FILTER":                    return recorder_reg(REC_FILTER);
      "CNM_REC_SET":                       return recorder_reg(REC_SET);
      "CNM_REC_TRIG_VAL":                  return recorder_reg(REC_TRIG_VAL);
      "CNM_REC_TRIG_MSK":                  return recorder_reg(REC_TRIG_MSK);
      "CNM_REC_PRE":                       return recorder_reg(REC_PRE);
      "CNM_REC_POST":                      return recorder_reg(REC_POST);
      "CNM_REC_COUNT":                     return recorder_reg(REC_COUNT);
      "CNM_REC_LOSS":                      return recorder_reg(REC_LOSS);
      "CNM_REC_SEQ":                       return recorder_reg(REC_SEQ);
      "CNM_REC_MISR":                      return recorder_reg(REC_MISR);
      "CNM_REC_RD_INDEX":                  return recorder_reg(REC_RD_INDEX);
      "CNM_REC_RD_LO":                     return recorder_reg(REC_RD_LO);
      "CNM_REC_RD_HI":                     return recorder_reg(REC_RD_HI);
      "CNM_REC_CTRL_ENABLE":               return bit_of(REC_CTRL_ENABLE);
      "CNM_REC_CTRL_TRIG_EN":              return bit_of(REC_CTRL_TRIG_EN);
      "CNM_REC_CTRL_TRIGGER":              return bit_of(REC_CTRL_TRIGGER);
      "CNM_REC_CTRL_FREEZE":               return bit_of(REC_CTRL_FREEZE);
      "CNM_REC_CTRL_RESTART":              return bit_of(REC_CTRL_RESTART);
      "CNM_REC_ST_FROZEN":                 return bit_of(REC_ST_FROZEN);
      "CNM_REC_ST_TRIGGERED":              return bit_of(REC_ST_TRIGGERED);
      "CNM_REC_ST_WRAPPED":                return bit_of(REC_ST_WRAPPED);
      "CNM_REC_ST_LOSS":                   return bit_of(REC_ST_LOSS);
      "CNM_REC_ST_WR_PTR_LSB":             return REC_ST_WR_PTR;
      "CNM_RECORD_SEQ_LSB":                return lsb_of(record_mask("seq"));
      "CNM_RECORD_DELTA_LSB":              return lsb_of(record_mask("delta"));
      "CNM_RECORD_COUNT_LSB":              return lsb_of(record_mask("count"));
      "CNM_RECORD_EVT_LSB":                return lsb_of(record_mask("evt"));
      "CNM_RECORD_LOSS":                   return lsb_of(record_mask("loss"));
      "CNM_EVT_OWN_LSB":                   return lsb_of(64'(event_mask("own")));
      "CNM_EVT_WAY_LSB":                   return lsb_of(64'(event_mask("way")));
      "CNM_EVT_SET_LSB":                   return lsb_of(64'(event_mask("set")));
      "CNM_EVT_KIND_LSB":                  return lsb_of(64'(event_mask("kind")));
      "CNM_EVT_BANK_LSB":                  return lsb_of(64'(event_mask("bank")));
      "CNM_LBIST_CTRL":                    return lbist_reg(LBIST_CTRL);
      "CNM_LBIST_SHIFT":                   return lbist_reg(LBIST_SHIFT);
      "CNM_LBIST_PATTERNS":                return lbist_reg(LBIST_PATTERNS);
      "CNM_LBIST_SEED":                    return lbist_reg(LBIST_SEED);
      "CNM_LBIST_MASK":                    return lbist_reg(LBIST_MASK);
      "CNM_LBIST_EXPECT":                  return lbist_reg(LBIST_EXPECT);
      "CNM_LBIST_SIG1":                    return lbist_reg(LBIST_SIG1);
      "CNM_LBIST_SIG2":                    return lbist_reg(LBIST_SIG2);
      "CNM_LBIST_STATUS":                  return lbist_reg(LBIST_STATUS);
      "CNM_LBIST_CTRL_CAPTURES_MASK":      return lbist_ctrl_mask("captures");
      "CNM_LBIST_CTRL_TP_EN":              return lbist_ctrl_mask("tp_en");
      "CNM_LBIST_CTRL_REPEAT":             return lbist_ctrl_mask("repeat");
      "CNM_LBIST_CTRL_DIV_LSB":            return lsb_of(64'(lbist_ctrl_mask("div")));
      "CNM_LBIST_CTRL_DIV_MASK":           return lbist_ctrl_mask("div");
      "CNM_LBIST_CTRL_DEAD_LSB":           return lsb_of(64'(lbist_ctrl_mask("dead")));
      "CNM_LBIST_CTRL_DEAD_MASK":          return lbist_ctrl_mask("dead");
      "CNM_LBIST_CTRL_RST_LEN_LSB":        return lsb_of(64'(lbist_ctrl_mask("rst_len")));
      "CNM_LBIST_CTRL_RST_LEN_MASK":       return lbist_ctrl_mask("rst_len");
      "CNM_LBIST_SHIFT_MASK":              return (1 << LBIST_SHIFT_W) - 1;
      "CNM_LBIST_SHIFT_MAX":               return LBIST_SHIFT_MAX;
      "CNM_LBIST_PATTERNS_MASK":           return (1 << LBIST_PATTERNS_W) - 1;
      "CNM_LBIST_ST_BUSY":                 return bit_of(LBIST_ST_BUSY);
      "CNM_LBIST_ST_DONE":                 return bit_of(LBIST_ST_DONE);
      "CNM_LBIST_ST_PASS":                 return bit_of(LBIST_ST_PASS);
      "CNM_LBIST_ST_FAIL":                 return bit_of(LBIST_ST_FAIL);
      "CNM_LBIST_ST_HARD":                 return bit_of(LBIST_ST_HARD);
      "CNM_LBIST_ST_UNSTABLE":             return bit_of(LBIST_ST_UNSTABLE);
      "CNM_LBIST_ST_REPEATED":             return bit_of(LBIST_ST_REPEATED);
      "CNM_LBIST_ST_POWERON":              return bit_of(LBIST_ST_POWERON);
      "CNM_REG_SPARE_MAP":                 return 4 * REG_SPARE_MAP;
      "CNM_ST_IN_USE_UNREP":               return bit_of(ST_IN_USE_UNREP);
      "CNM_NUM_ALL_ARRAYS":                return NUM_ALL_ARRAYS;
      "CNM_NUM_SPARE_ARRAYS":              return NUM_SPARE_ARRAYS;
      "CNM_SPARE_ID_BASE":                 return SPARE_ID_BASE;
      "CNM_IMG_MAP_BASE":                  return IMG_MAP_BASE;
      "CNM_IMG_MAP_WORD(3)":               return IMG_MAP_BASE + 3;
      "CNM_SPARE_MAP_LSB(1)":              return 8;
      "CNM_SPARE_MAP_LSB(3)":              return 24;
      "CNM_SPARE_MAP_WAY_MASK":            return spare_byte_mask("way");
      "CNM_SPARE_MAP_BANK":                return spare_byte_mask("bank");
      "CNM_SPARE_MAP_VALID":               return spare_byte_mask("valid");
      "CNM_SPARE_MAP_CAND":                return spare_byte_mask("cand");
      "CNM_SPARE_MAP_BAD":                 return spare_byte_mask("bad");
      "CNM_RES_REPLACED":                  return result_mask("replaced");
      "CNM_RES_SPARE_LSB":                 return lsb_of(64'(result_mask("spare")));
      "CNM_RES_SPARE_MASK":                return result_mask("spare");
      "CNM_RES_IN_USE":                    return result_mask("in_use");
      "CNM_IMG_MAP_WAY_LSB":               return lsb_of(map_mask("way"));
      "CNM_IMG_MAP_BANK":                  return lsb_of(map_mask("bank"));
      "CNM_IMG_MAP_VALID":                 return lsb_of(map_mask("valid"));
      "CNM_IMG_MAP_FUSED":                 return lsb_of(map_mask("fused"));
      "CNM_IMG_MAP_CAND":                  return lsb_of(map_mask("cand"));
      "CNM_IMG_MAP_BAD":                   return lsb_of(map_mask("bad"));
      "CNM_FUSE_REC_SEAL":                 return record_field("seal");
      "CNM_FUSE_REC_KIND_LSB":             return lsb_of(64'(record_field("kind")));
      "CNM_FUSE_REC_ID_LSB":               return lsb_of(64'(record_field("id")));
      "CNM_FUSE_REC_SPARE_LSB":            return lsb_of(64'(record_field("spare")));
      "CNM_FUSE_REC_ADDR_LSB":             return lsb_of(64'(record_field("addr")));
      "CNM_FUSE_REC_CRC_MASK":             return record_field("crc");
      "CNM_FUSE_REC_MAP_BAD":              return record_field("map_bad");
      "CNM_FUSE_KIND_MAP":                 return FREC_MAP;
      "CNM_FUSE_KIND_ROW":                 return FREC_ROW;
      "CNM_FUSE_KIND_COL":                 return FREC_COL;
      "CNM_FUSE_KIND_RETIRE":              return FREC_RETIRE;
      "CNM_ONL_MIGRATE":                   return online_reg(ONL_MIGRATE);
      "CNM_ONL_ST_STATE_MASK":             return (1 << $bits(onl_state_e)) - 1;
      "CNM_ONL_STATE_SPARE_TEST":          return ONL_SPARE;
      "CNM_ONL_STATE_COPY":                return ONL_COPY;
      "CNM_ONL_STATE_SWITCH":              return ONL_SWITCH;
      "CNM_ONL_STATE_MAP_READ":            return ONL_MAP;
      // ONL_LOG positions as the online registers give them, widths from the package
      "CNM_ONL_LOG_VALID":                 return bit_of(31);
      "CNM_ONL_LOG_KIND_LSB":              return 24;
      "CNM_ONL_LOG_KIND_MASK":             return ((1 << $bits(log_kind_e)) - 1) << 24;
      "CNM_ONL_LOG_ARRAY_LSB":             return 16;
      "CNM_ONL_LOG_ADDR_MASK":             return (1 << ROW_W) - 1;
      "CNM_ONL_LOG_NOT_INIT":              return LOG_NOT_INIT;
      "CNM_ONL_LOG_TRANSIENT":             return LOG_TRANSIENT;
      "CNM_ONL_LOG_UNLOCATED":             return LOG_UNLOCATED;
      "CNM_ONL_LOG_LOCK_TIMEOUT":          return LOG_LOCK_TIMEOUT;
      "CNM_ONL_LOG_UNREPAIRABLE":          return LOG_UNREPAIRABLE;
      "CNM_ONL_LOG_REPAIRED":              return LOG_REPAIRED;
      "CNM_ONL_LOG_MIGRATED":              return LOG_MIGRATED;
      "CNM_ONL_LOG_SPARE_BAD":             return LOG_SPARE_BAD;
      "CNM_ONL_LOG_MIGRATE_REFUSED":       return LOG_MIGRATE_REFUSED;
      "CNM_ONL_LOG_MIGRATE_STOPPED":       return LOG_MIGRATE_STOPPED;
      // ONL_MIGRATE: the write takes the command's fields, a read shows the
      // busy bit, the step and the last command from bit 4 up
      "CNM_ONL_MIGRATE_WAY_LSB":           return lsb_of(64'(migrate_cmd_mask("way")));
      "CNM_ONL_MIGRATE_BANK_LSB":          return lsb_of(64'(migrate_cmd_mask("bank")));
      "CNM_ONL_MIGRATE_BUSY":              return bit_of(0);
      "CNM_ONL_MIGRATE_STEP_LSB":          return 1;
      "CNM_ONL_MIGRATE_STEP_MASK":         return 32'h6;
      "CNM_ONL_MIGRATE_LAST_WAY_LSB":      return 4;
      "CNM_ONL_MIGRATE_LAST_BANK_LSB":     return 4 + WAY_W;
      default: begin
        found = 1'b0;
        return 0;
      end
    endcase
  endfunction

  // Names the header must hold, so that a macro dropped from it is caught
  string required[$] = '{
    "CNM_REG_ID", "CNM_REG_CTRL", "CNM_REG_STATUS", "CNM_REG_BUDGET", "CNM_REG_ALGO",
    "CNM_REG_BGSEL", "CNM_REG_RANGE", "CNM_REG_POWERON", "CNM_REG_FUSE", "CNM_REG_SEL",
    "CNM_REG_RESULT", "CNM_REG_IMAGE_LO", "CNM_REG_IMAGE_HI", "CNM_REG_ELEM(0)",
    "CNM_REG_IRQ_STATUS", "CNM_REG_IRQ_ENABLE", "CNM_REG_ONL_BASE", "CNM_REG_REC_BASE",
    "CNM_ST_CMD_ERR", "CNM_IRQ_REC_FROZEN", "CNM_NUM_IRQ", "CNM_ELEM_PAUSE_LEN_LSB",
    "CNM_RES_FAIL_COUNT_LSB", "CNM_IMG_SPIO_RETIRED", "CNM_ONL_CTRL", "CNM_ONL_LOG",
    "CNM_REC_CTRL", "CNM_REC_RD_HI", "CNM_RECORD_LOSS", "CNM_EVT_BANK_LSB", "CNM_REG_LBIST_BASE",
    "CNM_CTRL_LBIST", "CNM_IRQ_LBIST_DONE", "CNM_LBIST_CTRL", "CNM_LBIST_STATUS",
    "CNM_LBIST_CTRL_RST_LEN_MASK", "CNM_LBIST_ST_POWERON", "CNM_REG_SPARE_MAP", "CNM_ST_IN_USE_UNREP",
    "CNM_SPARE_MAP_BAD", "CNM_RES_IN_USE", "CNM_RES_SPARE_MASK", "CNM_IMG_MAP_BAD", "CNM_FUSE_KIND_MAP",
    "CNM_FUSE_REC_MAP_BAD", "CNM_ONL_MIGRATE", "CNM_ONL_LOG_KIND_MASK", "CNM_ONL_LOG_MIGRATE_STOPPED",
    "CNM_ONL_STATE_SWITCH", "CNM_ONL_MIGRATE_LAST_BANK_LSB", "CNM_REG_RET_PAUSE", "CNM_REG_RET_LEVEL",
    "CNM_REG_RET_TIMEOUT", "CNM_REG_RET_STATUS", "CNM_ST_RET_ERR", "CNM_IRQ_RET_ERR", "CNM_ALG_RETENTION",
    "CNM_ELEM_LV", "CNM_RET_ST_CAUSE_MASK", "CNM_RET_CAUSE_SPURIOUS"
  };

  initial begin
    string name;
    int unsigned value;
    int unsigned want;
    bit found;
    bit seen[string];

    for (int i = 0; i < cnm_header_count(); i++) begin
      name  = cnm_header_name(i);
      value = cnm_header_value(i);
      want  = expected(name, found);
      seen[name] = 1'b1;
      if (!found) begin
        $display("FAIL header name %s has no package value to compare", name);
        errors++;
      end else if (value != want) begin
        $display("FAIL %s is 0x%0h in the header, 0x%0h in the package", name, value, want);
        errors++;
      end
      checked++;
    end

    foreach (required[i]) begin
      if (!seen.exists(required[i])) begin
        $display("FAIL %s missing from the header", required[i]);
        errors++;
      end
    end

    if (checked < 100) begin
      $display("FAIL only %0d header values compared", checked);
      errors++;
    end

    if (errors == 0) begin
      $display("%0d header values equal to the package", checked);
      $display("PASS regs_header");
    end
    $finish;
  end

endmodule
