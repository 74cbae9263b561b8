// Shared types, geometry and codes of the Cornettin-MBIST subsystem
package cnm_pkg;

  // Build selection
  localparam int unsigned BUILD_FACTORY = 0;
  localparam int unsigned BUILD_FIELD = 1;

  // Cache organisation
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned TAGS_PER_BANK = 4;
  localparam int unsigned SFS_PER_BANK = 2;
  localparam int unsigned NUM_DAT_ARRAYS = NUM_BANKS * NUM_WAYS;  // 128
  localparam int unsigned NUM_TAG_ARRAYS = NUM_BANKS * TAGS_PER_BANK;  // 32
  localparam int unsigned NUM_SF_ARRAYS = NUM_BANKS * SFS_PER_BANK;  // 16
  localparam int unsigned NUM_ARRAYS = NUM_DAT_ARRAYS + NUM_TAG_ARRAYS + NUM_SF_ARRAYS;
  localparam int unsigned TAG_ID_BASE = NUM_DAT_ARRAYS;  // 128
  localparam int unsigned SF_ID_BASE = NUM_DAT_ARRAYS + NUM_TAG_ARRAYS;  // 160
  localparam int unsigned ARRAY_ID_W = 8;

  // Shared spare arrays: spare p (id 176 + p) serves banks 2p and 2p + 1 and
  // is tested through bank 2p. Image words 180 to 183 hold the four maps.
  localparam int unsigned NUM_SPARE_ARRAYS = NUM_BANKS / 2;
  localparam int unsigned PAIR_W = $clog2(NUM_SPARE_ARRAYS);
  localparam int unsigned SPARE_ID_BASE = NUM_ARRAYS;  // 176
  localparam int unsigned NUM_ALL_ARRAYS = NUM_ARRAYS + NUM_SPARE_ARRAYS;  // 180
  localparam int unsigned IMG_MAP_BASE = NUM_ALL_ARRAYS;  // 180
  localparam int unsigned NUM_IMG_WORDS = IMG_MAP_BASE + NUM_SPARE_ARRAYS;  // 184

  // Fail lanes. Each bank has four compare slots and slot k of bank b is
  // lane b*4 + k. It serves data ways k, k+4, k+8, k+12, tag array k and
  // snoop-filter array k of the bank.
  localparam int unsigned NUM_LANES = 32;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned SLOTS_PER_BANK = 4;
  localparam int unsigned SLOT_W = 2;

  // Array geometry (logical, then physical with spares)
  localparam int unsigned NUM_SPARE_ROWS = 4;
  localparam int unsigned SPARE_W = 2;

  localparam int unsigned DAT_ROWS = 512;
  localparam int unsigned DAT_BITS = 128;
  localparam int unsigned TAG_ROWS = 128;
  localparam int unsigned TAG_BITS = 104;
  localparam int unsigned TAG_WAY_BITS = 26;
  localparam int unsigned SF_ROWS = 128;
  localparam int unsigned SF_BITS = 60;

  localparam int unsigned DAT_PHYS_ROWS = DAT_ROWS + NUM_SPARE_ROWS;  // 516
  localparam int unsigned DAT_PHYS_BITS = DAT_BITS + 1;  // 129
  localparam int unsigned TAG_PHYS_ROWS = TAG_ROWS + NUM_SPARE_ROWS;  // 132
  localparam int unsigned TAG_PHYS_BITS = TAG_BITS + 1;  // 105
  localparam int unsigned SF_PHYS_ROWS = SF_ROWS + NUM_SPARE_ROWS;  // 132
  localparam int unsigned SF_PHYS_BITS = SF_BITS + 1;  // 61

  localparam int unsigned MAX_PHYS_BITS = DAT_PHYS_BITS;
  localparam int unsigned PHYS_ADDR_W = 10;  // physical word address, 0 to 515
  localparam int unsigned ROW_W = 9;  // logical word address of a data array
  localparam int unsigned SET_W = 7;  // logical word address of a tag or snoop-filter array
  localparam int unsigned WAY_W = 4;
  localparam int unsigned BIT_IDX_W = 7;  // main bit index 0 to 127, the spare I/O has its own flag

  // Column field of the physical address, used by row-fast ordering
  localparam int unsigned DAT_COL_W = 2;

  // Array types
  typedef enum logic [1:0] {
    ARR_DAT = 2'd0,
    ARR_TAG = 2'd1,
    ARR_SF  = 2'd2,
    ARR_SPARE = 2'd3
  } arr_type_e;

  function automatic arr_type_e array_type(input logic [ARRAY_ID_W-1:0] id);
    if (int'(id) < TAG_ID_BASE) return ARR_DAT;
    if (int'(id) < SF_ID_BASE) return ARR_TAG;
    if (int'(id) < SPARE_ID_BASE) return ARR_SF;
    return ARR_SPARE;
  endfunction

  // Lane of an array: bank*4 + (way mod 4), bank*4 + t or bank*4 + s. Tag ids
  // are 128 + bank*4 + t and snoop-filter ids 160 + bank*2 + s.
  function automatic logic [LANE_W-1:0] array_lane(input logic [ARRAY_ID_W-1:0] id);
    case (array_type(id))
      ARR_DAT: return {id[6:4], id[1:0]};
      ARR_TAG: return id[LANE_W-1:0];
      ARR_SPARE: return {id[PAIR_W-1:0], 3'b000};
      default: return {id[3:1], 1'b0, id[0]};
    endcase
  endfunction

  // Session order: the array at position p of a type. Any 32 consecutive
  // data positions occupy 32 distinct lanes. Data position p is bank
  // (p mod 32)/4, way 4*(p/32) + p mod 4. Tag and snoop-filter positions
  // follow id order.
  function automatic logic [ARRAY_ID_W-1:0] session_array(input arr_type_e t,
                                                          input logic [ARRAY_ID_W-1:0] p);
    case (t)
      ARR_DAT: return {1'b0, p[4:2], p[6:5], p[1:0]};
      ARR_TAG: return ARRAY_ID_W'(TAG_ID_BASE) + p;
      ARR_SPARE: return ARRAY_ID_W'(SPARE_ID_BASE) + p;
      default: return ARRAY_ID_W'(SF_ID_BASE) + p;
    endcase
  endfunction

  // Inverse of session_array: position of an array within its type
  function automatic logic [ARRAY_ID_W-1:0] session_position(input logic [ARRAY_ID_W-1:0] id);
    case (array_type(id))
      ARR_DAT: return {1'b0, id[3:2], id[6:4], id[1:0]};
      ARR_TAG: return id - ARRAY_ID_W'(TAG_ID_BASE);
      ARR_SPARE: return id - ARRAY_ID_W'(SPARE_ID_BASE);
      default: return id - ARRAY_ID_W'(SF_ID_BASE);
    endcase
  endfunction

  function automatic int unsigned phys_rows(input arr_type_e t);
    case (t)
      ARR_DAT, ARR_SPARE: return DAT_PHYS_ROWS;
      ARR_TAG: return TAG_PHYS_ROWS;
      default: return SF_PHYS_ROWS;
    endcase
  endfunction

  function automatic int unsigned phys_bits(input arr_type_e t);
    case (t)
      ARR_DAT, ARR_SPARE: return DAT_PHYS_BITS;
      ARR_TAG: return TAG_PHYS_BITS;
      default: return SF_PHYS_BITS;
    endcase
  endfunction

  // Backgrounds: bit j of the word at physical address a, before polarity
  //   BG_SOLID      0
  //   BG_CHECKER    j[0] ^ a[0]
  //   BG_ROW_STRIPE row field bit 0 (a[2] for data, a[0] otherwise)
  //   BG_COL_STRIPE j[0]
  //   BG_INTRA + k  bit k of j, k = 0 to ceil(log2 W)
  localparam int unsigned BG_W = 4;
  localparam logic [BG_W-1:0] BG_SOLID = 4'd0;
  localparam logic [BG_W-1:0] BG_CHECKER = 4'd1;
  localparam logic [BG_W-1:0] BG_ROW_STRIPE = 4'd2;
  localparam logic [BG_W-1:0] BG_COL_STRIPE = 4'd3;
  localparam logic [BG_W-1:0] BG_INTRA = 4'd4;
  localparam int unsigned NUM_BG = 13;  // codes 0 to 12

  // Number of intra-word backgrounds of a type, ceil(log2 W) + 1
  function automatic int unsigned num_intra_bg(input arr_type_e t);
    case (t)
      ARR_DAT, ARR_SPARE: return 9;
      ARR_TAG: return 8;
      default: return 7;
    endcase
  endfunction

  // March operations: {write, value}
  typedef enum logic [1:0] {
    OP_R0 = 2'b00,
    OP_R1 = 2'b01,
    OP_W0 = 2'b10,
    OP_W1 = 2'b11
  } march_op_e;

  typedef enum logic [1:0] {
    DIR_UP     = 2'd0,
    DIR_DOWN   = 2'd1,
    DIR_EITHER = 2'd2
  } march_dir_e;

  localparam int unsigned MAX_ELEMS = 16;
  localparam int unsigned MAX_OPS = 6;
  localparam int unsigned PAUSE_W = 14;

  // Element table entry, also the layout of the ELEM registers
  typedef struct packed {
    logic [PAUSE_W-1:0] pause_len;  // [31:18] cycles of a pause element
    march_op_e [MAX_OPS-1:0] ops;  // [17:6] op i at [7+2i:6+2i]
    logic pause;  // [5]
    march_dir_e dir;  // [4:3]
    logic [2:0] num_ops;  // [2:0] 1 to 6
  } march_elem_t;

  // A pause element with bit 6, the low bit of op 0, set is a low-voltage
  // pause of RET_PAUSE cycles instead of its own pause length
  localparam int unsigned ELEM_LV_BIT = 6;

  // Algorithm selection
  typedef enum logic [2:0] {
    ALG_MATS_PLUS = 3'd0,
    ALG_MARCH_X   = 3'd1,
    ALG_MARCH_CM  = 3'd2,
    ALG_MARCH_B   = 3'd3,
    ALG_RETENTION = 3'd4,  // up(w0), LV pause, up(r0,w1), LV pause, up(r1)
    ALG_INIT      = 3'd5,  // one write element, the initialization sweep
    ALG_TABLE     = 3'd7
  } march_alg_e;

  // One test operation, broadcast from the March engine to the bank ports
  typedef struct packed {
    logic valid;
    logic write;
    logic value;  // data polarity: 1 writes or expects the inverted background
    logic cmp;  // compare enable, clear for reads of words not yet written in the run
    logic [BG_W-1:0] bg;
    logic [PHYS_ADDR_W-1:0] addr;
  } test_op_t;

  // Pipeline from the engine's op register to the lane report at the core
  // (bank op register, macro, compare stage 1, compare stage 2, bank lane
  // register, core lane register)
  localparam int unsigned LANE_LATENCY = 6;

  // Fail report of one collar, one per compared read
  typedef struct packed {
    logic fail;  // a main bit failed
    logic multi;  // two or more main bits failed
    logic [BIT_IDX_W-1:0] idx;  // lowest failing main bit
    logic spio;  // the spare I/O bit failed
  } fail_rpt_t;

  // Session activation bus: clear, then one array id per cycle
  typedef struct packed {
    logic clear;
    logic valid;
    logic [ARRAY_ID_W-1:0] id;
  } act_cmd_t;

  // Functional port bundles of one bank
  typedef struct packed {
    logic valid;
    logic write;
    logic [WAY_W-1:0] way;
    logic [ROW_W-1:0] addr;  // {set, word}
    logic [DAT_BITS-1:0] wdata;
  } dat_req_t;

  typedef struct packed {
    logic valid;
    logic [TAGS_PER_BANK-1:0] wstrb;
    logic [SET_W-1:0] set;
    logic [TAG_BITS-1:0] wdata;
  } tag_req_t;

  typedef struct packed {
    logic valid;
    logic [SFS_PER_BANK-1:0] wstrb;
    logic [SET_W-1:0] set;
    logic [SF_BITS-1:0] wdata;
  } sf_req_t;

  typedef logic [DAT_BITS-1:0] dat_rdata_t;
  typedef logic [TAGS_PER_BANK-1:0][TAG_BITS-1:0] tag_rdata_t;
  typedef logic [SFS_PER_BANK-1:0][SF_BITS-1:0] sf_rdata_t;

  // Repair register of one collar, also one segment of the serial chain.
  // Tag and snoop-filter collars use the low SET_W bits of the row.
  typedef struct packed {
    logic valid;
    logic retired;
    logic [ROW_W-1:0] row;
  } spare_entry_t;

  typedef struct packed {
    logic valid;
    logic [BIT_IDX_W-1:0] idx;  // failing I/O shifted out
  } col_entry_t;

  typedef struct packed {
    spare_entry_t [NUM_SPARE_ROWS-1:0] spare;
    col_entry_t col;
  } repair_reg_t;

  localparam int unsigned DAT_CHAIN_BITS = NUM_SPARE_ROWS * (2 + ROW_W) + 1 + BIT_IDX_W;  // 52

  // Map of a spare array, above the repair register in the spare collar's
  // chain segment. bank selects bank 2p + bank of pair p.
  typedef struct packed {
    logic valid;
    logic bank;
    logic [WAY_W-1:0] way;
  } spare_map_t;

  localparam int unsigned SPARE_MAP_W = 2 + WAY_W;  // 6
  localparam int unsigned SPARE_CHAIN_BITS = SPARE_MAP_W + DAT_CHAIN_BITS;  // 58
  localparam int unsigned NARROW_CHAIN_BITS = NUM_SPARE_ROWS * (2 + SET_W) + 1 + BIT_IDX_W;  // 44

  // Repair image entry, one per array
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic fused;
    logic cand;  // fuse candidate
  } img_spare_t;

  typedef struct packed {
    logic valid;
    logic [BIT_IDX_W-1:0] idx;
    logic fused;
    logic cand;
  } img_col_t;

  typedef struct packed {
    logic reserved;  // [63]
    logic spio_retired;  // [62]
    logic [NUM_SPARE_ROWS-1:0] retired;  // [61:58]
    img_col_t col;  // [57:48]
    img_spare_t [NUM_SPARE_ROWS-1:0] spare;  // spare i at [12i+11:12i]
  } img_entry_t;

  localparam int unsigned IMG_W = 64;

  // A retired spare row with valid 0 keeps its retire record's address in
  // row: this bit set means it failed only in main column row[6:0]
  localparam int unsigned RETIRE_COL_BIT = BIT_IDX_W;

  // Map entry of spare array p, image word IMG_MAP_BASE + p
  typedef struct packed {
    logic [IMG_W-10:0] reserved;  // [63:9]
    logic bad;  // [8] the spare array is never used
    logic cand;  // [7] fuse candidate (map, or bad when bad is set)
    logic fused;  // [6] the map comes from a fuse record
    spare_map_t map;  // [5:0]
  } img_map_t;

  // Result file entry, one per array
  typedef struct packed {
    logic [3:0] reserved;  // [31:28]
    logic in_use;  // [27] spare array: mapped to a data array
    logic [PAIR_W-1:0] spare;  // [26:25] data array: the spare array that replaces it
    logic replaced;  // [24] data array: mapped out to its pair's spare array
    logic [7:0] fail_count;  // [23:16] saturating
    logic hard;  // [15] a fuse candidate was added
    logic spio_bad;  // [14]
    logic [NUM_SPARE_ROWS-1:0] spare_bad;  // [13:10]
    logic spio_used;  // [9]
    logic [2:0] rows_used;  // [8:6]
    logic repaired;  // [5]
    logic overflow;  // [4] a run of the array overflowed its lane
    logic transient;  // [3]
    logic unrepairable;  // [2]
    logic failed;  // [1]
    logic tested;  // [0]
  } result_t;

  localparam int unsigned RESULT_W = 32;

  // Fuse records
  localparam int unsigned NUM_FUSE_RECORDS = 128;
  localparam int unsigned FUSE_ADDR_W = 7;
  localparam int unsigned FUSE_BIT_W = 5;

  typedef enum logic [1:0] {
    FREC_MAP    = 2'd0,
    FREC_ROW    = 2'd1,
    FREC_COL    = 2'd2,
    FREC_RETIRE = 2'd3
  } fuse_kind_e;

  typedef struct packed {
    logic seal;  // [31] programmed last
    fuse_kind_e kind;  // [30:29]
    logic [ARRAY_ID_W-1:0] id;  // [28:21]
    logic [SPARE_W-1:0] spare;  // [20:19]
    logic [ROW_W-1:0] addr;  // [18:10] row or column, retire: [8] selects the spare I/O, map: [8] marks bad
    logic [1:0] reserved;  // [9:8]
    logic [7:0] crc;  // [7:0] over bits 30 down to 8
  } fuse_rec_t;

  // x^8 + x^2 + x + 1 in the signature unit's tap form (bit k-1 for x^k)
  localparam logic [7:0] FUSE_CRC_POLY = 8'h83;
  localparam logic [7:0] FUSE_CRC_INIT = 8'hFF;

  // eFuse digital interface
  typedef struct packed {
    logic req;  // one-cycle request, only while busy is low
    logic prog;  // 1 programs one bit, 0 reads a word
    logic [FUSE_ADDR_W-1:0] addr;
    logic [FUSE_BIT_W-1:0] bit_sel;
  } efuse_req_t;

  typedef struct packed {
    logic busy;
    logic [31:0] rdata;
  } efuse_rsp_t;


  // Repair image port, one per user of the image
  typedef struct packed {
    logic valid;  // held until gnt
    logic write;
    logic [ARRAY_ID_W-1:0] id;
    logic [IMG_W-1:0] wdata;
  } img_req_t;

  typedef struct packed {
    logic gnt;  // the request is taken in this cycle
    logic rvalid;  // read data, IMG_RD_LATENCY cycles after the grant of a read
    logic [IMG_W-1:0] rdata;
  } img_rsp_t;

  localparam int unsigned IMG_RD_LATENCY = 2;

  // Result file ports
  typedef struct packed {
    logic valid;
    logic [ARRAY_ID_W-1:0] id;
    logic [RESULT_W-1:0] data;
  } res_wr_t;

  typedef struct packed {
    logic valid;  // held until rvalid
    logic [ARRAY_ID_W-1:0] id;
  } res_rd_t;

  // Serial repair chain: data segments of banks 0 to 7, then tag segments,
  // then snoop-filter segments, one pipeline flop between segments
  localparam int unsigned BANK_DAT_CHAIN_BITS = NUM_WAYS * DAT_CHAIN_BITS;
  localparam int unsigned BANK_TAG_CHAIN_BITS = TAGS_PER_BANK * NARROW_CHAIN_BITS;
  localparam int unsigned BANK_SF_CHAIN_BITS = SFS_PER_BANK * NARROW_CHAIN_BITS;
  // Spare-array segments follow the snoop-filter segments, spare 0 first.
  localparam int unsigned NUM_CHAIN_STAGES = 3 * NUM_BANKS + NUM_SPARE_ARRAYS - 1;
  localparam int unsigned CHAIN_LEN = NUM_BANKS *
      (BANK_DAT_CHAIN_BITS + BANK_TAG_CHAIN_BITS + BANK_SF_CHAIN_BITS) +
      NUM_SPARE_ARRAYS * SPARE_CHAIN_BITS + NUM_CHAIN_STAGES;

  // Register bus on clk, one access at a time
  localparam int unsigned REG_ADDR_W = 12;

  typedef struct packed {
    logic valid;  // held until ack
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic ack;  // one cycle
    logic err;
    logic [31:0] rdata;
  } reg_rsp_t;

  // Register addresses (word addresses)
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h001;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h002;
  localparam logic [REG_ADDR_W-1:0] REG_BUDGET = 12'h003;
  localparam logic [REG_ADDR_W-1:0] REG_ALGO = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_BGSEL = 12'h005;
  localparam logic [REG_ADDR_W-1:0] REG_RANGE = 12'h006;
  localparam logic [REG_ADDR_W-1:0] REG_POWERON = 12'h007;
  localparam logic [REG_ADDR_W-1:0] REG_FUSE = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_SEL = 12'h009;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT = 12'h00A;
  localparam logic [REG_ADDR_W-1:0] REG_IMAGE_LO = 12'h00B;
  localparam logic [REG_ADDR_W-1:0] REG_IMAGE_HI = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_SPARE_MAP = 12'h00D;
  localparam logic [REG_ADDR_W-1:0] REG_ELEM0 = 12'h010;  // to 0x01F
  localparam logic [REG_ADDR_W-1:0] REG_RET_PAUSE = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_RET_LEVEL = 12'h0A1;  // field build
  localparam logic [REG_ADDR_W-1:0] REG_RET_TIMEOUT = 12'h0A2;  // field build
  localparam logic [REG_ADDR_W-1:0] REG_RET_STATUS = 12'h0A3;  // field build

  localparam logic [31:0] REG_ID_VALUE = 32'hC0A7_0100;

  // CTRL bits (commands self-clear)
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_FUSE_PROG = 1;
  localparam int unsigned CTRL_RELOAD = 2;
  localparam int unsigned CTRL_LBIST = 3;

  // STATUS bits (sticky bits are cleared by writing 1)
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_FUNC_READY = 1;
  localparam int unsigned ST_POWERON_DONE = 2;
  localparam int unsigned ST_RUN_DONE = 3;  // sticky
  localparam int unsigned ST_UNREPAIRABLE = 4;  // sticky
  localparam int unsigned ST_TRANSIENT = 5;  // sticky
  localparam int unsigned ST_CHAIN_ERR = 6;  // sticky
  localparam int unsigned ST_FUSE_BUSY = 7;
  localparam int unsigned ST_FUSE_DONE = 8;  // sticky
  localparam int unsigned ST_FUSE_ERR = 9;  // sticky
  localparam int unsigned ST_FUSE_FULL = 10;  // sticky
  localparam int unsigned ST_PORT_ERR = 11;  // sticky
  localparam int unsigned ST_CMD_ERR = 12;  // sticky
  localparam int unsigned ST_IN_USE_UNREP = 13;  // sticky
  localparam int unsigned ST_RET_ERR = 14;  // sticky, field build

  // Fields of BUDGET, ALGO, RANGE and FUSE
  localparam int unsigned BUDGET_FIELD_W = 6;
  localparam int unsigned BUDGET_LIMIT = 32;
  localparam int unsigned ALGO_ALG_LSB = 0;
  localparam int unsigned ALGO_ROW_FAST_BIT = 3;
  localparam int unsigned ALGO_NUM_ELEMS_LSB = 4;
  localparam int unsigned ALGO_NUM_ELEMS_W = 5;
  localparam int unsigned RANGE_FIRST_LSB = 0;
  localparam int unsigned RANGE_LAST_LSB = 8;
  localparam int unsigned FUSE_USED_LSB = 0;
  localparam int unsigned FUSE_BAD_LSB = 8;

  // TAP
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REGACC = 4'h8;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [31:0] TAP_IDCODE = 32'h10CB_0001;

  // Register-access data register: {status, write, addr, data}
  localparam int unsigned TAP_STATUS_W = 3;
  localparam int unsigned REGACC_DR_W = TAP_STATUS_W + 1 + REG_ADDR_W + 32;  // 48
  localparam int unsigned TAP_ST_DONE = 0;  // the previous access completed
  localparam int unsigned TAP_ST_BUSY = 1;  // the previous access is still in flight
  localparam int unsigned TAP_ST_ERR = 2;  // the previous access was refused

  // Field build: register blocks of the field units. The register file
  // forwards accesses in a unit's block to that unit's own register port
  // (reg_req_t and reg_rsp_t, one access at a time).
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;  // W1C
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h021;
  localparam logic [REG_ADDR_W-1:0] REG_ONL_BASE = 12'h040;  // online engine, 0x040 to 0x05F
  localparam logic [REG_ADDR_W-1:0] REG_REC_BASE = 12'h060;  // recorder, 0x060 to 0x07F
  localparam logic [REG_ADDR_W-1:0] REG_LBIST_BASE = 12'h080;  // logic BIST, both builds
  localparam int unsigned UNIT_REG_W = 5;  // word offset within a unit's block

  // Interrupt sources, bit of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_POWERON_DONE = 0;
  localparam int unsigned IRQ_RUN_DONE = 1;
  localparam int unsigned IRQ_UNREPAIRABLE = 2;
  localparam int unsigned IRQ_CHAIN_ERR = 3;
  localparam int unsigned IRQ_FUSE_DONE = 4;
  localparam int unsigned IRQ_FUSE_ERR = 5;
  localparam int unsigned IRQ_PORT_ERR = 6;
  localparam int unsigned IRQ_CMD_ERR = 7;
  localparam int unsigned IRQ_ONL_REPAIR = 8;  // an online soft repair was loaded
  localparam int unsigned IRQ_ONL_ERROR = 9;  // an online log entry was written
  localparam int unsigned IRQ_REC_TRIGGER = 10;  // the recorder triggered
  localparam int unsigned IRQ_REC_FROZEN = 11;  // the recorder froze
  localparam int unsigned IRQ_LBIST_DONE = 12;  // a logic BIST session ended
  localparam int unsigned IRQ_RET_ERR = 13;  // a supply handshake error
  localparam int unsigned NUM_IRQ = 14;

  // APB4 slave, byte addresses of the word registers
  localparam int unsigned APB_ADDR_W = REG_ADDR_W + 2;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0] pprot;
    logic [3:0] pstrb;
    logic [31:0] pwdata;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic pslverr;
    logic [31:0] prdata;
  } apb_rsp_t;

  // Way lock of one bank, between the online engine and the cache controller
  typedef struct packed {
    logic req;  // held until released
    logic [WAY_W-1:0] way;  // stable while req is high
  } lock_req_t;

  // Coherence event of one bank, one per cycle, never stalled
  localparam int unsigned EVT_TYPE_W = 3;
  localparam int unsigned EVT_OWN_W = 2;

  typedef struct packed {
    logic valid;
    logic [EVT_TYPE_W-1:0] kind;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [EVT_OWN_W-1:0] own;  // ownership change, 0 none
  } coh_evt_t;

  // One-cycle repair entry load of a data collar (online soft repair). It
  // sets spare entry `spare` of bank `bank`, way `way` to `row` and, with
  // `clear`, clears entry `clear_spare` of the same collar in the same cycle.
  typedef struct packed {
    logic valid;
    logic [$clog2(NUM_BANKS)-1:0] bank;
    logic [WAY_W-1:0] way;
    logic [SPARE_W-1:0] spare;
    logic [ROW_W-1:0] row;
    logic clear;
    logic [SPARE_W-1:0] clear_spare;
    logic to_spare;  // the spare entries above go to the spare array of the bank's pair
    logic map_load;  // the map of the bank's pair is set to map
    spare_map_t map;
  } entry_load_t;

  // Low-voltage retention screening. The power controller's acknowledge
  // reaches the synchronized flop within RET_ACK_MAX cycles of a request.
  localparam int unsigned RET_LEVEL_W = 2;
  localparam int unsigned RET_ACK_MAX = 64;
  localparam int unsigned RET_COUNT_W = 24;
  localparam int unsigned RET_PRESCALE_W = 2;  // pause unit of 1, 16, 256 or 4,096 cycles
  localparam int unsigned RET_TIMEOUT_W = 24;
  localparam int unsigned RET_DRAIN = 6;  // cycles from the last array access to the request

  // RET_PAUSE fields
  typedef struct packed {
    logic [RET_PRESCALE_W-1:0] prescale;  // [25:24]
    logic [RET_COUNT_W-1:0] count;  // [23:0]
  } ret_pause_t;

  localparam int unsigned RET_PAUSE_W = RET_PRESCALE_W + RET_COUNT_W;
  localparam logic [RET_COUNT_W-1:0] RET_PAUSE_RESET = RET_COUNT_W'(400);
  localparam logic [RET_TIMEOUT_W-1:0] RET_TIMEOUT_RESET = RET_TIMEOUT_W'(65536);
  localparam logic [RET_TIMEOUT_W-1:0] RET_TIMEOUT_MIN = RET_TIMEOUT_W'(RET_ACK_MAX);

  // RET_STATUS cause of the last handshake error
  typedef enum logic [2:0] {
    RET_CAUSE_NONE     = 3'd0,
    RET_CAUSE_RISE     = 3'd1,  // the acknowledge did not rise in time
    RET_CAUSE_FALL     = 3'd2,  // the acknowledge did not fall in time
    RET_CAUSE_WITHDRAW = 3'd3,  // the acknowledge fell under a high request
    RET_CAUSE_SPURIOUS = 3'd4   // the acknowledge rose unasked
  } ret_cause_e;

  localparam logic [ARRAY_ID_W-1:0] RET_NO_ARRAY = 8'hFF;

  // Logic BIST of the cache controller: 32 scan paths, PRPG and MISR on the
  // signature unit's polynomial x^32 + x^22 + x^2 + x + 1
  localparam int unsigned NUM_SCAN_PATHS = 32;
  localparam int unsigned LBIST_W = 32;
  localparam logic [LBIST_W-1:0] LBIST_POLY = 32'h8020_0003;

  // Word offsets in the logic BIST block
  localparam logic [UNIT_REG_W-1:0] LBIST_CTRL = 5'h00;
  localparam logic [UNIT_REG_W-1:0] LBIST_SHIFT = 5'h01;
  localparam logic [UNIT_REG_W-1:0] LBIST_PATTERNS = 5'h02;
  localparam logic [UNIT_REG_W-1:0] LBIST_SEED = 5'h03;
  localparam logic [UNIT_REG_W-1:0] LBIST_MASK = 5'h04;
  localparam logic [UNIT_REG_W-1:0] LBIST_EXPECT = 5'h05;
  localparam logic [UNIT_REG_W-1:0] LBIST_SIG1 = 5'h06;
  localparam logic [UNIT_REG_W-1:0] LBIST_SIG2 = 5'h07;
  localparam logic [UNIT_REG_W-1:0] LBIST_STATUS = 5'h08;

  // Setting widths and limits
  localparam int unsigned LBIST_SHIFT_W = 11;
  localparam int unsigned LBIST_SHIFT_MAX = 1024;
  localparam int unsigned LBIST_PATTERNS_W = 16;
  localparam int unsigned LBIST_DEAD_W = 4;
  localparam int unsigned LBIST_RST_LEN_W = 8;
  localparam int unsigned LBIST_RST_LEN_MIN = 2;

  // Power-on settings the top modules take when the integrator gives none
  localparam logic [LBIST_W-1:0] LBIST_DEFAULT_SEED = LBIST_W'(1);
  localparam int unsigned LBIST_DEFAULT_PATTERNS = 256;
  localparam int unsigned LBIST_DEFAULT_SHIFT = 1024;
  localparam int unsigned LBIST_DEFAULT_DIV = 1;
  localparam int unsigned LBIST_DEFAULT_DEAD = 4;
  localparam int unsigned LBIST_DEFAULT_CAPTURES = 1;
  localparam int unsigned LBIST_DEFAULT_RST_LEN = 16;
  localparam bit LBIST_DEFAULT_TP_EN = 1'b1;
  localparam bit LBIST_DEFAULT_REPEAT = 1'b1;

  // LBIST_CTRL fields
  typedef struct packed {
    logic [7:0] reserved1;  // [31:24]
    logic [LBIST_RST_LEN_W-1:0] rst_len;  // [23:16] controller reset cycles, 2 to 255
    logic [3:0] reserved0;  // [15:12]
    logic [LBIST_DEAD_W-1:0] dead;  // [11:8] dead cycles, 1 to 15
    logic [1:0] reserved;  // [7:6]
    logic [1:0] div;  // [5:4] shift pulse every 1, 2, 4 or 8 cycles
    logic repeat_run;  // [3] run again from the seed after a wrong signature
    logic tp_en;  // [2] control points active in capture
    logic [1:0] captures;  // [1:0] 1 or 2 capture pulses
  } lbist_ctrl_t;

  // LBIST_STATUS bits
  localparam int unsigned LBIST_ST_BUSY = 0;
  localparam int unsigned LBIST_ST_DONE = 1;
  localparam int unsigned LBIST_ST_PASS = 2;
  localparam int unsigned LBIST_ST_FAIL = 3;
  localparam int unsigned LBIST_ST_HARD = 4;
  localparam int unsigned LBIST_ST_UNSTABLE = 5;
  localparam int unsigned LBIST_ST_REPEATED = 6;
  localparam int unsigned LBIST_ST_POWERON = 7;

  // Settings of one session, copied from the registers when it is accepted
  typedef struct packed {
    lbist_ctrl_t ctrl;
    logic [LBIST_SHIFT_W-1:0] shift;
    logic [LBIST_PATTERNS_W-1:0] patterns;
    logic [LBIST_W-1:0] seed;
    logic [NUM_SCAN_PATHS-1:0] mask;
    logic [LBIST_W-1:0] expect_sig;
  } lbist_cfg_t;

  // The command checks of a session, also the elaboration checks of the
  // power-on settings
  function automatic logic lbist_cfg_ok(input lbist_cfg_t cfg);
    return (cfg.seed != '0) && (cfg.shift != '0) && (cfg.shift <= LBIST_SHIFT_W'(LBIST_SHIFT_MAX)) &&
        (cfg.patterns != '0) && (cfg.ctrl.dead != '0) &&
        (cfg.ctrl.captures == 2'd1 || cfg.ctrl.captures == 2'd2) &&
        (cfg.ctrl.rst_len >= LBIST_RST_LEN_W'(LBIST_RST_LEN_MIN));
  endfunction

endpackage
