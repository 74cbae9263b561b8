// Online engine operations at the data port and the macros of one watched array
module cnm_online_monitor
  import cnm_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input dat_req_t  [NUM_BANKS-1:0]      i_dat_req,
    input logic      [NUM_BANKS-1:0]      i_dat_ready,
    input lock_req_t [NUM_BANKS-1:0]      i_lock_req
);

  localparam int unsigned PHYS_ROWS = DAT_ROWS + NUM_SPARE_ROWS;

  // Requests for the harness to post: snoops of the rows in snoop_posts and
  // writes of the rows in write_posts, to the watched array
  int unsigned snoop_posts[$];
  int unsigned write_posts[$];

  // Watched array
  int watch_bank = -1;
  int watch_way = -1;

  // Port request taken at the coming rising edge, per bank
  bit taken[NUM_BANKS];
  dat_req_t taken_req[NUM_BANKS];

  // Engine operations, and words the engine has left inverted (odd number of
  // engine writes since watch())
  longint unsigned engine_ops = 0;
  longint unsigned functional_ops = 0;
  int unsigned stray_ops = 0;
  bit last_valid = 1'b0;
  bit last_write;
  int unsigned last_row;
  bit snooped;
  bit flipped[PHYS_ROWS];
  int unsigned inverted = 0;

  // Snoop inside a read-invert-write: an engine read of a word, a functional
  // read of that word, then the engine's next operation, a write of the word
  int unsigned rmw_snoops = 0;
  int unsigned rmw_rows[int unsigned];
  bit snoop_on_read[int unsigned];

  // Write hit while exactly `hit_at` words are inverted, and they are the
  // lowest ones
  int hit_at = -1;
  int unsigned hit_row;
  int unsigned hits_seen = 0;
  int unsigned hits_exact = 0;
  int last_hit_inverted = -1;

  // Macro operations of an array counted without the port view, for an
  // array that must see no access (a replaced way) or whose first and last
  // access time a step (a spare array under migration)
  int count_id = -1;
  longint unsigned counted_ops = 0;
  realtime first_op_at = 0;
  realtime last_op_at = 0;

  // Lock requests, and those that rose with a write to their way on the port
  int unsigned req_rises[NUM_BANKS];
  int unsigned inflight_at_req[NUM_BANKS];
  bit req_before[NUM_BANKS];

  initial begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      taken[b] = 1'b0;
      req_rises[b] = 0;
      inflight_at_req[b] = 0;
      req_before[b] = 1'b0;
    end
  end

  // Starts watching one data array whose every word holds its true value
  function automatic void watch(input int bank, input int way);
    watch_bank = bank;
    watch_way = way;
    cnm_fault_pkg::watch_id = bank * NUM_WAYS + way;
    cnm_fault_pkg::watch_ops.delete();
    foreach (flipped[r]) flipped[r] = 1'b0;
    inverted = 0;
    last_valid = 1'b0;
    snooped = 1'b0;
    engine_ops = 0;
    functional_ops = 0;
    stray_ops = 0;
    rmw_snoops = 0;
    rmw_rows.delete();
    snoop_on_read.delete();
    hit_at = -1;
    hits_seen = 0;
    hits_exact = 0;
    last_hit_inverted = -1;
  endfunction

  function automatic void unwatch();
    watch_bank = -1;
    watch_way = -1;
    cnm_fault_pkg::watch_id = -1;
    cnm_fault_pkg::watch_ops.delete();
    snoop_on_read.delete();
    hit_at = -1;
  endfunction

  function automatic void count_start(input int id);
    watch_bank = -1;
    watch_way = -1;
    count_id = id;
    cnm_fault_pkg::watch_id = id;
    cnm_fault_pkg::watch_ops.delete();
    counted_ops = 0;
    first_op_at = 0;
    last_op_at = 0;
  endfunction

  function automatic void count_stop();
    count_id = -1;
    cnm_fault_pkg::watch_id = -1;
    cnm_fault_pkg::watch_ops.delete();
  endfunction

  function automatic void snoop_rows(input int rows[$]);
    snoop_on_read.delete();
    foreach (rows[i]) snoop_on_read[rows[i]] = 1'b1;
  endfunction

  function automatic void hit_when_inverted(input int count, input int unsigned row);
    hit_at = count;
    hit_row = row;
  endfunction

  // Rows 0 to count-1 inverted and no other
  function automatic bit lowest_inverted(input int unsigned count);
    for (int unsigned r = 0; r < PHYS_ROWS; r++) if (flipped[r] != (r < count)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void engine_op(input int unsigned row, input bit write);
    engine_ops++;
    if (write) begin
      if (last_valid && !last_write && last_row == row && snooped) begin
        rmw_snoops++;
        if (rmw_rows.exists(row)) rmw_rows[row]++;
        else rmw_rows[row] = 1;
      end
      flipped[row] = !flipped[row];
      if (flipped[row]) inverted++;
      else inverted--;
      if (hit_at >= 0 && inverted == hit_at) begin
        write_posts.push_back(hit_row);
        hit_at = -1;
      end
    end else if (snoop_on_read.exists(row)) begin
      snoop_posts.push_back(row);
    end
    last_valid = 1'b1;
    last_write = write;
    last_row = row;
    snooped = 1'b0;
  endfunction

  function automatic void functional_op(input int unsigned row, input bit write);
    functional_ops++;
    if (write) begin
      hits_seen++;
      last_hit_inverted = int'(inverted);
      if (inverted == DAT_ROWS / 2 && lowest_inverted(inverted)) hits_exact++;
    end else if (last_valid && !last_write && last_row == row) begin
      snooped = 1'b1;
    end
  endfunction

  // Called at every falling edge. The macro operation of the last rising
  // edge is functional if the bank's data port took a request at that edge,
  // and the engine's otherwise, because the engine only uses cycles in which
  // the port takes nothing.
  function automatic void step();
    cnm_fault_pkg::array_op_t op;
    bit found;
    int b;

    // Operation of the last rising edge on the watched array
    found = 1'b0;
    while (cnm_fault_pkg::watch_ops.size() != 0) begin
      op = cnm_fault_pkg::watch_ops.pop_front();
      found = 1'b1;
      if (count_id >= 0) begin
        if (counted_ops == 0) first_op_at = op.at;
        last_op_at = op.at;
        counted_ops++;
      end
    end
    b = watch_bank;
    if (b >= 0 && i_rst_n === 1'b1) begin
      if (!taken[b]) begin
        if (found) engine_op(op.row, op.write);
      end else if (int'(taken_req[b].way) == watch_way) begin
        if (found && op.write == taken_req[b].write) functional_op(op.row, op.write);
        else stray_ops++;
      end else if (found) begin
        stray_ops++;
      end
    end
    if (i_rst_n !== 1'b1) last_valid = 1'b0;

    // Requests the ports take at the coming edge, and lock requests
    for (int k = 0; k < NUM_BANKS; k++) begin
      taken[k] = i_rst_n === 1'b1 && i_dat_req[k].valid === 1'b1 && i_dat_ready[k] === 1'b1;
      taken_req[k] = i_dat_req[k];
      if (i_lock_req[k].req === 1'b1 && !req_before[k]) begin
        req_rises[k]++;
        if (i_dat_req[k].valid === 1'b1 && i_dat_req[k].write === 1'b1 &&
            i_dat_req[k].way == i_lock_req[k].way)
          inflight_at_req[k]++;
      end
      req_before[k] = i_lock_req[k].req === 1'b1;
    end
  endfunction

endmodule
