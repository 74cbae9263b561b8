// Reference model of the logic BIST controller
package cnm_ref_lbist_pkg;

  localparam int unsigned PATHS = cnm_pkg::NUM_SCAN_PATHS;
  localparam int unsigned MAX_PATH_LEN = cnm_pkg::LBIST_SHIFT_MAX;
  localparam bit [31:0] POLY = cnm_pkg::LBIST_POLY;

  // Settings of one session, with DIV as a divider (1, 2, 4 or 8)
  typedef struct {
    bit [31:0] seed;
    int unsigned shift;
    int unsigned patterns;
    int unsigned div;
    int unsigned dead;
    int unsigned captures;
    int unsigned rst_len;
    bit tp_en;
    bit repeat_run;
    bit [31:0] mask;
    bit [31:0] expect_sig;
  } lbist_settings_t;

  typedef struct {
    bit known;  // an unmasked X path leaves the signature unknown
    bit [31:0] sig1;
    bit [31:0] sig2;
    bit pass;
    bit fail;
    bit hard;
    bit unstable;
    bit repeated;
    int unsigned runs;
  } lbist_outcome_t;

  // Phases of a session, cycle by cycle from the start cycle
  typedef enum int {
    PH_IDLE,
    PH_START,
    PH_ENTRY,
    PH_LOAD,
    PH_DEAD_BEFORE,
    PH_CAPTURE,
    PH_DEAD_AFTER,
    PH_UNLOAD,
    PH_END_GAP,
    PH_CHECK,
    PH_RESET_PULSE
  } lbist_phase_e;

  typedef struct {
    lbist_phase_e phase;
    int unsigned run;  // 0 or 1
    int unsigned load;  // load index, PATTERNS for the final unload
    bit clk_en;
    bit scan_en;
    bit test_mode;
    bit tp_en;
    bit rst;
    bit done;
  } lbist_cycle_t;

  function automatic string phase_name(input lbist_phase_e phase);
    case (phase)
      PH_IDLE: return "idle";
      PH_START: return "start";
      PH_ENTRY: return "entry gap";
      PH_LOAD: return "load";
      PH_DEAD_BEFORE: return "dead gap before capture";
      PH_CAPTURE: return "capture";
      PH_DEAD_AFTER: return "dead gap after capture";
      PH_UNLOAD: return "final unload";
      PH_END_GAP: return "end gap";
      PH_CHECK: return "check";
      PH_RESET_PULSE: return "reset pulse";
      default: return "?";
    endcase
  endfunction

  // Power-on defaults of the top modules
  function automatic lbist_settings_t default_settings();
    lbist_settings_t s;
    s.seed = 32'h0000_0001;
    s.patterns = 256;
    s.shift = 1024;
    s.div = 1;
    s.dead = 4;
    s.captures = 1;
    s.rst_len = 16;
    s.tp_en = 1'b1;
    s.repeat_run = 1'b1;
    s.mask = '0;
    s.expect_sig = '0;
    return s;
  endfunction

  function automatic bit [1:0] div_code(input int unsigned div);
    case (div)
      1: return 2'd0;
      2: return 2'd1;
      4: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Register images
  function automatic bit [31:0] ctrl_word(input lbist_settings_t s);
    bit [31:0] word;
    word = '0;
    word[1:0] = s.captures[1:0];
    word[2] = s.tp_en;
    word[3] = s.repeat_run;
    word[5:4] = div_code(s.div);
    word[11:8] = s.dead[3:0];
    word[23:16] = s.rst_len[7:0];
    return word;
  endfunction

  function automatic bit [31:0] setting_word(input lbist_settings_t s, input int unsigned offset);
    case (offset)
      0: return ctrl_word(s);
      1: return 32'(s.shift[10:0]);
      2: return 32'(s.patterns[15:0]);
      3: return s.seed;
      4: return s.mask;
      5: return s.expect_sig;
      default: return '0;
    endcase
  endfunction

  function automatic lbist_settings_t settings_from_words(
      input bit [31:0] ctrl, input bit [31:0] shift, input bit [31:0] patterns,
      input bit [31:0] seed, input bit [31:0] mask, input bit [31:0] expect_sig);
    lbist_settings_t s;
    s.captures = ctrl[1:0];
    s.tp_en = ctrl[2];
    s.repeat_run = ctrl[3];
    s.div = 1 << ctrl[5:4];
    s.dead = ctrl[11:8];
    s.rst_len = ctrl[23:16];
    s.shift = shift[10:0];
    s.patterns = patterns[15:0];
    s.seed = seed;
    s.mask = mask;
    s.expect_sig = expect_sig;
    return s;
  endfunction

  function automatic cnm_pkg::lbist_cfg_t cfg_of(input lbist_settings_t s);
    cnm_pkg::lbist_cfg_t cfg;
    cfg = '0;
    cfg.ctrl = ctrl_word(s);
    cfg.shift = s.shift[10:0];
    cfg.patterns = s.patterns[15:0];
    cfg.seed = s.seed;
    cfg.mask = s.mask;
    cfg.expect_sig = s.expect_sig;
    return cfg;
  endfunction

  function automatic lbist_settings_t settings_of(input cnm_pkg::lbist_cfg_t cfg);
    return settings_from_words(32'(cfg.ctrl), 32'(cfg.shift), 32'(cfg.patterns), cfg.seed, cfg.mask,
                               cfg.expect_sig);
  endfunction

  // Command checks. A value that no register field can hold counts as
  // refused, because it can never be written.
  function automatic bit settings_ok(input lbist_settings_t s);
    bit fits;
    fits = (s.div == 1 || s.div == 2 || s.div == 4 || s.div == 8) && s.patterns <= 65535 &&
        s.dead <= 15 && s.rst_len <= 255;
    return fits && s.seed != 0 && s.shift >= 1 && s.shift <= MAX_PATH_LEN && s.patterns != 0 &&
        s.dead != 0 && (s.captures == 1 || s.captures == 2) && s.rst_len >= 2;
  endfunction

  // PRPG, MISR and phase shifter
  function automatic bit [31:0] prpg_step(input bit [31:0] state);
    return {state[30:0], ^(state & POLY)};
  endfunction

  function automatic bit [31:0] misr_step(input bit [31:0] state, input bit [31:0] y);
    /*verilator no_inline_task*/
    return {state[30:0], ^(state & POLY)} ^ y;
  endfunction

  function automatic bit [31:0] phase_shift(input bit [31:0] state);
    bit [31:0] out;
    for (int c = 0; c < PATHS; c++) begin
      out[c] = state[cnm_lbist_pkg::LBIST_PS_TAPS[c][0]] ^
          state[cnm_lbist_pkg::LBIST_PS_TAPS[c][1]] ^ state[cnm_lbist_pkg::LBIST_PS_TAPS[c][2]];
    end
    return out;
  endfunction

  // LBIST_STATUS after a session
  function automatic bit [31:0] status_word(input lbist_outcome_t o, input bit poweron);
    bit [31:0] word;
    word = '0;
    word[cnm_pkg::LBIST_ST_DONE] = 1'b1;
    word[cnm_pkg::LBIST_ST_PASS] = o.pass;
    word[cnm_pkg::LBIST_ST_FAIL] = o.fail;
    word[cnm_pkg::LBIST_ST_HARD] = o.hard;
    word[cnm_pkg::LBIST_ST_UNSTABLE] = o.unstable;
    word[cnm_pkg::LBIST_ST_REPEATED] = o.repeated;
    word[cnm_pkg::LBIST_ST_POWERON] = poweron;
    return word;
  endfunction

  // A controller behind the 32 scan paths
  virtual class lbist_controller;
    pure virtual function int unsigned path_length(int unsigned path);
    pure virtual function bit get_flop(int unsigned path, int unsigned pos);
    pure virtual function void set_flop(int unsigned path, int unsigned pos, bit value);
    pure virtual function void capture(bit tp_en);
    pure virtual function bit path_unknown(int unsigned path);
  endclass

  class lbist_ref;
    lbist_controller controller;

    // Boundary registers. scan_in is 0 after reset and keeps its value
    // between runs and sessions.
    bit [31:0] scan_in;
    bit [31:0] scan_out;

    // Paths as circular buffers during a load, loaded from and written back
    // to the controller around each capture
    local bit ring[PATHS][MAX_PATH_LEN];
    local int unsigned ring_head[PATHS];
    local int unsigned ring_len[PATHS];

    function new(lbist_controller controller);
      this.controller = controller;
      scan_in = '0;
      scan_out = '0;
    endfunction

    function void reset_boundary();
      scan_in = '0;
    endfunction

    local function void paths_from_controller();
      for (int unsigned c = 0; c < PATHS; c++) begin
        ring_len[c]  = controller.path_length(c);
        ring_head[c] = 0;
        for (int unsigned k = 0; k < ring_len[c]; k++) ring[c][k] = controller.get_flop(c, k);
      end
    endfunction

    local function void paths_to_controller();
      for (int unsigned c = 0; c < PATHS; c++) begin
        for (int unsigned k = 0; k < ring_len[c]; k++) begin
          controller.set_flop(c, k, ring[c][(ring_head[c]+k)%ring_len[c]]);
        end
      end
    endfunction

    // One shift edge. Flop k sits at ring[(head + k) mod L]. The slot of the
    // last flop becomes flop 0.
    local function void shift_edge(input bit compact, input bit [31:0] mask, inout bit [31:0] prpg,
                                   inout bit [31:0] misr);
      bit [31:0] sampled;
      int unsigned slot;
      for (int unsigned c = 0; c < PATHS; c++) begin
        slot = (ring_head[c] == 0) ? ring_len[c] - 1 : ring_head[c] - 1;
        sampled[c] = ring[c][slot];
        ring[c][slot] = scan_in[c];
        ring_head[c] = slot;
      end
      if (compact) misr = misr_step(misr, scan_out & ~mask);
      scan_out = sampled;
      scan_in = phase_shift(prpg);
      prpg = prpg_step(prpg);
    endfunction

    function bit [31:0] run_signature(lbist_settings_t s, output bit known);
      bit [31:0] prpg;
      bit [31:0] misr;
      int unsigned pulses;
      known = 1'b1;
      for (int unsigned c = 0; c < PATHS; c++) begin
        if (controller.path_unknown(c) && !s.mask[c]) known = 1'b0;
      end
      prpg   = s.seed;
      misr   = '0;
      pulses = s.shift + 2;
      paths_from_controller();
      for (int unsigned p = 0; p <= s.patterns; p++) begin
        for (int unsigned i = 0; i < pulses; i++) shift_edge(p != 0, s.mask, prpg, misr);
        if (p < s.patterns) begin
          paths_to_controller();
          for (int unsigned k = 0; k < s.captures; k++) controller.capture(s.tp_en);
          paths_from_controller();
        end
      end
      paths_to_controller();
      return misr;
    endfunction

    static function longint unsigned run_cycles(lbist_settings_t s);
      longint unsigned load_len;
      longint unsigned gaps;
      load_len = longint'(s.shift + 2) * s.div;
      gaps = 2 * s.dead + s.captures;
      return (longint'(s.patterns) + 1) * load_len + longint'(s.patterns) * gaps + 2 * s.dead + 1;
    endfunction

    static function longint unsigned func_ready_low_cycles(lbist_settings_t s, int unsigned runs);
      return runs * run_cycles(s) + s.rst_len + 2;
    endfunction

    function lbist_outcome_t session(lbist_settings_t s);
      lbist_outcome_t o;
      bit known;
      o = '{default: 0};
      o.sig1 = run_signature(s, known);
      o.known = known;
      o.runs = 1;
      if (o.sig1 == s.expect_sig) begin
        o.pass = 1'b1;
      end else begin
        o.fail = 1'b1;
        if (s.repeat_run) begin
          o.sig2 = run_signature(s, known);
          o.runs = 2;
          o.repeated = 1'b1;
          o.hard = o.sig2 == o.sig1;
          o.unstable = o.sig2 != o.sig1;
        end
      end
      return o;
    endfunction

    // Controller ports in cycle t of a session, cycle 0 being the start cycle
    static function lbist_cycle_t cycle_at(lbist_settings_t s, int unsigned runs,
                                           longint unsigned t);
      lbist_cycle_t y;
      longint unsigned run_len;
      longint unsigned load_len;
      longint unsigned block;
      longint unsigned u;
      longint unsigned w;
      run_len = run_cycles(s);
      load_len = longint'(s.shift + 2) * s.div;
      block = load_len + 2 * s.dead + s.captures;
      y = '{phase: PH_IDLE, clk_en: 1'b1, default: 0};
      if (t == 0) begin
        y.phase = PH_START;
        return y;
      end
      if (t > runs * run_len + s.rst_len) return y;
      if (t > runs * run_len) begin
        y.phase = PH_RESET_PULSE;
        y.rst   = 1'b1;
        y.done  = t == runs * run_len + s.rst_len;
        return y;
      end
      y.run = int'((t - 1) / run_len);
      u = (t - 1) % run_len;
      y.test_mode = 1'b1;
      y.tp_en = s.tp_en;
      y.clk_en = 1'b0;
      if (u < s.dead) begin
        y.phase   = PH_ENTRY;
        y.scan_en = 1'b1;
        return y;
      end
      u -= s.dead;
      if (u < s.patterns * block) begin
        y.load = int'(u / block);
        w = u % block;
        if (w < load_len) begin
          y.phase   = PH_LOAD;
          y.scan_en = 1'b1;
          y.clk_en  = (w % s.div) == s.div - 1;
        end else if (w < load_len + s.dead) begin
          y.phase = PH_DEAD_BEFORE;
        end else if (w < load_len + s.dead + s.captures) begin
          y.phase  = PH_CAPTURE;
          y.clk_en = 1'b1;
        end else begin
          y.phase   = PH_DEAD_AFTER;
          y.scan_en = 1'b1;
        end
        return y;
      end
      u -= s.patterns * block;
      y.load = s.patterns;
      if (u < load_len) begin
        y.phase   = PH_UNLOAD;
        y.scan_en = 1'b1;
        y.clk_en  = (u % s.div) == s.div - 1;
      end else if (u < load_len + s.dead) begin
        y.phase = PH_END_GAP;
      end else begin
        y.phase = PH_CHECK;
      end
      return y;
    endfunction
  endclass

  // Small deterministic controller for unit tests. Flop k of path c takes
  // its own value XOR flop k + 1 of its path XOR flop k of the partner path
  // (c + 9) mod 31, plus a product term while the control points are on.
  // Indices wrap at each path's length. Optionally path 31 captures an X
  // source, which no path reads. tb_cc_stub writes the same function.
  class lbist_stub_controller extends lbist_controller;
    localparam int unsigned X_PATH = PATHS - 1;

    int unsigned length[PATHS];
    bit x_path;
    bit [MAX_PATH_LEN-1:0] flops[PATHS];

    // Injected flip of one captured bit, once (at capture edge number
    // fault_capture since arm()) or at every capture edge
    int unsigned fault_mode;  // 0 none, 1 once, 2 always
    int unsigned fault_path;
    int unsigned fault_pos;
    int unsigned fault_capture;
    int unsigned captures_seen;

    function new(int unsigned lengths[PATHS], bit x_path);
      this.length = lengths;
      this.x_path = x_path;
      fault_mode = 0;
      captures_seen = 0;
      for (int unsigned c = 0; c < PATHS; c++) flops[c] = '0;
    endfunction

    function void arm();
      captures_seen = 0;
    endfunction

    static function int unsigned partner(int unsigned path);
      return (path + 9) % (PATHS - 1);
    endfunction

    virtual function int unsigned path_length(int unsigned path);
      return length[path];
    endfunction

    virtual function bit get_flop(int unsigned path, int unsigned pos);
      return flops[path][pos];
    endfunction

    virtual function void set_flop(int unsigned path, int unsigned pos, bit value);
      flops[path][pos] = value;
    endfunction

    virtual function bit path_unknown(int unsigned path);
      return x_path && path == X_PATH;
    endfunction

    virtual function void capture(bit tp_en);
      bit [MAX_PATH_LEN-1:0] next[PATHS];
      int unsigned len;
      int unsigned other;
      int unsigned other_len;
      for (int unsigned c = 0; c < PATHS; c++) begin
        len = length[c];
        other = partner(c);
        other_len = length[other];
        next[c] = '0;
        for (int unsigned k = 0; k < len; k++) begin
          next[c][k] = flops[c][k] ^ flops[c][(k+1)%len] ^ flops[other][k%other_len] ^
              (tp_en & flops[c][(k+2)%len] & ~flops[other][(k+1)%other_len]);
        end
        if (x_path && c == X_PATH) next[c] = '0;
      end
      if (fault_mode == 2 || (fault_mode == 1 && captures_seen == fault_capture))
        next[fault_path][fault_pos] = ~next[fault_path][fault_pos];
      captures_seen++;
      flops = next;
    endfunction
  endclass

endpackage
