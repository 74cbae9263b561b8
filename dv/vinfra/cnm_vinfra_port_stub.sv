// Behavioural stand-in for the bank ports of the subsystem, for the cache BFM self-test
module cnm_vinfra_port_stub
  import cnm_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  int unsigned                 i_ready_percent,
  input  int unsigned                 i_ready_delay,
  input  logic       [NUM_BANKS-1:0]  i_bank_stall,
  input  dat_req_t   [NUM_BANKS-1:0]  i_dat_req,
  output logic       [NUM_BANKS-1:0]  o_dat_ready,
  output dat_rdata_t [NUM_BANKS-1:0]  o_dat_rdata,
  input  tag_req_t   [NUM_BANKS-1:0]  i_tag_req,
  output logic       [NUM_BANKS-1:0]  o_tag_ready,
  output tag_rdata_t [NUM_BANKS-1:0]  o_tag_rdata,
  input  sf_req_t    [NUM_BANKS-1:0]  i_sf_req,
  output logic       [NUM_BANKS-1:0]  o_sf_ready,
  output sf_rdata_t  [NUM_BANKS-1:0]  o_sf_rdata
);

  // Arrays, keyed by {bank, way or index, row}; unwritten words read 0
  logic [DAT_BITS-1:0] dat_mem[int unsigned];
  logic [TAG_BITS-1:0] tag_mem[int unsigned];
  logic [SF_BITS-1:0] sf_mem[int unsigned];

  logic [NUM_BANKS-1:0] dat_ready_r;
  logic [NUM_BANKS-1:0] tag_ready_r;
  logic [NUM_BANKS-1:0] sf_ready_r;
  int unsigned since_reset;
  int unsigned accepted[3];
  int unsigned port_errors;

  function automatic int unsigned key(input int unsigned bank, input int unsigned index,
                                      input int unsigned row);
    return (bank * 64 + index) * 1024 + row;
  endfunction

  logic [NUM_BANKS-1:0] stall_r;

  function automatic logic ready_draw(input int unsigned bank);
    return $urandom_range(99) < i_ready_percent;
  endfunction

  always @(posedge i_clk) begin
    int unsigned strobes;
    if (!i_rst_n) since_reset <= 0;
    else if (since_reset < 32'hFFFF_FFFF) since_reset <= since_reset + 1;

    for (int b = 0; b < NUM_BANKS; b++) begin
      o_dat_rdata[b] <= 'x;
      o_tag_rdata[b] <= 'x;
      o_sf_rdata[b] <= 'x;

      if (i_dat_req[b].valid && o_dat_ready[b]) begin
        accepted[0]++;
        if (i_dat_req[b].write) dat_mem[key(b, i_dat_req[b].way, i_dat_req[b].addr)] = i_dat_req[b].wdata;
        else if (dat_mem.exists(key(b, i_dat_req[b].way, i_dat_req[b].addr)))
          o_dat_rdata[b] <= dat_mem[key(b, i_dat_req[b].way, i_dat_req[b].addr)];
        else o_dat_rdata[b] <= '0;
      end

      if (i_tag_req[b].valid && o_tag_ready[b]) begin
        accepted[1]++;
        strobes = $countones(i_tag_req[b].wstrb);
        if (strobes > 1) port_errors++;
        for (int t = 0; t < TAGS_PER_BANK; t++) begin
          if (strobes == 1 && i_tag_req[b].wstrb[t]) tag_mem[key(b, t, i_tag_req[b].set)] = i_tag_req[b].wdata;
          if (strobes == 0) begin
            o_tag_rdata[b][t] <= tag_mem.exists(key(b, t, i_tag_req[b].set)) ?
                tag_mem[key(b, t, i_tag_req[b].set)] : '0;
          end
        end
      end

      if (i_sf_req[b].valid && o_sf_ready[b]) begin
        accepted[2]++;
        strobes = $countones(i_sf_req[b].wstrb);
        if (strobes > 1) port_errors++;
        for (int s = 0; s < SFS_PER_BANK; s++) begin
          if (strobes == 1 && i_sf_req[b].wstrb[s]) sf_mem[key(b, s, i_sf_req[b].set)] = i_sf_req[b].wdata;
          if (strobes == 0) begin
            o_sf_rdata[b][s] <= sf_mem.exists(key(b, s, i_sf_req[b].set)) ?
                sf_mem[key(b, s, i_sf_req[b].set)] : '0;
          end
        end
      end

      stall_r[b] <= i_bank_stall[b];
      dat_ready_r[b] <= ready_draw(b);
      tag_ready_r[b] <= ready_draw(b);
      sf_ready_r[b] <= ready_draw(b);
    end
  end

  // Not ready from the first cycle of a reset, and ready again
  // i_ready_delay cycles after it
  logic [NUM_BANKS-1:0] open_banks;
  assign open_banks = {NUM_BANKS{i_rst_n && since_reset >= i_ready_delay}} & ~stall_r;
  assign o_dat_ready = dat_ready_r & open_banks;
  assign o_tag_ready = tag_ready_r & open_banks;
  assign o_sf_ready = sf_ready_r & open_banks;

  initial begin
    stall_r = '0;
    dat_ready_r = '0;
    tag_ready_r = '0;
    sf_ready_r = '0;
    since_reset = 0;
    accepted = '{0, 0, 0};
    port_errors = 0;
  end

endmodule
