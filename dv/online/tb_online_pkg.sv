// Fault list and helpers shared by the online testbench and its bank models
package tb_online_pkg;
  import cnm_pkg::*;

  typedef enum int unsigned {
    F_STUCK,       // bit of a physical row stuck at value
    F_TRANSITION,  // bit of a physical row cannot change to value
    F_COUPLING,    // a rising bit 0 of row2 inverts bit of row
    F_ALIAS,       // a write to row2 also writes row
    F_TRANSIENT,   // read number count of row returns bit inverted, once
    F_BRIDGE       // a write of row stores bit value of the data in bit bit_idx
  } fault_e;

  // Faults of spare array p name bank SPARE_BANK + p and way 0
  localparam int SPARE_BANK = 100;
  localparam int SPARE_WAY = NUM_WAYS;

  typedef struct {
    fault_e kind;
    int bank;
    int way;
    int row;
    int bit_idx;
    int value;
    int row2;
    int count;
  } fault_t;

  fault_t faults[$];

  // Reads of every physical row since its fault was added, for transients
  int reads[string];

  function automatic string row_key(int bank, int way, int row);
    return $sformatf("%0d.%0d.%0d", bank, way, row);
  endfunction

  function automatic void add_fault(fault_e kind, int bank, int way, int row, int bit_idx,
                                    int value = 0, int row2 = 0, int count = 0);
    fault_t f;
    f.kind = kind;
    f.bank = bank;
    f.way = way;
    f.row = row;
    f.bit_idx = bit_idx;
    f.value = value;
    f.row2 = row2;
    f.count = count;
    faults.push_back(f);
  endfunction

  // Spare entries of the real bank port's data collars, kept up to date by
  // a probe bound into the bank port
  spare_entry_t [NUM_WAYS-1:0][NUM_SPARE_ROWS-1:0] real_spare;

  // Spare arrays of the bank pairs: cells, spare rows and map, shared by
  // the two bank models of a pair
  logic [DAT_BITS-1:0] spare_mem[NUM_SPARE_ARRAYS][DAT_ROWS+NUM_SPARE_ROWS];
  logic spare_row_valid[NUM_SPARE_ARRAYS][NUM_SPARE_ROWS];
  logic [ROW_W-1:0] spare_row_of[NUM_SPARE_ARRAYS][NUM_SPARE_ROWS];
  spare_map_t spare_map[NUM_SPARE_ARRAYS];

  function automatic void clear_faults();
    faults.delete();
    reads.delete();
  endfunction

endpackage
