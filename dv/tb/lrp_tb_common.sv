package lrp_tb_common_pkg;
  import lrp_pkg::*;

  localparam real CLK_NS = 1.876;
  localparam int unsigned LATENCY_LIMIT_CYCLES = 13325;
  localparam int unsigned TABLE_WORDS = 1072;

  // The lane monitor, when it is built in, writes every channel that leaves the pile-up correction to this file
  // while it is open, and counts the channels written.
  int lane_bins_fd;
  int unsigned lane_bins_channels;

  // The candidate monitor at the input of the coincidence filter writes every candidate to this file while it is
  // open, and counts the items written.
  int coinc_cands_fd;
  int unsigned coinc_cands_items;

  // errors raised by the testbench itself
  int unsigned tb_errors = 0;
  int unsigned tb_checks = 0;
  int unsigned tb_max_errors = 20;

  function automatic void fail(string msg);
    tb_errors++;
    $error("%s", msg);
    if (tb_errors >= tb_max_errors) $fatal(1, "too many failures, stopping");
  endfunction

  function automatic void check(bit ok, string msg);
    tb_checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic bit [31:0] ev_word(bit [1:0] flags, bit [7:0] tag, bit [6:0] chan,
                                        bit [14:0] ts);
    return {flags, tag, chan, ts};
  endfunction

  // event word of a zoom point, bit 31 carrying timestamp bit 15
  function automatic bit [31:0] ev_word_long(bit flag0, bit [7:0] tag, bit [6:0] chan, bit [15:0] ts);
    return {ts[15], flag0, tag, chan, ts[14:0]};
  endfunction

  // Random numbers of one testbench component. Each component draws from its own generator, seeded from the
  // test's +seed and the component's name, so a change of design timing or of the simulator moves no draw of
  // another component. The sequence is SplitMix64, which both simulators compute alike.
  class lrp_rng;
    local bit [63:0] state;
    local bit [63:0] draws;
    string name;

    function new(string name, int unsigned salt = 0);
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      this.name = name;
      state = hash(name) ^ (64'(seed) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(salt) << 32);
      draws = 0;
    endfunction

    // FNV-1a of the name
    static function bit [63:0] hash(string text);
      bit [63:0] h = 64'hCBF2_9CE4_8422_2325;
      for (int i = 0; i < text.len(); i++) h = (h ^ 64'(text[i])) * 64'h0000_0100_0000_01B3;
      return h;
    endfunction

    function bit [63:0] u64();
      bit [63:0] z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      draws++;
      return z ^ (z >> 31);
    endfunction

    function bit [31:0] u32();
      bit [63:0] z = u64();
      return z[63:32];
    endfunction

    // a value from lo to hi, both included, in either order as $urandom_range takes them
    function int unsigned range(int unsigned a, int unsigned b = 0);
      bit [63:0] lo = 64'((a < b) ? a : b);
      bit [63:0] span = 64'((a < b) ? b : a) - lo + 64'd1;
      return int'(lo + ((64'(u32()) * span) >> 32));
    endfunction

    // uniform in (0, 1)
    function real uniform();
      return (real'(u32()) + 0.5) / 4294967296.0;
    endfunction

    function bit [63:0] count();
      return draws;
    endfunction
  endclass

  // Digest of a drawn scene: a component folds every value it draws or derives into it, and a test prints it, so
  // that two builds can be shown to draw the same scene at one seed.
  class lrp_digest;
    local bit [63:0] h = 64'hCBF2_9CE4_8422_2325;
    longint unsigned items = 0;

    function void add(bit [63:0] value);
      for (int i = 0; i < 8; i++) h = (h ^ 64'(value[8*i+:8])) * 64'h0000_0100_0000_01B3;
      items++;
    endfunction

    function bit [63:0] value();
      return h;
    endfunction
  endclass

  // one shot as the driver presents it
  class tb_shot;
    bit [31:0] words[$];
    bit [7:0] tag;
    bit send_marker = 1;
    int unsigned gap_before = 0;
    // the marker is presented no earlier than this cycle
    longint marker_at = 0;
  endclass

  // one calibration table image
  class lrp_table;
    bit [31:0] w[TABLE_WORDS];

    function void set_row(int ch, int k, int offset, int gain_dev);
      w[ch*16+k] = {gain_dev[15:0], offset[15:0]};
    endfunction

    function void set_walk(int j, int value);
      int word = 1056 + j / 2;
      if (j % 2 == 0) w[word][15:0] = value[15:0];
      else w[word][31:16] = value[15:0];
    endfunction

    // a loop, because the simulator used for coverage unrolls a whole-array compare at every use
    function bit same(lrp_table other);
      foreach (w[i]) if (w[i] != other.w[i]) return 0;
      return 1;
    endfunction

    function int offset(int ch, int k);
      return $signed(w[ch*16+k][15:0]);
    endfunction

    function int gain_dev(int ch, int k);
      return $signed(w[ch*16+k][31:16]);
    endfunction

    function int walk(int j);
      bit [31:0] x = w[1056+j/2];
      return (j % 2 == 0) ? int'($signed(x[15:0])) : int'($signed(x[31:16]));
    endfunction

    function lrp_table copy();
      lrp_table t = new();
      t.w = w;
      return t;
    endfunction
  endclass

  // shadowed configuration as latched at a point start
  typedef struct {
    int shots;
    bit mode;
    bit pileup;
    bit dump;
    int echoes;
    int gate_lo;
    int gate_hi;
    int taps[8];
    int k;
    int pulse_width;
    int window;
    int ref_lo;
    int ref_hi;
    int ref_min;
    int ns_floor;
    bit track;
    int track_shift;
    int track_margin;
    int walk_shift;
    int t_base;
    int t_shift;
    bit zoom;
    int coarse_shots;
    int min_count;
    bit coinc_en;
    bit coinc_drop;
    int coinc_need;
    bit coinc_space;
    bit coinc_prev;
    bit coinc_diag;
    int coinc_window;
    int coinc_strong;
    bit xyz;
  } dv_cfg_t;

  // sparse byte-addressed memory in 16-byte words
  class tb_memory;
    bit [127:0] m[bit [27:0]];

    function bit [127:0] read16(bit [31:0] addr);
      return m.exists(addr[31:4]) ? m[addr[31:4]] : '0;
    endfunction

    function void write16(bit [31:0] addr, bit [127:0] data, bit [15:0] strb);
      bit [127:0] old = read16(addr);
      for (int b = 0; b < 16; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
      m[addr[31:4]] = old;
    endfunction

    function bit [31:0] read32(bit [31:0] addr);
      bit [127:0] x = read16(addr);
      return x[32*addr[3:2]+:32];
    endfunction

    function void write32(bit [31:0] addr, bit [31:0] data);
      bit [127:0] x = '0;
      x[32*addr[3:2]+:32] = data;
      write16(addr, x, 16'hf << (4 * addr[3:2]));
    endfunction

    function byte unsigned read8(bit [31:0] addr);
      bit [127:0] x = read16(addr);
      return x[8*addr[3:0]+:8];
    endfunction
  endclass

endpackage
