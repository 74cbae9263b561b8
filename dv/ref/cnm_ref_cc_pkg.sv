// Reference model of the cache controller model behind the logic BIST
package cnm_ref_cc_pkg;
  import cnm_pkg::*;

  // Geometry
  localparam int unsigned CC_TAG_W = TAG_WAY_BITS;
  localparam int unsigned CC_WAYS = NUM_WAYS;
  localparam int unsigned CC_QUEUE_DEPTH = 4;
  localparam int unsigned CC_PTR_W = 2;
  localparam int unsigned CC_COUNT_W = 3;
  localparam int unsigned CC_TREES = 16;
  localparam int unsigned CC_TREE_W = 4;
  localparam int unsigned CC_NODES = 15;
  localparam int unsigned CC_LEAF_BASE = 15;
  localparam int unsigned CC_GROUPS = 4;
  localparam int unsigned CC_OBS = 9;
  localparam int unsigned CC_COUNT16_W = 16;
  localparam int unsigned CC_BYTE_W = 8;
  localparam int unsigned CC_XRF_WORDS = 4;
  localparam int unsigned CC_XCAP_W = 4;
  localparam int unsigned CC_XCAP_PATH = 30;
  localparam int unsigned CC_XRD_PATH = 31;

  // Tag groups G0 to G3 as (lowest bit, width)
  localparam int unsigned GROUP_LSB[CC_GROUPS] = '{0, 7, 14, 20};
  localparam int unsigned GROUP_W[CC_GROUPS] = '{7, 7, 6, 6};

  // Ownership states
  localparam bit [1:0] OWN_INVALID = 2'd0;
  localparam bit [1:0] OWN_SHARED = 2'd1;
  localparam bit [1:0] OWN_DEVICE = 2'd2;
  localparam bit [1:0] OWN_PENDING = 2'd3;

  // Request of hreq, a queue entry or lk. The scan order is valid first, so
  // bit i of the struct is flop i of the field.
  typedef struct packed {
    bit [CC_TAG_W-1:0] tag;
    bit [SET_W-1:0] set;
    bit write;
    bit valid;
  } cc_req_t;

  typedef struct packed {
    bit write;
    bit multi;
    bit [WAY_W-1:0] way;
    bit hit;
    bit valid;
  } cc_res_t;

  typedef struct packed {
    bit [ROW_W-1:0] addr;
    bit [WAY_W-1:0] way;
    bit write;
    bit valid;
  } cc_dreq_t;

  typedef bit [CC_BYTE_W-1:0] cc_xword_t;

  // Field table in stitch order
  typedef enum int {
    F_HREQ,
    F_QUEUE,
    F_WR_PTR,
    F_RD_PTR,
    F_COUNT,
    F_LK,
    F_BYP,
    F_RES,
    F_PLRU,
    F_OWN,
    F_DREQ,
    F_COUNT16,
    F_RDSUM,
    F_CP,
    F_OBS,
    F_XCAP,
    F_XRD,
    F_END
  } cc_field_e;

  localparam int unsigned FIELD_START[F_END+1] = '{
      0, 35, 175, 177, 179, 182, 217, 633, 641, 881, 913, 928, 944, 952, 1000, 1009, 1013, 1021
  };
  localparam int unsigned FIELD_ELEM_W[F_END] = '{
      35, 35, 2, 2, 3, 35, 26, 8, 15, 2, 15, 16, 8, 3, 1, 4, 8
  };
  localparam string FIELD_NAME[F_END] = '{
      "hreq", "queue", "wr_ptr", "rd_ptr", "count", "lk", "byp", "res", "plru", "own", "dreq",
      "count16", "rdsum", "cp", "obs", "xcap", "xrd"
  };
  localparam int unsigned CC_FLOPS = FIELD_START[F_END];

  // Inputs of one controller clock edge, scan enable low
  typedef struct {
    bit rst;
    bit test_mode;
    bit tp_en;
    bit host_valid;
    bit host_write;
    bit [SET_W-1:0] host_set;
    bit [CC_TAG_W-1:0] host_tag;
    bit tag_ready;
    bit [TAGS_PER_BANK-1:0][TAG_BITS-1:0] tag_rdata;
    bit [DAT_BITS-1:0] dat_rdata;
  } cc_inputs_t;

  // Combinational nets of the next-value logic
  typedef struct {
    bit full;
    bit push;
    bit pop;
    cc_req_t head;
    bit [CC_TAG_W-1:0] tag_in[CC_WAYS];
    bit [CC_GROUPS-1:0] eq_g[CC_WAYS];
    bit [CC_GROUPS-1:1] eqc[CC_WAYS];
    bit [CC_WAYS-1:0] eq;
    bit hit;
    bit [WAY_W-1:0] way;
    bit multi;
    bit [WAY_W-1:0] victim;
    bit [WAY_W-1:0] target;
  } cc_nets_t;

  // Ports driven by the model
  typedef struct {
    bit host_done;
    bit host_hit;
    bit [WAY_W-1:0] host_way;
    tag_req_t tag_req;
    dat_req_t dat_req;
  } cc_outputs_t;

  // A capture edge in a session: ports not ready, read data 0, test mode
  function automatic cc_inputs_t session_inputs(input bit tp_en);
    cc_inputs_t in;
    in = '{default: '0};
    in.test_mode = 1'b1;
    in.tp_en = tp_en;
    return in;
  endfunction

  // Scan path c, as (first R index, length)
  function automatic int unsigned path_len(input int unsigned path);
    if (path == CC_XCAP_PATH) return FIELD_ELEM_W[F_XCAP];
    if (path == CC_XRD_PATH) return FIELD_ELEM_W[F_XRD];
    return 30 + (path % 8) + ((path < 10) ? 1 : 0);
  endfunction

  function automatic int unsigned path_start(input int unsigned path);
    int unsigned start;
    start = 0;
    for (int unsigned c = 0; c < path; c++) start += path_len(c);
    return start;
  endfunction

  // Field, element and bit of flop R[r]
  function automatic void locate(input int unsigned r, output cc_field_e field,
                                 output int unsigned elem, output int unsigned bit_index);
    field = F_HREQ;
    for (int f = 0; f < F_END; f++) begin
      if (r >= FIELD_START[f] && r < FIELD_START[f+1]) field = cc_field_e'(f);
    end
    elem = (r - FIELD_START[field]) / FIELD_ELEM_W[field];
    bit_index = (r - FIELD_START[field]) % FIELD_ELEM_W[field];
  endfunction

  function automatic string flop_name(input int unsigned r);
    cc_field_e field;
    int unsigned elem;
    int unsigned bit_index;
    locate(r, field, elem, bit_index);
    case (field)
      F_QUEUE, F_BYP, F_PLRU, F_OWN:
      return $sformatf("R[%0d] %s[%0d] bit %0d", r, FIELD_NAME[field], elem, bit_index);
      F_CP: return $sformatf("R[%0d] cp[%0d][%0d]", r, elem, bit_index + 1);
      F_OBS: return $sformatf("R[%0d] obs[%0d]", r, elem);
      default: return $sformatf("R[%0d] %s bit %0d", r, FIELD_NAME[field], bit_index);
    endcase
  endfunction

  class cc_model_ref extends cnm_ref_lbist_pkg::lbist_controller;
    // Scan state
    cc_req_t hreq;
    cc_req_t queue[CC_QUEUE_DEPTH];
    bit [CC_PTR_W-1:0] wr_ptr;
    bit [CC_PTR_W-1:0] rd_ptr;
    bit [CC_COUNT_W-1:0] count;
    cc_req_t lk;
    bit [CC_TAG_W-1:0] byp[CC_WAYS];
    cc_res_t res;
    bit [CC_NODES-1:0] plru[CC_TREES];
    bit [1:0] own[CC_WAYS];
    cc_dreq_t dreq;
    bit [CC_COUNT16_W-1:0] count16;
    bit [CC_BYTE_W-1:0] rdsum;
    bit [CC_GROUPS-1:1] cp[CC_WAYS];
    bit [CC_OBS-1:0] obs;
    bit [CC_XCAP_W-1:0] xcap;
    cc_xword_t xrd;

    // Unscanned register file, with what we know of it. xcap follows a
    // free-running source and is known only right after a scan load.
    cc_xword_t xrf[CC_XRF_WORDS];
    bit xrf_known[CC_XRF_WORDS];
    bit xrd_known;
    bit xcap_known;

    // Stuck-at faults by "net:index"
    protected bit fault_value[string];

    function new();
      clear_state();
      clear_faults();
    endfunction

    function void clear_state();
      hreq = '0;
      foreach (queue[e]) queue[e] = '0;
      wr_ptr = '0;
      rd_ptr = '0;
      count = '0;
      lk = '0;
      foreach (byp[w]) byp[w] = '0;
      res = '0;
      foreach (plru[t]) plru[t] = '0;
      foreach (own[w]) own[w] = '0;
      dreq = '0;
      count16 = '0;
      rdsum = '0;
      foreach (cp[w]) cp[w] = '0;
      obs = '0;
      xcap = '0;
      xrd = '0;
      foreach (xrf[i]) begin
        xrf[i] = '0;
        xrf_known[i] = 1'b0;
      end
      xrd_known = 1'b0;
      xcap_known = 1'b0;
    endfunction

    // Stuck-at faults on the nets of the next-value logic, by the netlist's
    // net names. The index is the way for eq, way * 4 + group for eq_g and
    // eqc, way * 26 + bit for tag_in, the bit for way and target, and 0 for
    // the single nets full, push, pop, hit and multi.
    function void set_fault(string net, int unsigned index, bit value);
      case (net)
        "full", "push", "pop", "tag_in", "eq_g", "eqc", "eq", "hit", "way", "multi", "target":
        fault_value[$sformatf("%s:%0d", net, index)] = value;
        default: $error("no net %s in the model", net);
      endcase
    endfunction

    function void clear_faults();
      fault_value.delete();
    endfunction

    protected function bit net_value(string net, int unsigned index, bit value);
      string key;
      if (fault_value.size() == 0) return value;
      key = $sformatf("%s:%0d", net, index);
      return fault_value.exists(key) ? fault_value[key] : value;
    endfunction

    // Flops by R index
    function bit get_r(int unsigned r);
      cc_field_e field;
      int unsigned elem;
      int unsigned bit_index;
      locate(r, field, elem, bit_index);
      case (field)
        F_HREQ: return hreq[bit_index];
        F_QUEUE: return queue[elem][bit_index];
        F_WR_PTR: return wr_ptr[bit_index];
        F_RD_PTR: return rd_ptr[bit_index];
        F_COUNT: return count[bit_index];
        F_LK: return lk[bit_index];
        F_BYP: return byp[elem][bit_index];
        F_RES: return res[bit_index];
        F_PLRU: return plru[elem][bit_index];
        F_OWN: return own[elem][bit_index];
        F_DREQ: return dreq[bit_index];
        F_COUNT16: return count16[bit_index];
        F_RDSUM: return rdsum[bit_index];
        F_CP: return cp[elem][bit_index+1];
        F_OBS: return obs[elem];
        F_XCAP: return xcap[bit_index];
        default: return xrd[bit_index];
      endcase
    endfunction

    function void set_r(int unsigned r, bit value);
      cc_field_e field;
      int unsigned elem;
      int unsigned bit_index;
      locate(r, field, elem, bit_index);
      case (field)
        F_HREQ: hreq[bit_index] = value;
        F_QUEUE: queue[elem][bit_index] = value;
        F_WR_PTR: wr_ptr[bit_index] = value;
        F_RD_PTR: rd_ptr[bit_index] = value;
        F_COUNT: count[bit_index] = value;
        F_LK: lk[bit_index] = value;
        F_BYP: byp[elem][bit_index] = value;
        F_RES: res[bit_index] = value;
        F_PLRU: plru[elem][bit_index] = value;
        F_OWN: own[elem][bit_index] = value;
        F_DREQ: dreq[bit_index] = value;
        F_COUNT16: count16[bit_index] = value;
        F_RDSUM: rdsum[bit_index] = value;
        F_CP: cp[elem][bit_index+1] = value;
        F_OBS: obs[elem] = value;
        F_XCAP: begin
          xcap[bit_index] = value;
          xcap_known = 1'b1;
        end
        default: begin
          xrd[bit_index] = value;
          xrd_known = 1'b1;
        end
      endcase
    endfunction

    // Controller view of the logic BIST
    virtual function int unsigned path_length(int unsigned path);
      return path_len(path);
    endfunction

    virtual function bit get_flop(int unsigned path, int unsigned pos);
      return get_r(path_start(path) + pos);
    endfunction

    virtual function void set_flop(int unsigned path, int unsigned pos, bit value);
      set_r(path_start(path) + pos, value);
    endfunction

    virtual function void capture(bit tp_en);
      step(session_inputs(tp_en));
    endfunction

    virtual function bit path_unknown(int unsigned path);
      return path == CC_XCAP_PATH || path == CC_XRD_PATH;
    endfunction

    // Ports
    function cc_outputs_t outputs();
      cc_outputs_t out;
      cc_req_t head;
      head = queue[rd_ptr];
      out.host_done = res.valid;
      out.host_hit = res.hit;
      out.host_way = res.way;
      out.tag_req = '0;
      out.tag_req.valid = count != '0;
      out.tag_req.set = head.set;
      out.dat_req.valid = dreq.valid;
      out.dat_req.write = dreq.write;
      out.dat_req.way = dreq.way;
      out.dat_req.addr = dreq.addr;
      out.dat_req.wdata = {(DAT_BITS / CC_COUNT16_W) {count16}};
      return out;
    endfunction

    // Pseudo-LRU walk
    static function bit [WAY_W-1:0] victim_of(bit [CC_NODES-1:0] tree);
      int unsigned node;
      node = 0;
      for (int depth = 0; depth < WAY_W; depth++) node = tree[node] ? 2 * node + 2 : 2 * node + 1;
      return WAY_W'(node - CC_LEAF_BASE);
    endfunction

    static function bit [CC_NODES-1:0] touch(bit [CC_NODES-1:0] tree, bit [WAY_W-1:0] target);
      int unsigned node;
      node = 0;
      for (int depth = 0; depth < WAY_W; depth++) begin
        bit right;
        right = target[WAY_W-1-depth];
        tree[node] = !right;
        node = right ? 2 * node + 2 : 2 * node + 1;
      end
      return tree;
    endfunction

    // Next-value logic
    function cc_nets_t evaluate(cc_inputs_t in);
      cc_nets_t n;
      int unsigned eq_count;

      // Queue
      n.full = net_value("full", 0, count == CC_COUNT_W'(CC_QUEUE_DEPTH));
      n.push = net_value("push", 0, hreq.valid && !n.full);
      n.head = queue[rd_ptr];
      n.pop = net_value("pop", 0, (count != '0) && in.tag_ready);

      // Tag compare with the control points
      n.eq = '0;
      for (int w = 0; w < CC_WAYS; w++) begin
        bit [CC_TAG_W-1:0] rd;
        rd = in.tag_rdata[w/TAGS_PER_BANK][CC_TAG_W*(w%TAGS_PER_BANK)+:CC_TAG_W];
        n.tag_in[w] = in.test_mode ? byp[w] : rd;
        for (int b = 0; b < CC_TAG_W; b++) begin
          n.tag_in[w][b] = net_value("tag_in", w * CC_TAG_W + b, n.tag_in[w][b]);
        end
        for (int g = 0; g < CC_GROUPS; g++) begin
          bit same;
          same = 1'b1;
          for (int b = GROUP_LSB[g]; b < GROUP_LSB[g] + GROUP_W[g]; b++) begin
            if (n.tag_in[w][b] != lk.tag[b]) same = 1'b0;
          end
          n.eq_g[w][g] = net_value("eq_g", w * CC_GROUPS + g, same);
        end
        for (int g = 1; g < CC_GROUPS; g++) begin
          n.eqc[w][g] = net_value("eqc", w * CC_GROUPS + g, n.eq_g[w][g] || (in.tp_en && cp[w][g]));
        end
        n.eq[w] = net_value("eq", w, n.eq_g[w][0] && (&n.eqc[w]));
      end

      n.hit = net_value("hit", 0, lk.valid && (n.eq != '0));
      n.way = '0;
      for (int w = CC_WAYS - 1; w >= 0; w--) if (n.eq[w]) n.way = WAY_W'(w);
      for (int b = 0; b < WAY_W; b++) n.way[b] = net_value("way", b, n.way[b]);
      eq_count = $countones(n.eq);
      n.multi = net_value("multi", 0, lk.valid && eq_count >= 2);

      // Replacement target
      n.victim = victim_of(plru[lk.set[CC_TREE_W-1:0]]);
      n.target = n.hit ? n.way : n.victim;
      for (int b = 0; b < WAY_W; b++) n.target[b] = net_value("target", b, n.target[b]);
      return n;
    endfunction

    // One controller clock edge with scan enable low
    function void step(cc_inputs_t in);
      cc_nets_t n;
      cc_req_t hreq_nxt;
      cc_req_t queue_nxt[CC_QUEUE_DEPTH];
      cc_req_t lk_nxt;
      bit [CC_TAG_W-1:0] byp_nxt[CC_WAYS];
      cc_res_t res_nxt;
      bit [CC_NODES-1:0] plru_nxt[CC_TREES];
      bit [1:0] own_nxt[CC_WAYS];
      cc_dreq_t dreq_nxt;
      bit [CC_OBS-1:0] obs_nxt;
      bit [CC_BYTE_W-1:0] fold;
      bit [CC_COUNT16_W-1:0] count16_nxt;
      cc_xword_t xrd_nxt;
      bit xrd_known_nxt;
      bit [CC_TREE_W-1:0] tree;

      n = evaluate(in);

      // Host request, held at 0 in test mode
      hreq_nxt.valid = in.host_valid && !in.test_mode;
      hreq_nxt.write = in.host_write && !in.test_mode;
      hreq_nxt.set = in.test_mode ? '0 : in.host_set;
      hreq_nxt.tag = in.test_mode ? '0 : in.host_tag;

      // Queue and lookup register
      queue_nxt = queue;
      if (n.pop) queue_nxt[rd_ptr].valid = 1'b0;
      if (n.push) begin
        queue_nxt[wr_ptr].valid = 1'b1;
        queue_nxt[wr_ptr].write = hreq.write;
        queue_nxt[wr_ptr].set = hreq.set;
        queue_nxt[wr_ptr].tag = hreq.tag;
      end
      lk_nxt.valid = n.pop;
      lk_nxt.write = n.head.write;
      lk_nxt.set = n.head.set;
      lk_nxt.tag = n.head.tag;

      // Result and bypass
      res_nxt.valid = lk.valid;
      res_nxt.hit = n.hit;
      res_nxt.way = n.way;
      res_nxt.multi = n.multi;
      res_nxt.write = lk.write;
      for (int w = 0; w < CC_WAYS; w++) begin
        byp_nxt[w] = lk.valid ? in.tag_rdata[w/TAGS_PER_BANK][CC_TAG_W*(w%TAGS_PER_BANK)+:CC_TAG_W]
                              : byp[w];
      end

      // Pseudo-LRU
      plru_nxt = plru;
      tree = lk.set[CC_TREE_W-1:0];
      if (lk.valid) plru_nxt[tree] = touch(plru[tree], n.target);

      // Ownership
      for (int w = 0; w < CC_WAYS; w++) begin
        own_nxt[w] = own[w];
        if (lk.valid && n.target == WAY_W'(w)) begin
          if (!n.hit) own_nxt[w] = OWN_PENDING;
          else if (lk.write) own_nxt[w] = OWN_DEVICE;
          else if (own[w] == OWN_INVALID) own_nxt[w] = OWN_SHARED;
        end else if (own[w] == OWN_PENDING) begin
          own_nxt[w] = OWN_SHARED;
        end
      end

      // Data request
      dreq_nxt.valid = n.hit;
      dreq_nxt.write = lk.write;
      dreq_nxt.way = n.way;
      dreq_nxt.addr = {lk.set, lk.tag[1:0]};

      // Counter and read fold
      count16_nxt = count16 + CC_COUNT16_W'(res.valid);
      fold = '0;
      for (int b = 0; b < DAT_BITS / CC_BYTE_W; b++) fold ^= in.dat_rdata[CC_BYTE_W*b+:CC_BYTE_W];

      // Observation points
      for (int k = 0; k < CC_OBS - 1; k++) obs_nxt[k] = (^n.eq_g[2*k]) ^ (^n.eq_g[2*k+1]);
      obs_nxt[CC_OBS-1] = (count != '0) ^ (^n.head.set);

      // X sources. The register file is read before this edge's write.
      xrd_nxt = xrf[lk.set[1:0]];
      xrd_known_nxt = xrf_known[lk.set[1:0]];
      if (res.valid) begin
        xrf[count16[1:0]] = {res.write, res.multi, res.way, res.hit, res.valid};
        xrf_known[count16[1:0]] = 1'b1;
      end

      // Update, reset on the next values
      if (in.rst) begin
        hreq = '0;
        foreach (queue[e]) queue[e] = '0;
        wr_ptr = '0;
        rd_ptr = '0;
        count = '0;
        lk = '0;
        res = '0;
        foreach (plru[t]) plru[t] = '0;
        foreach (own[w]) own[w] = '0;
        dreq = '0;
        count16 = '0;
        rdsum = '0;
      end else begin
        hreq = hreq_nxt;
        queue = queue_nxt;
        wr_ptr = wr_ptr + CC_PTR_W'(n.push);
        rd_ptr = rd_ptr + CC_PTR_W'(n.pop);
        count = count + CC_COUNT_W'(n.push) - CC_COUNT_W'(n.pop);
        lk = lk_nxt;
        res = res_nxt;
        plru = plru_nxt;
        own = own_nxt;
        dreq = dreq_nxt;
        count16 = count16_nxt;
        rdsum = rdsum ^ fold;
      end
      byp = byp_nxt;
      obs = obs_nxt;
      xrd = xrd_nxt;
      xrd_known = xrd_known_nxt;
      xcap = '0;
      xcap_known = 1'b0;
    endfunction

    // Scan shifts may write the register file too, so a testbench that
    // shifts forgets it
    function void forget_xrf();
      foreach (xrf_known[i]) xrf_known[i] = 1'b0;
    endfunction
  endclass

endpackage
