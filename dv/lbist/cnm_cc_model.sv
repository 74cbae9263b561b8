// Scan-inserted cache controller model for the logic BIST tests
//
// The model looks up host requests in the tag arrays of one bank, keeps a
// pseudo-LRU tree and an ownership state per way, reads the hit way and counts
// lookups. It is written as the scan netlist would leave it: every scan flop is
// a mux-D flop of one flat vector r_q in stitch order, so a flop shifts from the
// one before it unless it opens a path. The control and observation point flops
// are the flops of their test-point cells, placed at their positions in r_q.
module cnm_cc_model
  import cnm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_cc_clk,
    input  logic                            i_rst,
    input  logic                            i_test_mode,
    input  logic                            i_scan_en,
    input  logic                            i_tp_en,
    input  logic       [NUM_SCAN_PATHS-1:0] i_scan_in,
    output logic       [NUM_SCAN_PATHS-1:0] o_scan_out,
    input  logic                            i_host_valid,
    input  logic                            i_host_write,
    input  logic       [         SET_W-1:0] i_host_set,
    input  logic       [  TAG_WAY_BITS-1:0] i_host_tag,
    output logic                            o_host_done,
    output logic                            o_host_hit,
    output logic       [         WAY_W-1:0] o_host_way,
    output tag_req_t                        o_tag_req,
    input  logic                            i_tag_ready,
    input  tag_rdata_t                      i_tag_rdata,
    output dat_req_t                        o_dat_req,
    // verilator lint_off UNUSEDSIGNAL
    // Unused, because the model never holds a data request
    input  logic                            i_dat_ready,
    // verilator lint_on UNUSEDSIGNAL
    input  dat_rdata_t                      i_dat_rdata
);

  // Sizes
  localparam int unsigned TAG_W = TAG_WAY_BITS;
  localparam int unsigned WAYS_PER_TAG = TAG_BITS / TAG_WAY_BITS;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = 2;
  localparam int unsigned QUEUE_COUNT_W = 3;
  localparam int unsigned PLRU_TREES = 16;
  localparam int unsigned PLRU_TREE_W = 4;
  localparam int unsigned PLRU_NODES = NUM_WAYS - 1;
  localparam int unsigned OWN_W = 2;
  localparam int unsigned COUNT16_W = 16;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_CP = NUM_GROUPS - 1;
  localparam int unsigned NUM_OBS = NUM_WAYS / 2 + 1;
  localparam int unsigned OBS_W = 8;
  localparam int unsigned XRF_WORDS = 4;
  localparam int unsigned XRF_ADDR_W = 2;
  localparam int unsigned XRF_W = 8;
  localparam int unsigned XNF_W = 7;
  localparam int unsigned XCAP_W = 4;

  // Tag groups G3 to G0 of the compare
  localparam logic [NUM_GROUPS-1:0][TAG_W-1:0] GROUP_MASK = {
    26'h3F0_0000, 26'h00F_C000, 26'h000_3F80, 26'h000_007F
  };

  // Ownership states
  localparam logic [OWN_W-1:0] OWN_INVALID = 2'd0;
  localparam logic [OWN_W-1:0] OWN_SHARED = 2'd1;
  localparam logic [OWN_W-1:0] OWN_DEVICE = 2'd2;
  localparam logic [OWN_W-1:0] OWN_PENDING = 2'd3;

  // Fields are declared last to first, so that bit 0 of each is its first
  // flop in the stitch and a slice of r_q maps onto it unchanged.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SET_W-1:0] set;
    logic             write;
    logic             valid;
  } cc_req_t;

  typedef struct packed {
    logic             write;
    logic             multi;
    logic [WAY_W-1:0] way;
    logic             hit;
    logic             valid;
  } cc_res_t;

  typedef struct packed {
    logic [ROW_W-1:0] addr;
    logic [WAY_W-1:0] way;
    logic             write;
    logic             valid;
  } cc_dreq_t;

  localparam int unsigned REQ_W = $bits(cc_req_t);
  localparam int unsigned RES_W = $bits(cc_res_t);
  localparam int unsigned DREQ_W = $bits(cc_dreq_t);

  // Stitch positions
  localparam int unsigned HREQ_POS = 0;
  localparam int unsigned QUEUE_POS = HREQ_POS + REQ_W;
  localparam int unsigned WR_PTR_POS = QUEUE_POS + QUEUE_DEPTH * REQ_W;
  localparam int unsigned RD_PTR_POS = WR_PTR_POS + QUEUE_PTR_W;
  localparam int unsigned COUNT_POS = RD_PTR_POS + QUEUE_PTR_W;
  localparam int unsigned LK_POS = COUNT_POS + QUEUE_COUNT_W;
  localparam int unsigned BYP_POS = LK_POS + REQ_W;
  localparam int unsigned RES_POS = BYP_POS + NUM_WAYS * TAG_W;
  localparam int unsigned PLRU_POS = RES_POS + RES_W;
  localparam int unsigned OWN_POS = PLRU_POS + PLRU_TREES * PLRU_NODES;
  localparam int unsigned DREQ_POS = OWN_POS + NUM_WAYS * OWN_W;
  localparam int unsigned COUNT16_POS = DREQ_POS + DREQ_W;
  localparam int unsigned RDSUM_POS = COUNT16_POS + COUNT16_W;
  localparam int unsigned CP_POS = RDSUM_POS + BYTE_W;
  localparam int unsigned OBS_POS = CP_POS + NUM_WAYS * NUM_CP;
  localparam int unsigned XCAP_POS = OBS_POS + NUM_OBS;
  localparam int unsigned XRD_POS = XCAP_POS + XCAP_W;
  localparam int unsigned NUM_FLOPS = XRD_POS + XRF_W;

  // Scan paths
  localparam int unsigned LOGIC_PATHS = 30;
  localparam int unsigned PATH_BASE_LEN = 30;
  localparam int unsigned PATH_LEN_STEPS = 8;
  localparam int unsigned LONG_PATHS = 10;

  function automatic int unsigned path_length(input int unsigned path);
    if (path < LOGIC_PATHS) begin
      return PATH_BASE_LEN + path % PATH_LEN_STEPS + ((path < LONG_PATHS) ? 1 : 0);
    end
    return (path == LOGIC_PATHS) ? XCAP_W : XRF_W;
  endfunction

  function automatic int unsigned path_start(input int unsigned path);
    int unsigned start = 0;
    for (int unsigned c = 0; c < path; c++) start += path_length(c);
    return start;
  endfunction

  // Node of the pseudo-LRU tree at a depth on the path to a way
  function automatic logic [WAY_W-1:0] path_node(input int unsigned depth,
                                                 input logic [WAY_W-1:0] leaf);
    return WAY_W'((1 << depth) - 1) + (leaf >> (WAY_W - depth));
  endfunction

  function automatic logic [WAY_W-1:0] victim_way(input logic [PLRU_NODES-1:0] nodes);
    logic [WAY_W-1:0] victim = '0;
    for (int unsigned depth = 0; depth < WAY_W; depth++) begin
      victim[WAY_W-1-depth] = nodes[path_node(depth, victim)];
    end
    return victim;
  endfunction

  function automatic logic [WAY_W-1:0] lowest_way(input logic [NUM_WAYS-1:0] ways);
    logic [WAY_W-1:0] lowest = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) lowest = WAY_W'(w);
    end
    return lowest;
  endfunction

  // Scan flops and stitch
  logic         [       NUM_FLOPS-1:0]                 r_q;
  logic         [       NUM_FLOPS-1:0]                 scan_src;
  logic         [          CP_POS-1:0]                 core_nxt;
  logic         [NUM_FLOPS-1:XCAP_POS]                 xsrc_nxt;

  // Present field values
  cc_req_t                                             hreq;
  cc_req_t      [     QUEUE_DEPTH-1:0]                 queue;
  logic         [     QUEUE_PTR_W-1:0]                 wr_ptr;
  logic         [     QUEUE_PTR_W-1:0]                 rd_ptr;
  logic         [   QUEUE_COUNT_W-1:0]                 count;
  cc_req_t                                             lk;
  logic         [        NUM_WAYS-1:0][     TAG_W-1:0] byp;
  cc_res_t                                             res;
  logic         [      PLRU_TREES-1:0][PLRU_NODES-1:0] plru;
  logic         [        NUM_WAYS-1:0][     OWN_W-1:0] own;
  cc_dreq_t                                            dreq;
  logic         [       COUNT16_W-1:0]                 count16;
  logic         [          BYTE_W-1:0]                 rdsum;
  // verilator lint_off UNUSEDSIGNAL
  // Views of the test-point and X-source flops, read by the tests only
  logic         [        NUM_WAYS-1:0][NUM_GROUPS-1:1] cp;
  logic         [         NUM_OBS-1:0]                 obs;
  logic         [          XCAP_W-1:0]                 xcap;
  logic         [           XRF_W-1:0]                 xrd;
  // verilator lint_on UNUSEDSIGNAL

  // Next field values
  cc_req_t                                             hreq_nxt;
  cc_req_t      [     QUEUE_DEPTH-1:0]                 queue_nxt;
  logic         [     QUEUE_PTR_W-1:0]                 wr_ptr_nxt;
  logic         [     QUEUE_PTR_W-1:0]                 rd_ptr_nxt;
  logic         [   QUEUE_COUNT_W-1:0]                 count_nxt;
  cc_req_t                                             lk_nxt;
  logic         [        NUM_WAYS-1:0][     TAG_W-1:0] byp_nxt;
  cc_res_t                                             res_nxt;
  logic         [      PLRU_TREES-1:0][PLRU_NODES-1:0] plru_nxt;
  logic         [        NUM_WAYS-1:0][     OWN_W-1:0] own_nxt;
  cc_dreq_t                                            dreq_nxt;
  logic         [       COUNT16_W-1:0]                 count16_nxt;
  logic         [          BYTE_W-1:0]                 rdsum_nxt;
  logic         [          XCAP_W-1:0]                 xcap_nxt;
  logic         [           XRF_W-1:0]                 xrd_nxt;

  // Named nets are wires, so that a test can force one bit of them
  wire                                                 full;
  wire                                                 push;
  wire                                                 pop;
  // verilator lint_off UNUSEDSIGNAL
  // The queue's valid bits are seen only through scan, because pop follows count
  wire cc_req_t                                        head;
  // verilator lint_on UNUSEDSIGNAL
  wire          [        NUM_WAYS-1:0][     TAG_W-1:0] rd;
  wire          [        NUM_WAYS-1:0][     TAG_W-1:0] tag_in;
  wire          [        NUM_WAYS-1:0][NUM_GROUPS-1:0] eq_g;
  wire          [        NUM_WAYS-1:0][NUM_GROUPS-1:1] eqc;
  wire          [        NUM_WAYS-1:0]                 eq;
  wire                                                 hit;
  wire          [           WAY_W-1:0]                 way;
  wire                                                 multi;
  wire          [     PLRU_TREE_W-1:0]                 tree;
  wire          [           WAY_W-1:0]                 victim;
  wire          [           WAY_W-1:0]                 target;
  logic         [          BYTE_W-1:0]                 read_fold;

  // Unscanned state
  logic         [           XRF_W-1:0]                 xrf         [XRF_WORDS];
  logic         [           XNF_W-1:0]                 xnf;

  // Field views
  assign hreq = r_q[HREQ_POS+:REQ_W];
  assign queue = r_q[QUEUE_POS+:QUEUE_DEPTH*REQ_W];
  assign wr_ptr = r_q[WR_PTR_POS+:QUEUE_PTR_W];
  assign rd_ptr = r_q[RD_PTR_POS+:QUEUE_PTR_W];
  assign count = r_q[COUNT_POS+:QUEUE_COUNT_W];
  assign lk = r_q[LK_POS+:REQ_W];
  assign byp = r_q[BYP_POS+:NUM_WAYS*TAG_W];
  assign res = r_q[RES_POS+:RES_W];
  assign plru = r_q[PLRU_POS+:PLRU_TREES*PLRU_NODES];
  assign own = r_q[OWN_POS+:NUM_WAYS*OWN_W];
  assign dreq = r_q[DREQ_POS+:DREQ_W];
  assign count16 = r_q[COUNT16_POS+:COUNT16_W];
  assign rdsum = r_q[RDSUM_POS+:BYTE_W];
  assign cp = r_q[CP_POS+:NUM_WAYS*NUM_CP];
  assign obs = r_q[OBS_POS+:NUM_OBS];
  assign xcap = r_q[XCAP_POS+:XCAP_W];
  assign xrd = r_q[XRD_POS+:XRF_W];

  // Host request, held at 0 in test mode
  assign hreq_nxt = (i_rst || i_test_mode) ? '0 : '{
          tag: i_host_tag,
          set: i_host_set,
          write: i_host_write,
          valid: i_host_valid
      };

  // Request queue
  assign full = count == QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign push = hreq.valid & ~full;
  assign head = queue[rd_ptr];
  assign pop = (count != '0) & i_tag_ready;

  always_comb begin
    queue_nxt = queue;
    if (pop) queue_nxt[rd_ptr].valid = 1'b0;
    if (push) begin
      queue_nxt[wr_ptr] = '{tag: hreq.tag, set: hreq.set, write: hreq.write, valid: 1'b1};
    end
    wr_ptr_nxt = wr_ptr + QUEUE_PTR_W'(push);
    rd_ptr_nxt = rd_ptr + QUEUE_PTR_W'(pop);
    count_nxt = count + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    lk_nxt = '{tag: head.tag, set: head.set, write: head.write, valid: pop};
    if (i_rst) begin
      queue_nxt = '0;
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt = '0;
      lk_nxt = '0;
    end
  end

  always_comb begin
    o_tag_req = '0;
    o_tag_req.valid = count != '0;
    o_tag_req.set = head.set;
  end

  // Tag compare with test-mode bypass and control points
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    assign rd[w] = i_tag_rdata[w/WAYS_PER_TAG][TAG_W*(w%WAYS_PER_TAG)+:TAG_W];
    assign tag_in[w] = i_test_mode ? byp[w] : rd[w];

    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      assign eq_g[w][g] = ((tag_in[w] ^ lk.tag) & GROUP_MASK[g]) == '0;
    end

    for (genvar g = 1; g < NUM_GROUPS; g++) begin : g_cp
      localparam int unsigned POS = CP_POS + NUM_CP * w + g - 1;
      cnm_tp_ctrl #(
          .OR_TYPE(1'b1)
      ) u_cp (
          .i_clk(i_cc_clk),
          .i_scan_en(i_scan_en),
          .i_scan_in(scan_src[POS]),
          .o_scan_out(r_q[POS]),
          .i_tp_en(i_tp_en),
          .i_net(eq_g[w][g]),
          .o_net(eqc[w][g])
      );
    end

    assign eq[w] = eq_g[w][0] & eqc[w][1] & eqc[w][2] & eqc[w][3];
    assign byp_nxt[w] = lk.valid ? rd[w] : byp[w];
  end

  // Observation points
  for (genvar k = 0; k < NUM_WAYS / 2; k++) begin : g_obs
    cnm_tp_obs #(
        .WIDTH(OBS_W)
    ) u_obs (
        .i_clk(i_cc_clk),
        .i_scan_en(i_scan_en),
        .i_scan_in(scan_src[OBS_POS+k]),
        .o_scan_out(r_q[OBS_POS+k]),
        .i_nets({eq_g[2*k+1], eq_g[2*k]})
    );
  end

  cnm_tp_obs #(
      .WIDTH(OBS_W)
  ) u_obs_req (
      .i_clk(i_cc_clk),
      .i_scan_en(i_scan_en),
      .i_scan_in(scan_src[OBS_POS+NUM_OBS-1]),
      .o_scan_out(r_q[OBS_POS+NUM_OBS-1]),
      .i_nets({o_tag_req.set, o_tag_req.valid})
  );

  // Lookup result
  assign hit = lk.valid & (eq != '0);
  assign way = lowest_way(eq);
  assign multi = lk.valid & ((eq & (eq - 1'b1)) != '0);

  assign res_nxt = i_rst ? '0 : '{
          write: lk.write,
          multi: multi,
          way: way,
          hit: hit,
          valid: lk.valid
      };

  assign o_host_done = res.valid;
  assign o_host_hit = res.hit;
  assign o_host_way = res.way;

  // Pseudo-LRU
  assign tree = lk.set[PLRU_TREE_W-1:0];
  assign victim = victim_way(plru[tree]);
  assign target = hit ? way : victim;

  always_comb begin
    plru_nxt = plru;
    if (lk.valid) begin
      for (int unsigned depth = 0; depth < WAY_W; depth++) begin
        plru_nxt[tree][path_node(depth, target)] = ~target[WAY_W-1-depth];
      end
    end
    if (i_rst) plru_nxt = '0;
  end

  // Ownership
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      own_nxt[w] = (own[w] == OWN_PENDING) ? OWN_SHARED : own[w];
    end
    if (lk.valid) begin
      if (!hit) own_nxt[target] = OWN_PENDING;
      else if (lk.write) own_nxt[target] = OWN_DEVICE;
      else if (own[target] == OWN_INVALID) own_nxt[target] = OWN_SHARED;
      else own_nxt[target] = own[target];
    end
    if (i_rst) own_nxt = '0;
  end

  // Data request and lookup counter
  assign dreq_nxt = i_rst ? '0 : '{
          addr: {lk.set, lk.tag[DAT_COL_W-1:0]},
          way: way,
          write: lk.write,
          valid: hit
      };

  always_comb begin
    o_dat_req.valid = dreq.valid;
    o_dat_req.write = dreq.write;
    o_dat_req.way   = dreq.way;
    o_dat_req.addr  = dreq.addr;
    o_dat_req.wdata = {(DAT_BITS / COUNT16_W) {count16}};
  end

  assign count16_nxt = i_rst ? '0 : count16 + COUNT16_W'(res.valid);

  always_comb begin
    read_fold = '0;
    for (int unsigned b = 0; b < DAT_BITS / BYTE_W; b++) begin
      read_fold ^= i_dat_rdata[b*BYTE_W+:BYTE_W];
    end
  end

  assign rdsum_nxt = i_rst ? '0 : rdsum ^ read_fold;

  // X sources. The register file is off the scan paths and its write enable
  // is not gated by scan enable, so shift and reset edges with res.valid at 1
  // write it too.
  always_ff @(posedge i_cc_clk) begin
    if (res.valid) xrf[count16[XRF_ADDR_W-1:0]] <= res;
  end

  always_ff @(posedge i_clk) begin
    xnf <= {xnf[XNF_W-2:0], xnf[XNF_W-1] ^ xnf[XNF_W-2]};
  end

  assign xrd_nxt = xrf[lk.set[XRF_ADDR_W-1:0]];
  assign xcap_nxt = xnf[XCAP_W-1:0];

  // Next values in stitch order
  assign core_nxt = {
    rdsum_nxt,
    count16_nxt,
    dreq_nxt,
    own_nxt,
    plru_nxt,
    res_nxt,
    byp_nxt,
    lk_nxt,
    count_nxt,
    rd_ptr_nxt,
    wr_ptr_nxt,
    queue_nxt,
    hreq_nxt
  };
  assign xsrc_nxt = {xrd_nxt, xcap_nxt};

  // Stitch
  for (genvar c = 0; c < NUM_SCAN_PATHS; c++) begin : g_path
    localparam int unsigned START = path_start(c);
    localparam int unsigned LENGTH = path_length(c);
    assign scan_src[START] = i_scan_in[c];
    assign scan_src[START+1+:LENGTH-1] = r_q[START+:LENGTH-1];
    assign o_scan_out[c] = r_q[START+LENGTH-1];
  end

  // Mux-D scan flops outside the test-point cells
  for (genvar i = 0; i < NUM_FLOPS; i++) begin : g_flop
    if (i < CP_POS) begin : g_core
      always_ff @(posedge i_cc_clk) r_q[i] <= i_scan_en ? scan_src[i] : core_nxt[i];
    end else if (i >= XCAP_POS) begin : g_xsrc
      always_ff @(posedge i_cc_clk) r_q[i] <= i_scan_en ? scan_src[i] : xsrc_nxt[i];
    end
  end

  // Stitch covers every flop exactly once
  localparam int unsigned LOGIC_PATHS_END = path_start(LOGIC_PATHS);
  localparam int unsigned XCAP_PATH_END = path_start(LOGIC_PATHS + 1);
  localparam int unsigned PATHS_END = path_start(NUM_SCAN_PATHS);

  if (LOGIC_PATHS_END != XCAP_POS || XCAP_PATH_END != XRD_POS || PATHS_END != NUM_FLOPS)
  begin : g_stitch_check
    $fatal(1, "scan paths do not match the flop list");
  end

endmodule
