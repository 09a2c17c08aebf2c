`timescale 1ns / 1ps

module tb_peak;
  import lrp_pkg::*;

  localparam int unsigned LANE = 5;
  localparam int PILEUP_LATENCY = 36;
  localparam int BG_LATENCY = 22;
  localparam int PEAK_LATENCY = 30;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  ctx_t       [CONTEXTS-1:0] ctx;
  sweep_t                    sweep;
  bin_t                      sweep_bin;
  lane_bin_t                 lane_bin;
  bg_res_t                   lane_bg;
  logic                      cand_valid;
  echo_item_t                cand_item;
  echo_win_t                 cand_win;
  echo_cand_t                cand;

  lrp_pileup u_pileup (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx  (ctx),
      .i_sweep(sweep),
      .i_bin  (sweep_bin),
      .o_bin  (lane_bin)
  );

  lrp_bg u_bg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx  (ctx),
      .i_bin  (lane_bin),
      .o_bg   (lane_bg)
  );

  lrp_peak #(
      .LANE(LANE)
  ) u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (ctx),
      .i_bin         (lane_bin),
      .i_bg          (lane_bg),
      .o_cand_valid  (cand_valid),
      .o_cand        (cand_item),
      .i_win_read    (cand_valid && cand_item.has_echo),
      .i_win_read_ptr(cand_item.win),
      .o_win_data    (cand_win)
  );

  // the item with its window, read from the window store as the merge would
  always_comb begin
    cand          = '0;
    cand.ctx      = cand_item.ctx;
    cand.chan     = cand_item.chan;
    cand.last     = cand_item.last;
    cand.has_echo = cand_item.has_echo;
    cand.idx      = cand_item.idx;
    cand.flags    = cand_item.flags;
    cand.bsum     = cand_item.bsum;
    cand.pos      = cand_item.pos;
    cand.wvalid   = cand_win.wvalid;
    cand.wh       = cand_win.wh;
    cand.wr       = cand_win.wr;
    cand.wc       = cand_win.wc;
  end

  // bookkeeping
  longint cycle = 0;
  int     checks = 0;
  int     errors = 0;
  int     channels_done = 0;
  int     echoes_seen = 0;
  int     coates_bins = 0;
  int     cov_drop_near = 0;
  int     cov_replace_near = 0;
  int     cov_replace_weak = 0;
  int     cov_full_drop = 0;
  int     cov_below_thr = 0;
  int     cov_echo_limit = 0;
  int     cov_floor = 0;
  int     cov_no_block = 0;
  int     directed_empty = 0;
  int     directed_edge = 0;
  int     directed_edge_echo = 0;
  int     latency_nominal = 0;
  longint first_item_t = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: simulation did not finish within %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  // stimulus
  typedef struct {
    int   kind;
    cfg_t cfg;
    int   ctx;
    int   slot;
    int   h[BINS];
    int   r[BINS];
  } chan_t;

  chan_t chan_q[$];

  typedef struct {
    sweep_t pos;
    int h;
    int r;
    longint t;
  } sent_t;

  sent_t sent_q[$];

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic cfg_t random_cfg(input int kind);
    cfg_t c;
    c = '0;
    c.shots = SHOTS_W'(urange(8, 256));
    c.mode = MODE_MULTI_EVENT;
    c.pileup = PILEUP_NONE;
    c.echoes = 3'(urange(1, 4));
    c.gate_lo = '0;
    c.gate_hi = '1;
    if (urange(0, 2) == 0) begin
      c.gate_lo = BIN_W'(urange(0, 200));
      c.gate_hi = BIN_W'(urange(c.gate_lo + 64, 1023));
    end
    case (urange(
        0, 3
    ))
      0: begin
        for (int k = 0; k < TAPS; k++) c.taps[k] = '0;
        c.taps[3] = 8'd1;
      end
      1: begin
        c.taps[0] = 8'd1;
        c.taps[1] = 8'd4;
        c.taps[2] = 8'd10;
        c.taps[3] = 8'd16;
        c.taps[4] = 8'd10;
        c.taps[5] = 8'd4;
        c.taps[6] = 8'd1;
        c.taps[7] = 8'd0;
      end
      2: begin
        for (int k = 0; k < TAPS; k++) c.taps[k] = TAP_W'(urange(0, 255));
      end
      default: begin
        for (int k = 0; k < TAPS; k++) c.taps[k] = TAP_W'(urange(0, 3) == 0 ? 0 : urange(0, 20));
      end
    endcase
    c.k = K_W'(urange(0, 3) == 0 ? urange(0, 255) : urange(16, 96));
    c.pulse_width = PW_W'(urange(1, 15) > 8 ? urange(1, 4) : urange(1, 15));
    c.window = 2'(urange(1, 3));
    c.ns_floor = SHOTS_W'(urange(0, 3) == 0 ? urange(0, 256) : urange(0, 8));
    return c;
  endfunction

  function automatic int clamp_count(input int v);
    if (v < 0) return 0;
    if (v > 1023) return 1023;
    return v;
  endfunction

  // pulse of amplitude a and half width w at bin p, with noisy shoulders when asked
  function automatic void add_pulse(ref int h[BINS], input int p, input int a, input int w,
                                    input bit shoulders);
    for (int d = -w - 3; d <= w + 3; d++) begin
      int b;
      int v;
      b = p + d;
      if (b < 0 || b >= BINS) continue;
      if (d == 0) v = a;
      else if (d >= -w && d <= w) v = a - (a * (d < 0 ? -d : d)) / (w + 1);
      else v = 0;
      if (shoulders && v > 0) v = v + urange(-(a / 6), a / 6);
      h[b] = clamp_count(h[b] + v);
    end
  endfunction

  function automatic void make_channel(ref chan_t ch, input int kind, input int index);
    int bg;
    int n;
    ch.kind = kind;
    ch.ctx = index % CONTEXTS;
    ch.slot = index % SLOTS;
    ch.cfg = random_cfg(kind);
    bg = urange(0, 3) == 0 ? 0 : urange(0, 12);
    for (int b = 0; b < BINS; b++) begin
      ch.h[b] = bg == 0 ? 0 : urange(0, bg);
    end
    case (kind)
      1: begin
        // echoes at the first and the last bin
        ch.cfg.gate_lo = '0;
        ch.cfg.gate_hi = '1;
        add_pulse(ch.h, 0, urange(60, 400), urange(0, 3), 0);
        add_pulse(ch.h, 1023, urange(60, 400), urange(0, 3), 0);
        if (urange(0, 1) == 1) add_pulse(ch.h, urange(100, 900), urange(60, 400), 2, 0);
      end
      2: begin
        // echoes on the gate edges
        ch.cfg.gate_lo = BIN_W'(urange(1, 300));
        ch.cfg.gate_hi = BIN_W'(urange(ch.cfg.gate_lo + 100, 1022));
        add_pulse(ch.h, ch.cfg.gate_lo, urange(60, 400), urange(0, 3), 0);
        add_pulse(ch.h, ch.cfg.gate_hi, urange(60, 400), urange(0, 3), 0);
        add_pulse(ch.h, ch.cfg.gate_lo - 1, urange(60, 400), 0, 0);
        add_pulse(ch.h, ch.cfg.gate_hi + 1, urange(60, 400), 0, 0);
      end
      3: begin
        // two echoes one bin apart
        n = urange(10, 1000);
        ch.cfg.pulse_width = PW_W'(urange(1, 2));
        ch.h[n] = clamp_count(ch.h[n] + urange(50, 300));
        ch.h[n+1] = clamp_count(ch.h[n+1] + urange(50, 300));
        if (urange(0, 1) == 1) begin
          ch.h[n+3] = clamp_count(ch.h[n+3] + urange(50, 300));
        end
      end
      4: begin
        // three or four surfaces of mixed strength with noisy shoulders
        n = urange(3, 4);
        for (int i = 0; i < n; i++) begin
          add_pulse(ch.h, urange(40, 980), urange(20, 500), urange(1, 4), 1);
        end
        for (int i = 0; i < 8; i++) begin
          add_pulse(ch.h, urange(0, 1023), urange(5, 40), 0, 0);
        end
      end
      5: begin
        // flat background
        n = urange(0, 30);
        for (int b = 0; b < BINS; b++) ch.h[b] = n;
      end
      6: begin
        // no whole block inside the gate
        ch.cfg.gate_lo = BIN_W'(urange(1, 63) + 64 * urange(0, 14));
        ch.cfg.gate_hi = BIN_W'(urange(ch.cfg.gate_lo, (ch.cfg.gate_lo / 64 + 1) * 64 + 62));
        add_pulse(ch.h, urange(ch.cfg.gate_lo, ch.cfg.gate_hi), urange(60, 400), 1, 0);
      end
      7: begin
        // first photon with pile-up correction
        ch.cfg.mode   = MODE_FIRST_PHOTON;
        ch.cfg.pileup = urange(0, 4) == 0 ? PILEUP_NONE : PILEUP_COATES;
        for (int b = 0; b < BINS; b++) ch.h[b] = urange(0, 40) == 0 ? urange(0, 2) : 0;
        n = urange(1, 4);
        for (int i = 0; i < n; i++) begin
          add_pulse(ch.h, urange(0, 1023), urange(1, int'(ch.cfg.shots) / 3 + 1), urange(0, 2), 0);
        end
        if (urange(0, 2) == 0) begin
          // a bin with h at or above N - S
          n = urange(0, 1023);
          ch.h[n] = clamp_count(int'(ch.cfg.shots) / 2 + urange(0, 300));
        end
        if (ch.cfg.gate_lo > 0) begin
          ch.h[ch.cfg.gate_lo-1] = urange(0, int'(ch.cfg.shots) / 4);
        end
      end
      8: begin
        // saturated bins
        n = urange(3, 4);
        for (int i = 0; i < n; i++) begin
          add_pulse(ch.h, urange(0, 1023), urange(600, 1500), urange(0, 3), 1);
        end
      end
      9: begin
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
      end
      10: begin
        // gate on block edges, the quietest block at one edge
        n = urange(0, 6);
        ch.cfg.gate_lo = BIN_W'(64 * n);
        n = urange(n + 2, 15);
        ch.cfg.gate_hi = BIN_W'(64 * n + 63);
        for (int b = 0; b < BINS; b++) ch.h[b] = urange(8, 12);
        n = urange(0, 1) == 0 ? int'(ch.cfg.gate_lo) : int'(ch.cfg.gate_hi) - 63;
        for (int b = n; b < n + 64; b++) ch.h[b] = urange(0, 2);
        add_pulse(ch.h, urange(int'(ch.cfg.gate_lo) + 80, int'(ch.cfg.gate_hi) - 80), urange(
                  200, 400), 1, 0);
      end
      11: begin
        // empty channel, gate up to the last bin
        ch.cfg.gate_hi = '1;
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
      end
      12: begin
        // empty channel, gate ending below the last bin
        ch.cfg.gate_hi = BIN_W'(urange(int'(ch.cfg.gate_lo), 1022));
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
      end
      13: begin
        // the only nonzero filter output is at GATE_HI, through tap 3 or tap 0
        ch.cfg.gate_hi = urange(0, 1) == 0 ? '1 : BIN_W'(urange(int'(ch.cfg.gate_lo) + 3, 1022));
        for (int k = 0; k < TAPS; k++) ch.cfg.taps[k] = '0;
        n = urange(0, 1) == 0 ? 3 : 0;
        ch.cfg.taps[n] = TAP_W'(urange(1, 255));
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
        ch.h[int'(ch.cfg.gate_hi)-3+n] = urange(1, 400);
      end
      14: begin
        // all taps zero
        for (int k = 0; k < TAPS; k++) ch.cfg.taps[k] = '0;
        n = urange(1, 4);
        for (int i = 0; i < n; i++) begin
          add_pulse(ch.h, urange(0, 1023), urange(5, 600), urange(0, 4), urange(0, 1));
        end
      end
      default: begin
        n = urange(0, 6);
        for (int i = 0; i < n; i++) begin
          add_pulse(ch.h, urange(0, 1023), urange(5, 600), urange(0, 4), urange(0, 1));
        end
      end
    endcase
    if (ch.cfg.mode == MODE_MULTI_EVENT) begin
      // ingress discards events outside the gate
      for (int b = 0; b < BINS; b++) begin
        if (b < int'(ch.cfg.gate_lo) || b > int'(ch.cfg.gate_hi)) ch.h[b] = 0;
      end
    end
    for (int b = 0; b < BINS; b++) begin
      ch.r[b] = ch.h[b] == 0 ? 0 : urange(0, 31 * ch.h[b] > 32767 ? 32767 : 31 * ch.h[b]);
    end
  endfunction

  int bubble_pct = 0;

  task automatic drive_channel(input chan_t ch);
    ctx[ch.ctx].cfg = ch.cfg;
    for (int b = 0; b < BINS; b++) begin
      sent_t s;
      while (int'($urandom % 100) < bubble_pct) begin
        @(negedge i_clk);
        sweep.valid = 1'b0;
        sweep_bin   = bin_t'($urandom);
        sweep.bin   = BIN_W'($urandom);
      end
      @(negedge i_clk);
      sweep.valid = 1'b1;
      sweep.ctx = CTX_W'(ch.ctx);
      sweep.slot = SLOT_W'(ch.slot);
      sweep.bin = BIN_W'(b);
      sweep.first = b == 0;
      sweep.last = b == BINS - 1;
      sweep_bin.cnt = CNT_W'(ch.h[b]);
      sweep_bin.rsum = RSUM_W'(ch.r[b]);
      s.pos = sweep;
      s.h = ch.h[b];
      s.r = ch.r[b];
      s.t = cycle;
      sent_q.push_back(s);
    end
    @(negedge i_clk);
    sweep.valid = 1'b0;
  endtask

  // pile-up check
  typedef struct {
    int h[BINS];
    int r[BINS];
    int c[BINS];
    int cf[BINS];
    bit c_sat[BINS];
    bit floor_hit[BINS];
    longint last_t;
  } obs_t;

  obs_t obs;
  chan_t model_q[$];
  int pile_s = 0;

  typedef struct {
    bg_res_t bg;
    longint  t;
  } exp_bg_t;

  exp_bg_t exp_bg_q[$];

  typedef struct {
    echo_cand_t item;
    longint t;
    int kind;
    int gate_hi;
  } exp_item_t;

  exp_item_t exp_item_q[$];

  function automatic real coates_real(input int n, input int s, input int h);
    real d;
    d = real'(n - s);
    return -real'(n) * $ln(1.0 - real'(h) / d);
  endfunction

  // -ln(x / 65536) in 2^-16, 20 bits, by the table rules of the logarithm
  function automatic longint log_table(input int i);
    return longint'($floor($ln(1.0 + real'(i) / 64.0) / $ln(2.0) * 65536.0 + 0.5));
  endfunction

  function automatic longint log_model(input longint x);
    longint e, m, index, step, t, q, z, y;
    int lead;
    if (x == 0) return (longint'(1) << 20) - 1;
    if (x >= 65536) begin
      e = 0;
      m = 0;
    end else begin
      lead = 0;
      for (int k = 0; k < 16; k++) if (x[k]) lead = k;
      e = 16 - lead;
      m = (x << e) - 65536;
    end
    index = m >> 10;
    step = m % 1024;
    t = log_table(int'(index)) +
        ((log_table(int'(index) + 1) - log_table(int'(index))) * step + 512) / 1024;
    q = (t * 45426) / 4096;
    z = e * 726817 + 8 - q;
    y = z / 16;
    if (y >= (longint'(1) << 20)) y = (longint'(1) << 20) - 1;
    return y;
  endfunction

  // working count and fine count of a Coates bin, 0 < h < d
  function automatic void coates_model(input int n, input int d, input int h, output int c,
                                       output int cf);
    longint x, p;
    x = (longint'(d - h) * 65536) / longint'(d);
    p = longint'(n) * log_model(x);
    c = int'((p + 2048) >> 12);
    if (c > 65535) c = 65535;
    cf = int'((p + 128) >> 8);
    if (cf > (1 << 20) - 1) cf = (1 << 20) - 1;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && lane_bin.pos.valid) begin
      sent_t s;
      chan_t ch;
      cfg_t  cf;
      int    b;
      int    d;
      bit    coates;
      int    exp_c;
      int    exp_cf;
      bit    exp_sat;
      bit    exp_floor;
      if (sent_q.size() == 0) begin
        fail("pileup output without input");
      end else begin
        s  = sent_q.pop_front();
        ch = chan_q[0];
        cf = ch.cfg;
        b  = int'(lane_bin.pos.bin);
        if (lane_bin.pos != s.pos || int'(lane_bin.h) != s.h || int'(lane_bin.r) != s.r) begin
          fail($sformatf("pileup passes bin %0d wrongly", s.pos.bin));
        end
        if (cycle - s.t != PILEUP_LATENCY) begin
          fail($sformatf("pileup latency %0d, expected %0d", cycle - s.t, PILEUP_LATENCY));
        end
        if (lane_bin.pos.first) pile_s = 0;
        d = int'(cf.shots) - pile_s;
        coates = cf.mode == MODE_FIRST_PHOTON && cf.pileup == PILEUP_COATES;
        exp_sat = 0;
        exp_floor = coates && d < int'(cf.ns_floor);
        if (!coates) begin
          exp_c  = s.h * 16;
          exp_cf = s.h * 256;
        end else if (d <= 0) begin
          exp_c  = 0;
          exp_cf = 0;
        end else if (s.h >= d) begin
          exp_c   = 65535;
          exp_cf  = (1 << 20) - 1;
          exp_sat = 1;
        end else begin
          coates_model(int'(cf.shots), d, s.h, exp_c, exp_cf);
        end
        if (int'(lane_bin.c) != exp_c || int'(lane_bin.cf) != exp_cf)
          fail($sformatf(
               "bin %0d: c %0d cf %0d, expected %0d %0d", b, lane_bin.c, lane_bin.cf, exp_c, exp_cf
               ));
        // independent check of the Coates values against the real formula
        if (coates && d > 0 && s.h < d) begin
          real cr;
          real tol;
          real diff;
          real diff_fine;
          cr   = coates_real(int'(cf.shots), pile_s, s.h);
          tol  = 0.005 * cr > 0.5 ? 0.005 * cr : 0.5;
          diff = real'(lane_bin.c) / 16.0 - cr;
          if (diff < 0) diff = -diff;
          diff_fine = real'(lane_bin.cf) / 256.0 - cr;
          if (diff_fine < 0) diff_fine = -diff_fine;
          coates_bins++;
          if (diff_fine > tol) begin
            fail($sformatf(
                 "bin %0d: Coates cf %0d/256 = %f, expected %f",
                 b,
                 lane_bin.cf,
                 real'(lane_bin.cf) / 256.0,
                 cr
                 ));
          end
          if (diff > tol) begin
            fail($sformatf(
                 "bin %0d: Coates c %0d/16 = %f, expected %f (N %0d S %0d h %0d)",
                 b,
                 lane_bin.c,
                 real'(lane_bin.c) / 16.0,
                 cr,
                 cf.shots,
                 pile_s,
                 s.h
                 ));
          end
        end
        if (lane_bin.c_sat != exp_sat || lane_bin.floor_hit != exp_floor) begin
          fail($sformatf(
               "bin %0d: c_sat %0b floor_hit %0b, expected %0b %0b",
               b,
               lane_bin.c_sat,
               lane_bin.floor_hit,
               exp_sat,
               exp_floor
               ));
        end
        checks++;
        pile_s = pile_s + s.h;
        obs.h[b] = int'(lane_bin.h);
        obs.r[b] = int'(lane_bin.r);
        obs.c[b] = int'(lane_bin.c);
        obs.cf[b] = int'(lane_bin.cf);
        obs.c_sat[b] = lane_bin.c_sat;
        obs.floor_hit[b] = lane_bin.floor_hit;
        if (lane_bin.pos.last) begin
          obs.last_t = cycle;
          void'(chan_q.pop_front());
          model_channel(ch, obs);
        end
      end
    end
  end

  // lane model
  typedef struct {
    int p;
    longint f;
  } cand_t;

  function automatic void model_channel(input chan_t ch, input obs_t o);
    cfg_t cf;
    bit valid[BINS];
    longint f[BINS];
    longint bsum;
    longint bmin;
    bit have;
    longint q;
    longint thr;
    int tapsum;
    cand_t list[$];
    cand_t kept[$];
    int n;
    bit sat;
    bit floor_any;
    bit psat;
    exp_bg_t eb;
    cf = ch.cfg;

    for (int b = 0; b < BINS; b++) begin
      valid[b] = b >= int'(cf.gate_lo) && b <= int'(cf.gate_hi) && !o.floor_hit[b];
    end

    // background
    have = 0;
    bmin = 0;
    for (int j = 0; j < BG_BLOCKS; j++) begin
      bit incl;
      incl = 64 * j >= int'(cf.gate_lo) && 64 * j + 63 <= int'(cf.gate_hi);
      bsum = 0;
      for (int b = 64 * j; b < 64 * j + 64; b++) begin
        bsum += o.c[b];
        if (o.floor_hit[b]) incl = 0;
      end
      if (incl && (!have || bsum < bmin)) begin
        bmin = bsum;
        have = 1;
      end
    end
    q = 0;
    while ((q + 1) * (q + 1) <= bmin * 1024) q++;
    thr = bmin + ((longint'(cf.k) * q) >> 4);
    eb.bg = '0;
    eb.bg.valid = 1'b1;
    eb.bg.ctx = CTX_W'(ch.ctx);
    eb.bg.slot = SLOT_W'(ch.slot);
    eb.bg.bsum = BSUM_W'(bmin);
    eb.bg.thr = THR_W'(thr);
    eb.bg.no_block = !have;
    eb.t = o.last_t + BG_LATENCY;
    exp_bg_q.push_back(eb);

    // filter
    tapsum = 0;
    for (int k = 0; k < TAPS; k++) tapsum += int'(cf.taps[k]);
    for (int b = 0; b < BINS; b++) begin
      f[b] = 0;
      for (int k = 0; k < TAPS; k++) begin
        int x;
        x = b + k - 3;
        if (x >= 0 && x < BINS && valid[x]) f[b] += longint'(cf.taps[k]) * longint'(o.c[x]);
      end
    end

    // maxima and capture
    for (int b = 0; b < BINS; b++) begin
      bit lok;
      bit rok;
      bit stronger_near;
      int weakest;
      if (!valid[b]) continue;
      lok = b == 0 || !valid[b-1] || f[b] >= f[b-1];
      rok = b == BINS - 1 || !valid[b+1] || f[b] > f[b+1];
      if (!(lok && rok && f[b] > 0)) continue;
      stronger_near = 0;
      foreach (list[i]) begin
        if (b - list[i].p <= int'(cf.pulse_width) && list[i].f >= f[b]) stronger_near = 1;
      end
      if (stronger_near) begin
        cov_drop_near++;
        continue;
      end
      for (int i = list.size() - 1; i >= 0; i--) begin
        if (b - list[i].p <= int'(cf.pulse_width)) begin
          list.delete(i);
          cov_replace_near++;
        end
      end
      if (list.size() < CANDIDATES) begin
        list.push_back('{b, f[b]});
      end else begin
        weakest = 0;
        foreach (list[i]) begin
          if (list[i].f < list[weakest].f || (list[i].f == list[weakest].f && list[i].p > list[weakest].p)) begin
            weakest = i;
          end
        end
        if (f[b] > list[weakest].f) begin
          list.delete(weakest);
          list.push_back('{b, f[b]});
          cov_replace_weak++;
        end else begin
          cov_full_drop++;
        end
      end
    end

    // channel end: threshold, merge, keep, order
    for (int i = list.size() - 1; i >= 0; i--) begin
      if (64 * list[i].f < thr * longint'(tapsum)) begin
        list.delete(i);
        cov_below_thr++;
      end
    end
    begin
      bit merged;
      merged = 1;
      while (merged) begin
        merged = 0;
        for (int i = 0; i < list.size() && !merged; i++) begin
          for (int j = 0; j < list.size() && !merged; j++) begin
            if (i != j && list[j].p > list[i].p && list[j].p - list[i].p <= int'(cf.pulse_width)) begin
              if (list[i].f >= list[j].f) list.delete(j);
              else list.delete(i);
              merged = 1;
            end
          end
        end
      end
    end
    // strongest first, earlier bin first on a tie
    for (int i = 0; i < list.size(); i++) begin
      for (int j = i + 1; j < list.size(); j++) begin
        if (list[j].f > list[i].f || (list[j].f == list[i].f && list[j].p < list[i].p)) begin
          cand_t tmp;
          tmp = list[i];
          list[i] = list[j];
          list[j] = tmp;
        end
      end
    end
    n = int'(cf.echoes) > MAX_ECHOES ? MAX_ECHOES : int'(cf.echoes);
    if (list.size() < n) n = list.size();
    else if (list.size() > n) cov_echo_limit++;
    for (int i = 0; i < n; i++) kept.push_back(list[i]);
    kept.sort() with (item.p);

    sat = 0;
    floor_any = 0;
    psat = 0;
    if (!have) cov_no_block++;
    for (int b = 0; b < BINS; b++) begin
      if (o.h[b] == 1023) sat = 1;
      if (o.floor_hit[b]) floor_any = 1;
      if (o.c_sat[b]) psat = 1;
    end

    for (int i = 0; i < (n == 0 ? 1 : n); i++) begin
      exp_item_t e;
      e.item = '0;
      e.item.ctx = CTX_W'(ch.ctx);
      e.item.chan = CH_W'(8 * ch.slot + LANE);
      e.item.last = i == (n == 0 ? 0 : n - 1);
      e.item.has_echo = n != 0;
      e.item.idx = 2'(i);
      e.item.flags.saturated = sat;
      e.item.flags.no_block = !have;
      e.item.flags.floor_hit = floor_any;
      e.item.flags.pileup_sat = psat;
      e.item.bsum = BSUM_W'(bmin);
      if (n != 0) begin
        e.item.pos = BIN_W'(kept[i].p);
        for (int k = 0; k < WIN_BINS; k++) begin
          int x;
          x = kept[i].p - WIN_HALF + k;
          if (x >= 0 && x < BINS && valid[x]) begin
            e.item.wvalid[k] = 1'b1;
            e.item.wh[k] = CNT_W'(o.h[x]);
            e.item.wr[k] = RSUM_W'(o.r[x]);
            e.item.wc[k] = CF_W'(o.cf[x]);
          end
        end
      end
      e.t = o.last_t + PEAK_LATENCY + i;
      e.kind = ch.kind;
      e.gate_hi = int'(cf.gate_hi);
      exp_item_q.push_back(e);
    end
  endfunction

  // step model of the peak input: the list of a channel is complete at its thirteenth step after bin 1023
  localparam int END_STEPS = 13;
  localparam int POST_CYCLES = 8;
  int     steps_left = 0;
  bit     chan_open = 0;
  longint end_q          [$];
  longint bg_seen_q      [$];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      bit st;
      st = lane_bin.pos.valid || (steps_left > 0 && !chan_open);
      if (st && steps_left > 0) begin
        steps_left--;
        if (steps_left == 0) end_q.push_back(cycle);
      end
      if (lane_bin.pos.valid && lane_bin.pos.last) steps_left = END_STEPS;
      if (lane_bin.pos.valid) chan_open = !lane_bin.pos.last;
    end
  end

  // result checks
  always @(posedge i_clk) begin
    if (i_rst_n && lane_bg.valid) begin
      exp_bg_t e;
      if (exp_bg_q.size() == 0) begin
        fail("background result without a channel");
      end else begin
        e = exp_bg_q.pop_front();
        if (lane_bg != e.bg) begin
          fail($sformatf(
               "background: got B %0d T %0d nb %0d ctx %0d slot %0d, expected B %0d T %0d nb %0d ctx %0d slot %0d",
               lane_bg.bsum,
               lane_bg.thr,
               lane_bg.no_block,
               lane_bg.ctx,
               lane_bg.slot,
               e.bg.bsum,
               e.bg.thr,
               e.bg.no_block,
               e.bg.ctx,
               e.bg.slot
               ));
        end
        if (cycle != e.t) fail($sformatf("background latency off by %0d", cycle - e.t));
        bg_seen_q.push_back(cycle);
        checks++;
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && cand_valid) begin
      exp_item_t e;
      if (exp_item_q.size() == 0) begin
        fail("item without a channel");
      end else begin
        e = exp_item_q.pop_front();
        if (cand != e.item) begin
          fail($sformatf(
               "item chan %0d idx %0d: got has %0b last %0b pos %0d flags %b bsum %0d wvalid %b, expected has %0b last %0b pos %0d flags %b bsum %0d wvalid %b",
               e.item.chan,
               e.item.idx,
               cand.has_echo,
               cand.last,
               cand.pos,
               cand.flags,
               cand.bsum,
               cand.wvalid,
               e.item.has_echo,
               e.item.last,
               e.item.pos,
               e.item.flags,
               e.item.bsum,
               e.item.wvalid
               ));
          if (cand.wh != e.item.wh || cand.wr != e.item.wr || cand.wc != e.item.wc) begin
            $display("  window differs: got c %p expected c %p", cand.wc, e.item.wc);
          end
        end
        if (e.item.idx == 0) begin
          longint ready;
          if (end_q.size() == 0 || bg_seen_q.size() == 0) begin
            fail("item before its channel end or background");
          end else begin
            ready = end_q[0] > bg_seen_q[0] ? end_q[0] : bg_seen_q[0];
            void'(end_q.pop_front());
            void'(bg_seen_q.pop_front());
            first_item_t = ready + POST_CYCLES;
            if (cycle != ready + POST_CYCLES) begin
              fail($sformatf("item latency off by %0d", cycle - ready - POST_CYCLES));
            end
            if (ready + POST_CYCLES == e.t) latency_nominal++;
          end
        end else if (cycle != first_item_t + e.item.idx) begin
          fail("items of a channel not on consecutive cycles");
        end
        // channels without a nonzero filter output, and one with it at GATE_HI alone
        if (e.kind == 11 || e.kind == 12 || e.kind == 14) begin
          if (cand.has_echo)
            fail($sformatf(
                 "chan %0d: echo at %0d without a nonzero filter output", e.item.chan, cand.pos));
          directed_empty++;
          checks++;
        end
        if (e.kind == 13) begin
          if (cand.has_echo && int'(cand.pos) != e.gate_hi)
            fail($sformatf(
                 "chan %0d: echo at %0d, the only nonzero filter output is at %0d",
                 e.item.chan,
                 cand.pos,
                 e.gate_hi
                 ));
          if (cand.has_echo) directed_edge_echo++;
          directed_edge++;
          checks++;
        end
        if (cand.has_echo) echoes_seen++;
        if (cand.last) channels_done++;
        checks++;
      end
    end
  end

  // sequence
  localparam int KINDS = 15;
  int kinds_count[KINDS];

  initial begin
    int channels;
    int index;
    ctx = '0;
    sweep = '0;
    sweep_bin = '0;
    if (!$value$plusargs("channels=%d", channels)) channels = 160;
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (3) @(negedge i_clk);

    index = 0;
    for (int i = 0; i < channels; i++) begin
      chan_t ch;
      int kind;
      kind = i < 2 * KINDS ? i % KINDS : urange(0, KINDS + 2);
      if (kind >= KINDS) kind = 0;
      kinds_count[kind]++;
      make_channel(ch, kind, index);
      index++;
      bubble_pct = urange(0, 3) == 0 ? urange(1, 60) : 0;
      chan_q.push_back(ch);
      drive_channel(ch);
      // back to back, or a gap that lets the flush run alone
      if (urange(0, 2) == 0) repeat (urange(1, 40)) @(negedge i_clk);
    end
    repeat (200) @(negedge i_clk);

    if (exp_item_q.size() != 0 || exp_bg_q.size() != 0 || sent_q.size() != 0) begin
      fail($sformatf(
           "left over: %0d items, %0d backgrounds, %0d bins",
           exp_item_q.size(),
           exp_bg_q.size(),
           sent_q.size()
           ));
    end
    if (channels_done != channels)
      fail($sformatf("%0d of %0d channels finished", channels_done, channels));
    $display("channels %0d, echoes %0d, Coates bins %0d, kinds %p", channels_done, echoes_seen,
             coates_bins, kinds_count);
    $display("capture: near drops %0d, near replacements %0d, weakest replaced %0d, full drops %0d",
             cov_drop_near, cov_replace_near, cov_replace_weak, cov_full_drop);
    $display("channel end: below threshold %0d, echo limit hit %0d, no block %0d", cov_below_thr,
             cov_echo_limit, cov_no_block);
    $display("channels with the nominal item latency %0d", latency_nominal);
    $display(
        "directed: empty channel items %0d, GATE_HI-only items %0d (with an echo at GATE_HI %0d)",
        directed_empty, directed_edge, directed_edge_echo);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
