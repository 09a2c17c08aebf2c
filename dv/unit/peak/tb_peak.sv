`timescale 1ns / 1ps

module tb_peak;
  import lrp_pkg::*;

  localparam int unsigned LANE = 5;
  localparam int PILEUP_LATENCY = 36;
  localparam int BG_LATENCY = 22;
  localparam int PEAK_LATENCY = 30;
  localparam int LOCAL_POST_EXTRA = 33;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  ctx_t       [          CONTEXTS-1:0] ctx;
  sweep_t                              sweep;
  bin_t                                sweep_bin;
  zinfo_t                              sweep_zinfo;
  logic                                sweep_flag;
  lane_bin_t                           lane_bin;
  logic                                lane_coarse_sat;
  logic                                lane_flag;
  bg_res_t                             lane_bg;
  root_req_t                           lane_root_req;
  root_res_t                           lane_root_res;
  logic       [LOCAL_REJECT_INC_W-1:0] lane_reject_inc;
  logic                                cand_valid;
  echo_item_t                          cand_item;
  echo_win_t                           cand_win;
  echo_cand_t                          cand;

  lrp_pileup u_pileup (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx),
      .i_sweep     (sweep),
      .i_bin       (sweep_bin),
      .i_zinfo     (sweep_zinfo),
      .i_ecc       (sweep_flag),
      .o_bin       (lane_bin),
      .o_coarse_sat(lane_coarse_sat),
      .o_ecc       (lane_flag)
  );

  lrp_bg u_bg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (ctx),
      .i_bin     (lane_bin),
      .o_bg      (lane_bg),
      .i_root_req(lane_root_req),
      .o_root_res(lane_root_res)
  );

  lrp_peak #(
      .LANE(LANE)
  ) u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (ctx),
      .i_bin         (lane_bin),
      .i_coarse_sat  (lane_coarse_sat),
      .i_ecc         (lane_flag),
      .i_bg          (lane_bg),
      .o_root_req    (lane_root_req),
      .i_root_res    (lane_root_res),
      .o_reject_inc  (lane_reject_inc),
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
    cand.rank     = cand_item.rank;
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
  int     cov_many = 0;
  int     cov_eight = 0;
  int     cov_tie = 0;
  int     cov_floor = 0;
  int     cov_no_block = 0;
  int     directed_empty = 0;
  int     directed_edge = 0;
  int     directed_edge_echo = 0;
  int     latency_nominal = 0;
  int     zoom_channels = 0;
  int     cov_zoom_echo = 0;
  int     cov_high_echo = 0;
  int     cov_run_cut = 0;
  int     cov_page_edge = 0;
  int     cov_fold_bins = 0;
  int     cov_run_starts = 0;
  int     cov_gate_clamp = 0;
  int     cov_adjacent_max = 0;
  int     local_channels = 0;
  int     local_rejects = 0;
  int     cov_local_raised_pass = 0;
  int     cov_local_end_block = 0;
  int     cov_local_few_bins = 0;
  int     cov_local_cut_member = 0;
  int     cov_local_own_level = 0;
  int     cov_local_cut_level = 0;
  int     cov_local_fold_level = 0;
  int     cov_local_other_run = 0;
  int     cov_local_no_level = 0;
  int     flag_kinds[4];
  int     flag_echo_items = 0;
  // lanes_peak_local adds the local threshold to the random channels and its own kinds
  bit     local_cases = 0;
  bit     must_seen = 0;
  int     directed_rejects = 0;
  int     directed_passes = 0;
  int     must_sent = 0;
  int     need_sent = 0;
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
  // a zoom channel also carries its page layout: the time bin, use, run start and run
  // number of every buffer bin, from the page mask by the rules of the specification
  typedef struct {
    int               kind;
    cfg_t             cfg;
    int               ctx;
    int               slot;
    int               h[BINS];
    int               r[BINS];
    bit               short_point;
    int               n_fine;
    logic [PAGES-1:0] mask;
    bit               coarse_sat;
    bit               coarse_stuck;
    int               tb[BINS];
    bit               used[BINS];
    bit               rstart[BINS];
    int               rid[BINS];
    // directed local cases: time bins where no echo may be reported, an echo that must be,
    // and the rejected entries the channel must count at least
    int               quiet_lo;
    int               quiet_hi;
    int               must_t;
    int               reject_need;
    // bin flags of the histogram read, and their kind: 0 none, 1 uncorrectable bins read as
    // zero, 2 every bin of a marked channel, 3 the bins from an uncorrectable read to the end
    bit               flag[BINS];
    int               flag_kind;
  } chan_t;

  chan_t chan_q[$];

  typedef struct {
    sweep_t pos;
    int h;
    int r;
    bit flag;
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
    c.gate_hi = TBIN_W'(BINS - 1);
    if (urange(0, 2) == 0) begin
      c.gate_lo = TBIN_W'(urange(0, 200));
      c.gate_hi = TBIN_W'(urange(c.gate_lo + 64, 1023));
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
    if (local_cases) c.local_thr = urange(0, 3) == 0;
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

  // gate of a point without zoom, where a value above the last bin acts as the last bin
  function automatic int eff_gate(input cfg_t c, input logic [TBIN_W-1:0] gate);
    if (!c.zoom && int'(gate) > BINS - 1) return BINS - 1;
    return int'(gate);
  endfunction

  // pulse of amplitude a and half width w at time bin t of a whole zoom range
  function automatic void add_time_pulse(ref int th[TBINS], input int t, input int a, input int w,
                                         input bit shoulders);
    for (int d = -w - 3; d <= w + 3; d++) begin
      int x;
      int v;
      x = t + d;
      if (x < 0 || x >= TBINS) continue;
      if (d == 0) v = a;
      else if (d >= -w && d <= w) v = a - (a * (d < 0 ? -d : d)) / (w + 1);
      else v = 0;
      if (shoulders && v > 0) v = v + urange(-(a / 6), a / 6);
      th[x] = clamp_count(th[x] + v);
    end
  endfunction

  function automatic logic [PAGES-1:0] random_mask(input int pages);
    logic [PAGES-1:0] m;
    int q;
    m = '0;
    case (urange(
        0, 2
    ))
      0: while ($countones(m) < pages) m[urange(0, PAGES-1)] = 1'b1;
      1: begin
        q = urange(0, PAGES - pages);
        for (int i = 0; i < pages; i++) m[q+i] = 1'b1;
      end
      default: begin
        // runs of one to three pages with gaps between them
        q = urange(0, 4);
        while ($countones(
            m
        ) < pages && q < PAGES) begin
          for (int i = urange(1, 3); i > 0 && q < PAGES && $countones(m) < pages; i--) begin
            m[q] = 1'b1;
            q++;
          end
          q += urange(1, 3);
        end
      end
    endcase
    return m;
  endfunction

  // segment s holds the s-th lowest selected page, and a used segment whose page is not one
  // above the page before it starts a run
  // a point without a fine shot has no page
  function automatic void set_layout(ref chan_t ch);
    int pages[$];
    int run;
    if (ch.cfg.zoom && !ch.short_point) begin
      for (int q = 0; q < PAGES; q++) if (ch.mask[q]) pages.push_back(q);
    end
    run = -1;
    for (int b = 0; b < BINS; b++) begin
      int sg;
      int o;
      sg = b / PAGE_BINS;
      o = b % PAGE_BINS;
      ch.used[b] = 1'b1;
      ch.rstart[b] = 1'b0;
      if (!ch.cfg.zoom) begin
        ch.tb[b]  = b;
        ch.rid[b] = 0;
      end else if (sg < pages.size()) begin
        ch.tb[b] = PAGE_BINS * pages[sg] + o;
        if (o == 0 && (sg == 0 || pages[sg] != pages[sg-1] + 1)) begin
          ch.rstart[b] = 1'b1;
          run++;
        end
        ch.rid[b] = run;
      end else begin
        ch.used[b] = 1'b0;
        ch.tb[b]   = -1;
        ch.rid[b]  = -1;
      end
    end
  endfunction

  // buffer bin of time bin t on a selected page, or -1
  function automatic int bin_of(input chan_t ch, input int t);
    for (int sg = 0; sg < SEGMENTS; sg++) begin
      if (ch.used[PAGE_BINS*sg] && ch.tb[PAGE_BINS*sg] / PAGE_BINS == t / PAGE_BINS)
        return PAGE_BINS * sg + t % PAGE_BINS;
    end
    return -1;
  endfunction

  // fold bin of the run that holds the lowest selected page at or above page q, or -1
  function automatic int fold_of(input chan_t ch, input int q);
    for (int sg = 0; sg < SEGMENTS; sg++) begin
      if (ch.used[PAGE_BINS*sg] && ch.tb[PAGE_BINS*sg] / PAGE_BINS >= q) begin
        while (!ch.rstart[PAGE_BINS*sg]) sg--;
        return PAGE_BINS * sg;
      end
    end
    return -1;
  endfunction

  // fine events of a whole time range into the buffer, by the event rules of a zoom point
  function automatic void map_events(ref chan_t ch, input int th[TBINS]);
    for (int b = 0; b < BINS; b++) ch.h[b] = 0;
    if (ch.short_point) return;
    for (int t = 0; t < TBINS; t++) begin
      int b;
      if (th[t] == 0 || t > int'(ch.cfg.gate_hi)) continue;
      b = t >= int'(ch.cfg.gate_lo) ? bin_of(ch, t) : -1;
      if (b < 0 && ch.cfg.mode == MODE_FIRST_PHOTON) b = fold_of(ch, t / PAGE_BINS);
      if (b >= 0) ch.h[b] = clamp_count(ch.h[b] + th[t]);
    end
  endfunction

  // a time bin on a selected page, often near a page edge
  function automatic int page_time(input chan_t ch);
    int pages[$];
    int o;
    for (int q = 0; q < PAGES; q++) if (ch.mask[q]) pages.push_back(q);
    if (pages.size() == 0) return urange(0, TBINS - 1);
    o = urange(0, 2) == 0 ? (urange(0, 1) == 0 ? urange(0, 3) : urange(124, 127)) : urange(0, 127);
    return PAGE_BINS * pages[urange(0, pages.size()-1)] + o;
  endfunction

  localparam int ZOOM_KIND = 18;

  function automatic void make_zoom_channel(ref chan_t ch, input int kind);
    int th [TBINS];
    int bg;
    int n;
    int q;
    ch.cfg.zoom = 1'b1;
    ch.n_fine = urange(1, 250);
    ch.mask = random_mask(urange(1, SEGMENTS));
    ch.cfg.gate_lo = '0;
    ch.cfg.gate_hi = TBIN_W'(TBINS - 1);
    if (urange(0, 2) == 0) begin
      ch.cfg.gate_lo = TBIN_W'(urange(0, 700));
      ch.cfg.gate_hi = TBIN_W'(urange(int'(ch.cfg.gate_lo) + 64, TBINS - 1));
    end
    bg = urange(0, 3) == 0 ? 0 : urange(0, 12);
    for (int t = 0; t < TBINS; t++) th[t] = bg == 0 ? 0 : urange(0, bg);
    case (kind - ZOOM_KIND)
      0: begin
        // surfaces on the selected pages
        n = urange(1, 6);
        for (int i = 0; i < n; i++) begin
          add_time_pulse(th, page_time(ch), urange(5, 600), urange(0, 4), urange(0, 1));
        end
      end
      1: begin
        // first photon, early returns folded into the runs
        ch.cfg.mode   = MODE_FIRST_PHOTON;
        ch.cfg.pileup = urange(0, 4) == 0 ? PILEUP_NONE : PILEUP_COATES;
        if (urange(0, 1) == 0) ch.cfg.gate_lo = TBIN_W'(urange(1, 400));
        for (int t = 0; t < TBINS; t++) th[t] = urange(0, 60) == 0 ? urange(0, 2) : 0;
        n = urange(1, 4);
        for (int i = 0; i < n; i++) begin
          add_time_pulse(th, page_time(ch), urange(1, ch.n_fine / 3 + 1), urange(0, 2), 0);
        end
        if (urange(0, 2) == 0) begin
          // a steady background without correction, quiet only on the first block of every run,
          // which holds the run's fold bin and is left out of the background
          ch.cfg.pileup  = PILEUP_NONE;
          ch.cfg.gate_lo = '0;
          for (int t = 0; t < TBINS; t++) th[t] = urange(1, 3);
          for (int x = 0; x < PAGES; x++) begin
            if (ch.mask[x] && (x == 0 || !ch.mask[x-1])) begin
              for (int t = PAGE_BINS * x; t < PAGE_BINS * x + BG_BLOCK_BINS; t++) th[t] = 0;
            end
          end
        end else begin
          add_time_pulse(th, urange(0, int'(ch.cfg.gate_lo) + 20), urange(1, ch.n_fine / 2 + 1), 1,
                         0);
        end
        if (urange(0, 2) == 0) begin
          n = page_time(ch);
          th[n] = clamp_count(th[n] + ch.n_fine / 2 + urange(0, 300));
        end
      end
      2: begin
        // no fine shot: the masks count as empty and the buffer holds nothing
        ch.short_point = 1'b1;
        ch.n_fine = 0;
        if (urange(0, 1) == 0) ch.cfg.mode = MODE_FIRST_PHOTON;
        if (ch.cfg.mode == MODE_FIRST_PHOTON && urange(0, 1) == 0) ch.cfg.pileup = PILEUP_COATES;
      end
      3: begin
        // no page selected, every fine event counted out
        ch.mask = '0;
        add_time_pulse(th, urange(0, TBINS - 1), urange(5, 600), urange(0, 4), 0);
      end
      4: begin
        // two runs, surfaces on both sides of the gap and across a page edge inside a run
        // single-bin surfaces on the last bin of a run and the first of the next one make two
        // maxima on adjacent steps
        n = urange(0, 2);
        if (n == 0) ch.cfg.mode = MODE_FIRST_PHOTON;
        if (n == 1) begin
          ch.cfg.gate_lo = '0;
          ch.cfg.gate_hi = TBIN_W'(TBINS - 1);
          for (int k = 0; k < TAPS; k++) ch.cfg.taps[k] = '0;
          ch.cfg.taps[3] = TAP_W'(urange(1, 255));
        end
        ch.mask = '0;
        q = urange(0, 9);
        for (int i = urange(1, 3); i > 0; i--) ch.mask[q++] = 1'b1;
        q += urange(1, 2);
        for (int i = urange(1, 3); i > 0 && q < PAGES; i--) ch.mask[q++] = 1'b1;
        for (int x = 0; x < PAGES; x++) begin
          if (!ch.mask[x]) continue;
          if (n == 1) begin
            if (x == 0 || !ch.mask[x-1]) th[PAGE_BINS*x] += urange(50, 400);
            if (x == PAGES - 1 || !ch.mask[x+1]) th[PAGE_BINS*x+PAGE_BINS-1] += urange(50, 400);
          end else if (x == 0 || !ch.mask[x-1]) begin
            add_time_pulse(th, PAGE_BINS * x + urange(0, 2), urange(50, 400), urange(0, 2), 0);
          end else begin
            add_time_pulse(th, PAGE_BINS * x + urange(-2, 1), urange(50, 400), urange(0, 2), 0);
          end
          if (x == PAGES - 1 || !ch.mask[x+1]) begin
            add_time_pulse(th, PAGE_BINS * x + urange(125, 127), urange(50, 400), urange(0, 2), 0);
          end
        end
      end
      default: begin
        // the last pages, surfaces up to the end of the range and at GATE_HI
        ch.mask = random_mask(urange(0, 6)) | (PAGES'(3) << (PAGES - 2));
        while ($countones(ch.mask) > SEGMENTS) ch.mask[urange(0, PAGES-3)] = 1'b0;
        ch.cfg.gate_hi = TBIN_W'(urange(0, 1) == 0 ? TBINS - 1 : urange(TBINS - 200, TBINS - 1));
        ch.cfg.gate_lo = TBIN_W'(urange(0, 1000));
        add_time_pulse(th, int'(ch.cfg.gate_hi), urange(50, 400), urange(0, 2), 0);
        add_time_pulse(th, urange(TBINS - 6, TBINS - 1), urange(50, 400), urange(0, 2), 0);
        add_time_pulse(th, page_time(ch), urange(50, 400), urange(0, 2), 0);
      end
    endcase
    set_layout(ch);
    map_events(ch, th);
  endfunction

  localparam int LOCAL_KIND = ZOOM_KIND + 6;

  // flat level of every bin, in counts
  function automatic void fill_level(ref int h[BINS], input int lo, input int hi, input int level);
    for (int b = lo; b <= hi; b++) h[b] = clamp_count(level + urange(-(level / 4), level / 4));
  endfunction

  // a weak echo of a block edge, near the edge shared with the block beside it
  function automatic int edge_bin(input int block, input bit upper);
    return upper ? 64 * block + 63 - urange(0, 20) : 64 * block + urange(0, 20);
  endfunction

  // taps centred on tap 3, so a single-bin echo peaks at its own bin
  function automatic void centred_taps(ref cfg_t c);
    for (int k = 0; k < TAPS; k++) c.taps[k] = '0;
    case (urange(
        0, 2
    ))
      0: c.taps[3] = 8'd1;
      1: begin
        c.taps[2] = 8'd1;
        c.taps[3] = 8'd2;
        c.taps[4] = 8'd1;
      end
      default: begin
        c.taps[0] = 8'd1;
        c.taps[1] = 8'd4;
        c.taps[2] = 8'd10;
        c.taps[3] = 8'd16;
        c.taps[4] = 8'd10;
        c.taps[5] = 8'd4;
        c.taps[6] = 8'd1;
      end
    endcase
  endfunction

  function automatic void make_local_channel(ref chan_t ch, input int kind);
    int base;
    int j;
    int x;
    ch.cfg.local_thr = 1'b1;
    ch.cfg.mode = MODE_MULTI_EVENT;
    ch.cfg.pileup = PILEUP_NONE;
    ch.cfg.gate_lo = '0;
    ch.cfg.gate_hi = TBIN_W'(BINS - 1);
    ch.cfg.k = K_W'(urange(16, 96));
    base = urange(0, 4);
    for (int b = 0; b < BINS; b++) ch.h[b] = 0;
    fill_level(ch.h, 0, BINS - 1, base);
    case (kind - LOCAL_KIND)
      0: begin
        // a raised block, weak echoes just outside it on both sides and one inside it
        j = urange(1, 14);
        fill_level(ch.h, 64 * j, 64 * j + 63, urange(8, 40));
        add_pulse(ch.h, edge_bin(j - 1, 1), urange(3, 80), urange(0, 2), 0);
        add_pulse(ch.h, edge_bin(j + 1, 0), urange(3, 80), urange(0, 2), 0);
        add_pulse(ch.h, 64 * j + urange(20, 44), urange(20, 120), urange(0, 2), 0);
        x = j > 7 ? urange(20, 64 * j - 140) : urange(64 * j + 200, 1000);
        add_pulse(ch.h, x, urange(200, 600), urange(0, 3), 0);
      end
      1: begin
        // raised counts in the gated part of the blocks cut by GATE_LO and GATE_HI, which are scaled
        // to 64 bins when 16 or more of their bins lie in the gate
        j = urange(1, 6);
        ch.cfg.gate_lo = TBIN_W'(64 * j + urange(1, 40));
        x = urange(j + 4, 14);
        ch.cfg.gate_hi = TBIN_W'(64 * x + urange(10, 50));
        fill_level(ch.h, int'(ch.cfg.gate_lo), 64 * j + 63, urange(10, 40));
        fill_level(ch.h, 64 * x, int'(ch.cfg.gate_hi), urange(10, 40));
        if (urange(0, 1) == 0) fill_level(ch.h, 64 * (j + 2), 64 * (j + 2) + 63, urange(5, 20));
        add_pulse(ch.h, edge_bin(j + 1, 0), urange(3, 80), urange(0, 2), 0);
        add_pulse(ch.h, edge_bin(x - 1, 1), urange(3, 80), urange(0, 2), 0);
        x = urange(64 * j + 4, int'(ch.cfg.gate_hi) - 4);
        add_pulse(ch.h, x, urange(3, 300), urange(0, 2), 0);
      end
      2: begin
        // echoes in blocks 0 and 15, whose only neighbours are blocks 1 and 14
        if (urange(0, 1) == 0) fill_level(ch.h, 64, 127, urange(8, 40));
        if (urange(0, 1) == 0) fill_level(ch.h, 896, 959, urange(8, 40));
        add_pulse(ch.h, urange(4, 59), urange(3, 80), urange(0, 2), 0);
        add_pulse(ch.h, urange(964, 1019), urange(3, 80), urange(0, 2), 0);
        add_pulse(ch.h, urange(300, 700), urange(200, 600), urange(0, 3), 0);
      end
      3: begin
        // a weak echo within a block of a strong one
        x = urange(100, 920);
        add_pulse(ch.h, x, urange(300, 1000), urange(1, 3), urange(0, 1));
        j = x / 64 + (urange(0, 1) == 0 ? -1 : 1);
        if (j < 0) j = 1;
        if (j > 15) j = 14;
        add_pulse(ch.h, urange(64 * j + 8, 64 * j + 55), urange(3, 80), urange(0, 2), 0);
        if (urange(0, 1) == 0) add_pulse(ch.h, urange(0, 1023), urange(3, 80), urange(0, 2), 0);
      end
      4: begin
        // zoom: two runs of pages, the lower or the upper one raised, weak echoes at both sides of the
        // run boundary, which lie in adjacent buffer blocks of different runs
        int th[TBINS];
        int first_pages;
        int gap;
        int high;
        int low;
        ch.cfg.zoom = 1'b1;
        ch.cfg.gate_hi = TBIN_W'(TBINS - 1);
        ch.n_fine = urange(50, 250);
        ch.mask = '0;
        x = urange(0, 8);
        first_pages = urange(1, 3);
        gap = urange(1, 2);
        for (int i = 0; i < first_pages; i++) ch.mask[x+i] = 1'b1;
        j = x + first_pages + gap;
        for (int i = urange(1, 3); i > 0 && j < PAGES; i--) ch.mask[j++] = 1'b1;
        high = urange(10, 40);
        low  = urange(0, 3);
        if (urange(0, 1) == 0) begin
          int t = high;
          high = low;
          low  = t;
        end
        for (int t = 0; t < TBINS; t++) th[t] = t / PAGE_BINS < x + first_pages ? high : low;
        for (int t = 0; t < TBINS; t++) begin
          th[t] = clamp_count(th[t] + urange(-(th[t] / 4), th[t] / 4));
        end
        j = PAGE_BINS * (x + first_pages);
        add_time_pulse(th, j - urange(3, 30), urange(3, 80), urange(0, 2), 0);
        j = PAGE_BINS * (x + first_pages + gap);
        add_time_pulse(th, j + urange(3, 30), urange(3, 80), urange(0, 2), 0);
        add_time_pulse(th, page_time(ch), urange(100, 400), urange(0, 2), 0);
        set_layout(ch);
        map_events(ch, th);
      end
      5: begin
        // a flat stretch of 128 bins or more from GATE_LO = 24, which cuts block 0 to 40 valid bins,
        // and nothing else below it
        int hi;
        int level;
        centred_taps(ch.cfg);
        ch.cfg.gate_lo = TBIN_W'(24);
        hi = 24 + urange(128, 300) - 1;
        level = urange(20, 40);
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
        for (int b = 24; b <= hi; b++) ch.h[b] = level + urange(-1, 1);
        add_pulse(ch.h, urange(hi + 100, 1000), urange(200, 600), urange(0, 2), 0);
        ch.quiet_lo = 24;
        ch.quiet_hi = hi + WIN_HALF + 1;
        ch.reject_need = 1;
      end
      6: begin
        // a gate of fewer than 16 bins in each of two blocks, whose entries have no member and are
        // tested against B
        j = urange(1, 13);
        ch.cfg.gate_lo = TBIN_W'(64 * j + urange(49, 60));
        ch.cfg.gate_hi = TBIN_W'(64 * j + 64 + urange(2, 14));
        add_pulse(ch.h, urange(int'(ch.cfg.gate_lo), int'(ch.cfg.gate_hi)), urange(3, 300), urange(0, 1),
                  0);
      end
      default: begin
        // zoom in first photon mode: a flat floor on the first block of the second run, which loses its
        // fold bin, and a weak echo in the block after it that only this cut block rejects
        // events on the page below the run are folded, so the fold bin holds many counts
        int th[TBINS];
        int first_pages;
        int page;
        int level;
        int low_echo;
        centred_taps(ch.cfg);
        ch.cfg.zoom = 1'b1;
        ch.cfg.mode = MODE_FIRST_PHOTON;
        ch.cfg.gate_hi = TBIN_W'(TBINS - 1);
        ch.n_fine = urange(100, 250);
        ch.mask = '0;
        x = urange(0, 8);
        first_pages = urange(1, 2);
        for (int i = 0; i < first_pages; i++) ch.mask[x+i] = 1'b1;
        page = x + first_pages + urange(1, 2);
        ch.mask[page] = 1'b1;
        ch.mask[page+1] = 1'b1;
        for (int t = 0; t < TBINS; t++) th[t] = 0;
        level = urange(8, 20);
        for (int t = PAGE_BINS * page + 1; t < PAGE_BINS * page + BG_BLOCK_BINS; t++) th[t] = level;
        th[PAGE_BINS*(page-1)+urange(0, PAGE_BINS-1)] = urange(50, 200);
        low_echo = PAGE_BINS * page + BG_BLOCK_BINS + urange(4, 20);
        th[low_echo] = level;
        ch.must_t = PAGE_BINS * x + urange(70, 120);
        th[ch.must_t] = urange(300, 600);
        set_layout(ch);
        map_events(ch, th);
        ch.quiet_lo = low_echo - 1;
        ch.quiet_hi = low_echo + 1;
        ch.reject_need = 1;
      end
    endcase
  endfunction

  function automatic void make_channel(ref chan_t ch, input int kind, input int index);
    int bg;
    int n;
    ch.kind = kind;
    ch.quiet_lo = -1;
    ch.quiet_hi = -2;
    ch.must_t = -1;
    ch.reject_need = 0;
    ch.ctx = index % CONTEXTS;
    ch.slot = index % SLOTS;
    ch.cfg = random_cfg(kind);
    ch.short_point = 1'b0;
    ch.n_fine = urange(0, 250);
    ch.mask = PAGES'($urandom);
    ch.coarse_sat = urange(0, 3) == 0;
    ch.coarse_stuck = urange(0, 1);
    bg = urange(0, 3) == 0 ? 0 : urange(0, 12);
    for (int b = 0; b < BINS; b++) begin
      ch.h[b] = bg == 0 ? 0 : urange(0, bg);
    end
    case (kind)
      1: begin
        // echoes at the first and the last bin
        ch.cfg.gate_lo = '0;
        ch.cfg.gate_hi = TBIN_W'(BINS - 1);
        add_pulse(ch.h, 0, urange(60, 400), urange(0, 3), 0);
        add_pulse(ch.h, 1023, urange(60, 400), urange(0, 3), 0);
        if (urange(0, 1) == 1) add_pulse(ch.h, urange(100, 900), urange(60, 400), 2, 0);
      end
      2: begin
        // echoes on the gate edges
        ch.cfg.gate_lo = TBIN_W'(urange(1, 300));
        ch.cfg.gate_hi = TBIN_W'(urange(ch.cfg.gate_lo + 100, 1022));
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
        ch.cfg.gate_lo = TBIN_W'(urange(1, 63) + 64 * urange(0, 14));
        ch.cfg.gate_hi = TBIN_W'(urange(ch.cfg.gate_lo, (ch.cfg.gate_lo / 64 + 1) * 64 + 62));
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
        ch.cfg.gate_lo = TBIN_W'(64 * n);
        n = urange(n + 2, 15);
        ch.cfg.gate_hi = TBIN_W'(64 * n + 63);
        for (int b = 0; b < BINS; b++) ch.h[b] = urange(8, 12);
        n = urange(0, 1) == 0 ? int'(ch.cfg.gate_lo) : int'(ch.cfg.gate_hi) - 63;
        for (int b = n; b < n + 64; b++) ch.h[b] = urange(0, 2);
        add_pulse(ch.h, urange(int'(ch.cfg.gate_lo) + 80, int'(ch.cfg.gate_hi) - 80), urange(
                  200, 400), 1, 0);
      end
      11: begin
        // empty channel, gate up to the last bin
        ch.cfg.gate_hi = TBIN_W'(BINS - 1);
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
      end
      12: begin
        // empty channel, gate ending below the last bin
        ch.cfg.gate_hi = TBIN_W'(urange(int'(ch.cfg.gate_lo), 1022));
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
      end
      13: begin
        // the only nonzero filter output is at GATE_HI, through tap 3 or tap 0
        ch.cfg.gate_hi = urange(0, 1) == 0 ? TBIN_W'(BINS - 1) :
            TBIN_W'(urange(int'(ch.cfg.gate_lo) + 3, 1022));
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
      15: begin
        // gates above the last bin, which act as the last bin without zoom
        ch.cfg.gate_hi = TBIN_W'(urange(BINS, TBINS - 1));
        if (urange(0, 2) == 0) ch.cfg.gate_lo = TBIN_W'(urange(BINS - 1, int'(ch.cfg.gate_hi)));
        add_pulse(ch.h, urange(BINS - 3, BINS - 1), urange(60, 400), urange(0, 2), 0);
        add_pulse(ch.h, urange(0, 1023), urange(60, 400), urange(0, 2), 0);
      end
      16: begin
        // more surfaces than the list holds, apart by more than PULSE_WIDTH
        ch.cfg.gate_lo = '0;
        ch.cfg.gate_hi = TBIN_W'(BINS - 1);
        n = urange(20, 60);
        for (int i = urange(6, 12); i > 0 && n < 1010; i--) begin
          add_pulse(ch.h, n, urange(40, 600), urange(0, 2), urange(0, 1));
          n += int'(ch.cfg.pulse_width) + urange(10, 140);
        end
      end
      17: begin
        // equal surfaces on an empty channel, whose ranks follow their bins
        ch.cfg.gate_lo = '0;
        ch.cfg.gate_hi = TBIN_W'(BINS - 1);
        for (int b = 0; b < BINS; b++) ch.h[b] = 0;
        bg = urange(40, 500);
        n  = urange(20, 60);
        for (int i = urange(4, 10); i > 0; i--) begin
          add_pulse(ch.h, n, bg, 1, 0);
          n += int'(ch.cfg.pulse_width) + urange(20, 90);
        end
        if (urange(0, 1) == 0) add_pulse(ch.h, n, bg + urange(-20, 20), 1, 0);
      end
      default: begin
        if (kind >= LOCAL_KIND) begin
          make_local_channel(ch, kind);
        end else if (kind >= ZOOM_KIND) begin
          make_zoom_channel(ch, kind);
        end else begin
          n = urange(0, 6);
          for (int i = 0; i < n; i++) begin
            add_pulse(ch.h, urange(0, 1023), urange(5, 600), urange(0, 4), urange(0, 1));
          end
        end
      end
    endcase
    if (!ch.cfg.zoom) begin
      set_layout(ch);
      if (ch.cfg.mode == MODE_MULTI_EVENT) begin
        // ingress discards events outside the gate
        for (int b = 0; b < BINS; b++) begin
          if (b < eff_gate(ch.cfg, ch.cfg.gate_lo) || b > eff_gate(ch.cfg, ch.cfg.gate_hi))
            ch.h[b] = 0;
        end
      end
    end
    for (int b = 0; b < BINS; b++) begin
      ch.r[b] = ch.h[b] == 0 ? 0 : urange(0, 31 * ch.h[b] > 32767 ? 32767 : 31 * ch.h[b]);
    end
  endfunction

  // the flags draw from a generator of their own, so the channels of every seed stay those of
  // the stimulus without flags
  int unsigned flag_state = 1;

  function automatic int flag_range(input int lo, input int hi);
    flag_state ^= flag_state << 13;
    flag_state ^= flag_state >> 17;
    flag_state ^= flag_state << 5;
    return lo + int'(flag_state % (hi - lo + 1));
  endfunction

  function automatic void clear_flags(ref chan_t ch);
    for (int b = 0; b < BINS; b++) ch.flag[b] = 0;
    ch.flag_kind = 0;
  endfunction

  // data of a flagged bin arrives as it was read, zero for an uncorrectable read; only the
  // random kinds lose counts, so that the directed kinds keep the cases they are built for
  function automatic void random_flags(ref chan_t ch);
    int from;
    bit random_kind;
    clear_flags(ch);
    random_kind = ch.kind == 0 || ch.kind == 4 || ch.kind == 8 || ch.kind == 16;
    if (random_kind ? flag_range(0, 2) == 0 : flag_range(0, 4) != 0) return;
    ch.flag_kind = !random_kind ? 2 : flag_range(0, 1) == 0 ? 1 : 3;
    case (ch.flag_kind)
      1: begin
        repeat (flag_range(1, 3)) begin
          from = flag_range(0, BINS - 1);
          ch.flag[from] = 1;
          ch.h[from] = 0;
          ch.r[from] = 0;
        end
      end
      2: begin
        for (int b = 0; b < BINS; b++) ch.flag[b] = 1;
      end
      default: begin
        from = flag_range(0, BINS - 1);
        ch.h[from] = 0;
        ch.r[from] = 0;
        for (int b = from; b < BINS; b++) ch.flag[b] = 1;
      end
    endcase
  endfunction

  int bubble_pct = 0;

  // the zoom results of a channel hold for its bins, and between them and without zoom they
  // are random and must not matter
  task automatic drive_channel(input chan_t ch);
    ctx[ch.ctx].cfg = ch.cfg;
    ctx[ch.ctx].n_fine = SHOTS_W'(ch.n_fine);
    ctx[ch.ctx].zoom_short = ch.short_point;
    for (int b = 0; b < BINS; b++) begin
      sent_t s;
      while (int'($urandom % 100) < bubble_pct) begin
        @(negedge i_clk);
        sweep.valid = 1'b0;
        sweep_bin   = bin_t'($urandom);
        sweep.bin   = BIN_W'($urandom);
        sweep_zinfo = zinfo_t'($urandom);
        sweep_flag  = 1'(flag_range(0, 1));
      end
      @(negedge i_clk);
      sweep_zinfo = zinfo_t'($urandom);
      if (ch.cfg.zoom) begin
        sweep_zinfo.mask = ch.mask;
        sweep_zinfo.coarse_sat = ch.coarse_sat;
        sweep_zinfo.coarse_stuck = ch.coarse_stuck;
      end
      sweep.valid = 1'b1;
      sweep.ctx = CTX_W'(ch.ctx);
      sweep.slot = SLOT_W'(ch.slot);
      sweep.bin = BIN_W'(b);
      sweep.first = b == 0;
      sweep.last = b == BINS - 1;
      sweep_bin.cnt = CNT_W'(ch.h[b]);
      sweep_bin.rsum = RSUM_W'(ch.r[b]);
      sweep_flag = ch.flag[b];
      s.pos = sweep;
      s.h = ch.h[b];
      s.r = ch.r[b];
      s.flag = ch.flag[b];
      s.t = cycle;
      sent_q.push_back(s);
    end
    @(negedge i_clk);
    sweep.valid = 1'b0;
    sweep_flag  = 1'(flag_range(0, 1));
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
    bit local_thr;
    int quiet_lo;
    int quiet_hi;
    int must_t;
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
      int    shots;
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
        // N is the fine-shot count in a zoom point, and a bin without a page is never a floor bin
        shots = cf.zoom ? ch.n_fine : int'(cf.shots);
        d = shots - pile_s;
        coates = cf.mode == MODE_FIRST_PHOTON && cf.pileup == PILEUP_COATES;
        exp_sat = 0;
        exp_floor = coates && d < int'(cf.ns_floor) && ch.used[b];
        if (ch.used[b]) begin
          if (int'(lane_bin.z.tbin) != ch.tb[b] || lane_bin.z.run_start != ch.rstart[b]
              || lane_bin.z.unused) begin
            fail($sformatf(
                 "bin %0d: time bin %0d run start %0b unused %0b, expected %0d %0b 0",
                 b,
                 lane_bin.z.tbin,
                 lane_bin.z.run_start,
                 lane_bin.z.unused,
                 ch.tb[b],
                 ch.rstart[b]
                 ));
          end
        end else if (!lane_bin.z.unused || lane_bin.z.run_start) begin
          fail($sformatf(
               "bin %0d: run start %0b unused %0b, expected 0 1",
               b,
               lane_bin.z.run_start,
               lane_bin.z.unused
               ));
        end
        if (lane_flag != s.flag) begin
          fail($sformatf("bin %0d: flag %0b, expected %0b", b, lane_flag, s.flag));
        end
        if (lane_coarse_sat != (cf.zoom && ch.coarse_sat)) begin
          fail($sformatf(
               "bin %0d: coarse saturation %0b, expected %0b",
               b,
               lane_coarse_sat,
               cf.zoom && ch.coarse_sat
               ));
        end
        if (ch.rstart[b]) cov_run_starts++;
        if (ch.rstart[b] && cf.mode == MODE_FIRST_PHOTON && s.h > 0) cov_fold_bins++;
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
          coates_model(shots, d, s.h, exp_c, exp_cf);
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
          cr   = coates_real(shots, pile_s, s.h);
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
                 shots,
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
    int t;
    longint f;
    int rank;
  } cand_t;

  typedef struct {
    int count;
    int need;
  } exp_reject_t;

  exp_reject_t exp_reject_q[$];

  // local sums of a channel: valid bins and sum of c of every block, its scaled sum and whether it gives one
  typedef struct {
    int valid_bins[BG_BLOCKS];
    longint sum[BG_BLOCKS];
    longint scaled[BG_BLOCKS];
    bit ok[BG_BLOCKS];
  } local_sums_t;

  function automatic longint recip(input int v);
    return longint'(524288 / v);
  endfunction

  function automatic local_sums_t local_sums(input bit valid[BINS], input int c[BINS]);
    local_sums_t s;
    for (int k = 0; k < BG_BLOCKS; k++) begin
      s.valid_bins[k] = 0;
      s.sum[k] = 0;
      for (int b = BG_BLOCK_BINS * k; b < BG_BLOCK_BINS * (k + 1); b++) begin
        if (!valid[b]) continue;
        s.valid_bins[k]++;
        s.sum[k] += c[b];
      end
      s.ok[k] = s.valid_bins[k] >= LOCAL_MIN_BINS;
      s.scaled[k] = s.ok[k] ? (s.sum[k] * recip(s.valid_bins[k]) + 4096) >> 13 : 0;
    end
    return s;
  endfunction

  function automatic longint thr_of_level(input cfg_t cf, input longint level);
    longint q;
    q = 0;
    while ((q + 1) * (q + 1) <= level * 1024) q++;
    return level + ((longint'(cf.k) * q) >> 4);
  endfunction

  // T_e of the entry at buffer bin p: the level is the largest local sum of blocks j - 1 to j + 1 of
  // the entry's run, never below B
  // the coverage counts are left alone when the testbench only asks for a prediction
  function automatic longint local_thr_of(input chan_t ch, input int p, input longint b,
                                          input local_sums_t ls, input bit note = 1);
    longint level;
    longint best;
    int j;
    int upper;
    int from;
    int few;
    int cut;
    int other;
    bit have;
    j = p / BG_BLOCK_BINS;
    best = 0;
    from = -1;
    have = 0;
    few = 0;
    cut = 0;
    other = 0;
    for (int k = j - 1; k <= j + 1; k++) begin
      if (k < 0 || k >= BG_BLOCKS) continue;
      if (!ls.ok[k]) begin
        if (ls.valid_bins[k] > 0) few++;
        continue;
      end
      upper = j > k ? j : k;
      if (k != j && ch.cfg.zoom && ch.rstart[BG_BLOCK_BINS*upper]) begin
        other++;
        continue;
      end
      if (ls.valid_bins[k] < BG_BLOCK_BINS) cut++;
      if (!have || ls.scaled[k] > best) begin
        best = ls.scaled[k];
        from = k;
      end
      have = 1;
    end
    level = have && best > b ? best : b;

    if (note) begin
      if (j == 0 || j == BG_BLOCKS - 1) cov_local_end_block++;
      cov_local_few_bins += few;
      cov_local_cut_member += cut;
      cov_local_other_run += other;
      if (!have) cov_local_no_level++;
      if (have && best > b && from == j) cov_local_own_level++;
      if (have && best > b && ls.valid_bins[from] < BG_BLOCK_BINS) begin
        cov_local_cut_level++;
        if (ch.cfg.zoom) cov_local_fold_level++;
      end
    end
    return thr_of_level(ch.cfg, level);
  endfunction

  function automatic void model_channel(input chan_t ch, input obs_t o);
    cfg_t cf;
    bit valid[BINS];
    longint f[BINS];
    longint bsum;
    longint bmin;
    bit have;
    longint thr;
    int tapsum;
    cand_t list[$];
    cand_t kept[$];
    int n;
    bit sat;
    bit floor_any;
    bit psat;
    exp_bg_t eb;
    int lo;
    int hi;
    int last_max;
    local_sums_t ls;
    int rejects;
    cf = ch.cfg;
    lo = eff_gate(cf, cf.gate_lo);
    hi = eff_gate(cf, cf.gate_hi);

    // in a zoom point a bin also needs a page, and in FIRST_PHOTON mode it must not be the
    // fold bin of a run
    for (int b = 0; b < BINS; b++) begin
      valid[b] = ch.used[b] && ch.tb[b] >= lo && ch.tb[b] <= hi && !o.floor_hit[b]
          && !(cf.mode == MODE_FIRST_PHOTON && ch.rstart[b]);
    end

    // background, where a zoom point takes the blocks whose bins are all valid
    eb.bg = '0;
    have  = 0;
    bmin  = 0;
    for (int j = 0; j < BG_BLOCKS; j++) begin
      bit incl;
      if (cf.zoom) begin
        incl = 1;
        for (int b = 64 * j; b < 64 * j + 64; b++) incl &= valid[b];
      end else begin
        incl = 64 * j >= lo && 64 * j + 63 <= hi;
      end
      bsum = 0;
      for (int b = 64 * j; b < 64 * j + 64; b++) begin
        bsum += o.c[b];
        if (o.floor_hit[b]) incl = 0;
      end
      eb.bg.blk_run[j] = ch.rstart[64*j];
      if (incl && (!have || bsum < bmin)) begin
        bmin = bsum;
        have = 1;
      end
    end
    thr = thr_of_level(cf, bmin);

    // local sums, held by lrp_bg for the channel
    ls = local_sums(valid, o.c);
    for (int k = 0; k < BG_BLOCKS; k++) begin
      eb.bg.blk_local_ok[k] = ls.ok[k];
      eb.bg.blk_local[k] = BSUM_W'(ls.scaled[k]);
    end
    eb.bg.valid = 1'b1;
    eb.bg.ctx = CTX_W'(ch.ctx);
    eb.bg.slot = SLOT_W'(ch.slot);
    eb.bg.bsum = BSUM_W'(bmin);
    eb.bg.thr = THR_W'(thr);
    eb.bg.no_block = !have;
    eb.t = o.last_t + BG_LATENCY;
    exp_bg_q.push_back(eb);

    // filter, in which a bin of another run counts as invalid
    tapsum = 0;
    for (int k = 0; k < TAPS; k++) tapsum += int'(cf.taps[k]);
    for (int b = 0; b < BINS; b++) begin
      f[b] = 0;
      for (int k = 0; k < TAPS; k++) begin
        int x;
        x = b + k - 3;
        if (x >= 0 && x < BINS && valid[x] && ch.rid[x] == ch.rid[b])
          f[b] += longint'(cf.taps[k]) * longint'(o.c[x]);
      end
    end

    // maxima and capture, on time bins
    last_max = -2;
    for (int b = 0; b < BINS; b++) begin
      bit lok;
      bit rok;
      bit stronger_near;
      int weakest;
      int t;
      if (!valid[b]) continue;
      t   = ch.tb[b];
      lok = b == 0 || !valid[b-1] || ch.rid[b-1] != ch.rid[b] || f[b] >= f[b-1];
      rok = b == BINS - 1 || !valid[b+1] || ch.rid[b+1] != ch.rid[b] || f[b] > f[b+1];
      if (!(lok && rok && f[b] > 0)) continue;
      if (b == last_max + 1) cov_adjacent_max++;
      last_max = b;
      stronger_near = 0;
      foreach (list[i]) begin
        if (t - list[i].t <= int'(cf.pulse_width) && list[i].f >= f[b]) stronger_near = 1;
      end
      if (stronger_near) begin
        cov_drop_near++;
        continue;
      end
      for (int i = list.size() - 1; i >= 0; i--) begin
        if (t - list[i].t <= int'(cf.pulse_width)) begin
          list.delete(i);
          cov_replace_near++;
        end
      end
      if (list.size() < CANDIDATES) begin
        list.push_back('{b, t, f[b], 0});
      end else begin
        weakest = 0;
        foreach (list[i]) begin
          if (list[i].f < list[weakest].f || (list[i].f == list[weakest].f && list[i].t > list[weakest].t)) begin
            weakest = i;
          end
        end
        if (f[b] > list[weakest].f) begin
          list.delete(weakest);
          list.push_back('{b, t, f[b], 0});
          cov_replace_weak++;
        end else begin
          cov_full_drop++;
        end
      end
    end

    // channel end: threshold, merge, keep, order
    rejects = 0;
    for (int i = list.size() - 1; i >= 0; i--) begin
      longint thr_e;
      thr_e = cf.local_thr ? local_thr_of(ch, list[i].p, bmin, ls) : thr;
      if (64 * list[i].f < thr_e * longint'(tapsum)) begin
        if (64 * list[i].f >= thr * longint'(tapsum)) rejects++;
        else cov_below_thr++;
        list.delete(i);
      end else if (thr_e > thr) begin
        cov_local_raised_pass++;
      end
    end
    if (cf.local_thr) local_channels++;
    local_rejects += rejects;
    if (rejects > 0) exp_reject_q.push_back('{rejects, ch.reject_need});
    if (rejects < ch.reject_need) begin
      errors++;
      $error("model: chan %0d kind %0d rejects %0d entries, the case needs %0d", 8 * ch.slot + LANE,
             ch.kind, rejects, ch.reject_need);
    end
    begin
      bit merged;
      merged = 1;
      while (merged) begin
        merged = 0;
        for (int i = 0; i < list.size() && !merged; i++) begin
          for (int j = 0; j < list.size() && !merged; j++) begin
            if (i != j && list[j].t > list[i].t && list[j].t - list[i].t <= int'(cf.pulse_width)) begin
              if (list[i].f >= list[j].f) list.delete(j);
              else list.delete(i);
              merged = 1;
            end
          end
        end
      end
    end
    // strongest first, earlier time bin first on a tie
    for (int i = 0; i < list.size(); i++) begin
      for (int j = i + 1; j < list.size(); j++) begin
        if (list[j].f > list[i].f || (list[j].f == list[i].f && list[j].t < list[i].t)) begin
          cand_t tmp;
          tmp = list[i];
          list[i] = list[j];
          list[j] = tmp;
        end
      end
    end
    // every passing entry is a candidate, ranked in this order, and leaves in time order
    n = list.size();
    if (n > MAX_ECHOES) cov_many++;
    if (n == CANDIDATES) cov_eight++;
    for (int i = 0; i < n; i++) begin
      list[i].rank = i;
      if (i > 0 && list[i].f == list[i-1].f) cov_tie++;
      kept.push_back(list[i]);
    end
    kept.sort() with (item.t);

    sat = cf.zoom && ch.coarse_sat;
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
      e.item.idx = CAND_IDX_W'(i);
      e.item.flags.saturated = sat;
      e.item.flags.no_block = !have;
      e.item.flags.floor_hit = floor_any;
      e.item.flags.pileup_sat = psat;
      e.item.flags.hist_ecc = ch.flag_kind != 0;
      e.item.bsum = BSUM_W'(bmin);
      if (n != 0) begin
        bit cut;
        e.item.rank = CAND_RANK_W'(kept[i].rank);
        e.item.pos = TBIN_W'(kept[i].t);
        cut = 0;
        for (int k = 0; k < WIN_BINS; k++) begin
          int x;
          x = kept[i].p - WIN_HALF + k;
          if (x >= 0 && x < BINS && valid[x] && ch.rid[x] == ch.rid[kept[i].p]) begin
            e.item.wvalid[k] = 1'b1;
            e.item.wh[k] = CNT_W'(o.h[x]);
            e.item.wr[k] = RSUM_W'(o.r[x]);
            e.item.wc[k] = CF_W'(o.cf[x]);
          end else if (x >= 0 && x < BINS && valid[x]) begin
            cut = 1;
          end
        end
        if (cf.zoom) cov_zoom_echo++;
        if (kept[i].t >= BINS) cov_high_echo++;
        if (cut) cov_run_cut++;
        if (cf.zoom && ch.rid[kept[i].p] >= 0 && kept[i].p % PAGE_BINS <= WIN_HALF
            && !ch.rstart[kept[i].p-kept[i].p%PAGE_BINS]) begin
          cov_page_edge++;
        end
      end
      e.t = o.last_t + PEAK_LATENCY + i;
      e.kind = ch.kind;
      e.gate_hi = int'(cf.gate_hi);
      e.local_thr = cf.local_thr;
      e.quiet_lo = ch.quiet_lo;
      e.quiet_hi = ch.quiet_hi;
      e.must_t = ch.must_t;
      if (cf.local_thr) e.t += LOCAL_POST_EXTRA;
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
      bg_res_t got;
      if (exp_bg_q.size() == 0) begin
        fail("background result without a channel");
      end else begin
        e = exp_bg_q.pop_front();
        got = lane_bg;
        for (int k = 0; k < BG_BLOCKS; k++) begin
          if (got.blk_local_ok[k] != e.bg.blk_local_ok[k] || got.blk_local[k] != e.bg.blk_local[k]
              || got.blk_run[k] != e.bg.blk_run[k]) begin
            $display("  block %0d: local %0d ok %0b run %0b, expected %0d %0b %0b", k, got.blk_local[k],
                     got.blk_local_ok[k], got.blk_run[k], e.bg.blk_local[k], e.bg.blk_local_ok[k],
                     e.bg.blk_run[k]);
          end
        end
        if (got != e.bg) begin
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
        if (e.item.has_echo && e.item.flags.hist_ecc) flag_echo_items++;
        if (cand != e.item) begin
          fail($sformatf(
               "item chan %0d idx %0d: got has %0b last %0b rank %0d pos %0d flags %b bsum %0d wvalid %b, expected has %0b last %0b rank %0d pos %0d flags %b bsum %0d wvalid %b",
               e.item.chan,
               e.item.idx,
               cand.has_echo,
               cand.last,
               cand.rank,
               cand.pos,
               cand.flags,
               cand.bsum,
               cand.wvalid,
               e.item.has_echo,
               e.item.last,
               e.item.rank,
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
            ready += e.local_thr ? LOCAL_POST_EXTRA : 0;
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
        // a zoom point without a fine shot or without a page has neither an echo nor a block
        if (e.kind == ZOOM_KIND + 2 || e.kind == ZOOM_KIND + 3) begin
          if (cand.has_echo || !cand.flags.no_block)
            fail($sformatf(
                 "chan %0d: echo %0b or a block in a zoom point without pages",
                 e.item.chan,
                 cand.has_echo
                 ));
          directed_empty++;
          checks++;
        end
        // directed local cases
        if (e.item.idx == 0) must_seen = 0;
        if (cand.has_echo && int'(cand.pos) >= e.quiet_lo && int'(cand.pos) <= e.quiet_hi) begin
          fail($sformatf("chan %0d kind %0d: echo at %0d, where the local level rejects every entry (%0d to %0d)",
                         e.item.chan, e.kind, cand.pos, e.quiet_lo, e.quiet_hi));
        end
        if (cand.has_echo && int'(cand.pos) == e.must_t) must_seen = 1;
        if (cand.last && e.must_t >= 0) begin
          if (!must_seen)
            fail($sformatf("chan %0d kind %0d: no echo at %0d, which passes its local threshold",
                           e.item.chan, e.kind, e.must_t));
          else directed_passes++;
          checks++;
        end
        if (e.kind == 15 && cand.has_echo) cov_gate_clamp++;
        if (cand.has_echo) echoes_seen++;
        if (cand.last) channels_done++;
        checks++;
      end
    end
  end

  // one count per channel with rejected entries, in channel order
  always @(posedge i_clk) begin
    if (i_rst_n && lane_reject_inc != '0) begin
      if (exp_reject_q.size() == 0) begin
        fail($sformatf("reject count %0d without a channel that rejects", lane_reject_inc));
      end else begin
        exp_reject_t e;
        e = exp_reject_q.pop_front();
        if (int'(lane_reject_inc) != e.count) begin
          fail($sformatf("reject count %0d, expected %0d", lane_reject_inc, e.count));
        end
        if (e.need > 0) begin
          if (int'(lane_reject_inc) >= e.need) directed_rejects++;
          else fail($sformatf("reject count %0d, the directed case needs %0d", lane_reject_inc, e.need));
        end
        checks++;
      end
    end
  end

  // smallest echo on a flat floor

  localparam int SMALL_KIND = LOCAL_KIND + 8;
  localparam int SMALL_CASES = 6;
  int small_cases = 0;

  // whether the entry of a single-bin echo at p passes T and its local threshold, by the lane model,
  // for a channel without zoom in MULTI_EVENT mode with the whole range in the gate
  function automatic void small_verdict(input chan_t ch, input int p, output bit pass_t,
                                        output bit pass_e);
    bit valid[BINS];
    int c[BINS];
    longint f;
    longint bmin;
    longint sum;
    longint thr;
    local_sums_t ls;
    int tapsum;
    for (int b = 0; b < BINS; b++) begin
      valid[b] = 1'b1;
      c[b] = 16 * ch.h[b];
    end
    for (int j = 0; j < BG_BLOCKS; j++) begin
      sum = 0;
      for (int b = BG_BLOCK_BINS * j; b < BG_BLOCK_BINS * (j + 1); b++) sum += c[b];
      if (j == 0 || sum < bmin) bmin = sum;
    end
    ls = local_sums(valid, c);
    tapsum = 0;
    f = 0;
    for (int k = 0; k < TAPS; k++) begin
      tapsum += int'(ch.cfg.taps[k]);
      if (p + k - 3 >= 0 && p + k - 3 < BINS) f += longint'(ch.cfg.taps[k]) * c[p+k-3];
    end
    thr = thr_of_level(ch.cfg, bmin);
    pass_t = 64 * f >= thr * tapsum;
    thr = local_thr_of(ch, p, bmin, ls, 0);
    pass_e = 64 * f >= thr * tapsum;
  endfunction

  function automatic void small_channel(ref chan_t ch, input int floor_counts, input int p,
                                        input int n);
    for (int b = 0; b < BINS; b++) ch.h[b] = floor_counts;
    ch.h[p] = floor_counts + n;
    for (int b = 0; b < BINS; b++) begin
      ch.r[b] = ch.h[b] == 0 ? 0 : urange(0, 31 * ch.h[b] > 32767 ? 32767 : 31 * ch.h[b]);
    end
  endfunction

  // For a random floor, K and centred taps, the smallest echo n in one bin that passes its local
  // threshold is searched with the lane model. Echoes of n - 1, n and n + 1 counts are then sent,
  // and the one below n must pass T and be counted as rejected.
  task automatic send_small_echoes(inout int index);
    for (int i = 0; i < SMALL_CASES; i++) begin
      chan_t ch;
      int floor_counts;
      int p;
      int need;
      int tries;
      bit pass_t;
      bit pass_e;
      bit below_t;
      real kappa;
      real g;
      real a;
      real n_l;
      real n_b;
      int tapsum;
      tries = 0;
      do begin
        ch.kind = SMALL_KIND;
        ch.quiet_lo = -1;
        ch.quiet_hi = -2;
        ch.must_t = -1;
        ch.reject_need = 0;
        ch.cfg = random_cfg(0);
        ch.cfg.local_thr = 1'b1;
        ch.cfg.mode = MODE_MULTI_EVENT;
        ch.cfg.pileup = PILEUP_NONE;
        ch.cfg.zoom = 1'b0;
        ch.cfg.gate_lo = '0;
        ch.cfg.gate_hi = TBIN_W'(BINS - 1);
        ch.cfg.k = K_W'(urange(16, 96));
        centred_taps(ch.cfg);
        ch.short_point = 1'b0;
        ch.n_fine = 0;
        ch.mask = '0;
        ch.coarse_sat = 1'b0;
        ch.coarse_stuck = 1'b0;
        set_layout(ch);
        floor_counts = urange(0, 3);
        p = BG_BLOCK_BINS * urange(1, BG_BLOCKS - 2) + urange(8, 55);
        need = 0;
        for (int n = 1; n <= 400 && need == 0; n++) begin
          small_channel(ch, floor_counts, p, n);
          small_verdict(ch, p, pass_t, pass_e);
          if (pass_e) need = n;
        end
        below_t = 0;
        if (need >= 2) begin
          small_channel(ch, floor_counts, p, need - 1);
          small_verdict(ch, p, pass_t, pass_e);
          below_t = pass_t && !pass_e;
        end
        tries++;
      end while (!below_t && tries < 100);
      if (!below_t) begin
        fail("smallest echo: no floor, K and taps found whose echo one count below passes T");
        continue;
      end

      // closed form of the specification
      tapsum = 0;
      for (int k = 0; k < TAPS; k++) tapsum += int'(ch.cfg.taps[k]);
      kappa = real'(ch.cfg.k) / 16.0;
      g = real'(ch.cfg.taps[3]) / real'(tapsum);
      a = g - 1.0 / 64.0;
      n_l = (kappa * kappa / 64.0 + $sqrt(kappa ** 4 / 4096.0 + 4.0 * a * a * kappa * kappa *
                                              real'(floor_counts))) / (2.0 * a * a);
      n_b = kappa * $sqrt(real'(floor_counts)) / g;
      $display("smallest echo: floor %0d, K %0d/16, centre tap %0d of %0d: n %0d, closed form n_L %0.2f, n_B %0.2f",
               floor_counts, ch.cfg.k, ch.cfg.taps[3], tapsum, need, n_l, n_b);
      if (real'(need) - n_l > 1.0 || n_l - real'(need) > 1.0) begin
        fail($sformatf("smallest echo %0d counts, the closed form gives %0.2f", need, n_l));
      end
      small_cases++;

      for (int d = -1; d <= 1; d++) begin
        ch.ctx  = index % CONTEXTS;
        ch.slot = index % SLOTS;
        small_channel(ch, floor_counts, p, need + d);
        ch.quiet_lo = d < 0 ? p - 1 : -1;
        ch.quiet_hi = d < 0 ? p + 1 : -2;
        ch.must_t = d < 0 ? -1 : p;
        ch.reject_need = d < 0;
        clear_flags(ch);
        index++;
        bubble_pct = 0;
        chan_q.push_back(ch);
        drive_channel(ch);
        if (ch.must_t >= 0) must_sent++;
        if (ch.reject_need > 0) need_sent++;
      end
    end
  endtask

  // sequence
  localparam int KINDS = LOCAL_KIND + 8;
  int kinds_count[KINDS];

  initial begin
    int channels;
    int index;
    int kinds;
    string test_name;
    ctx = '0;
    sweep = '0;
    sweep_bin = '0;
    sweep_zinfo = '0;
    sweep_flag = 1'b0;
    if ($value$plusargs("seed=%d", flag_state)) flag_state = flag_state * 32'h9e37_79b9 + 32'h7f4a_7c15;
    if (flag_state == 0) flag_state = 1;
    if (!$value$plusargs("channels=%d", channels)) channels = 300;
    if ($value$plusargs("test=%s", test_name)) local_cases = test_name == "lanes_peak_local";
    kinds = local_cases ? KINDS : LOCAL_KIND;
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (3) @(negedge i_clk);

    index = 0;
    for (int i = 0; i < channels; i++) begin
      chan_t ch;
      int kind;
      kind = i < 2 * kinds ? i % kinds : urange(0, kinds + 2);
      if (kind >= kinds) kind = 0;
      kinds_count[kind]++;
      make_channel(ch, kind, index);
      random_flags(ch);
      flag_kinds[ch.flag_kind]++;
      if (ch.cfg.zoom) zoom_channels++;
      index++;
      bubble_pct = urange(0, 3) == 0 ? urange(1, 60) : 0;
      if (ch.must_t >= 0) must_sent++;
      if (ch.reject_need > 0) need_sent++;
      chan_q.push_back(ch);
      drive_channel(ch);
      // back to back, or a gap that lets the flush run alone
      if (urange(0, 2) == 0) repeat (urange(1, 40)) @(negedge i_clk);
    end
    if (local_cases) send_small_echoes(index);
    repeat (200) @(negedge i_clk);

    if (exp_item_q.size() != 0 || exp_bg_q.size() != 0 || sent_q.size() != 0) begin
      fail($sformatf(
           "left over: %0d items, %0d backgrounds, %0d bins",
           exp_item_q.size(),
           exp_bg_q.size(),
           sent_q.size()
           ));
    end
    if (channels_done != channels + 3 * small_cases)
      fail($sformatf("%0d of %0d channels finished", channels_done, channels + 3 * small_cases));
    $display("channels %0d, echoes %0d, Coates bins %0d, kinds %p", channels_done, echoes_seen,
             coates_bins, kinds_count);
    $display("capture: near drops %0d, near replacements %0d, weakest replaced %0d, full drops %0d",
             cov_drop_near, cov_replace_near, cov_replace_weak, cov_full_drop);
    $display("channel end: below threshold %0d, no block %0d", cov_below_thr, cov_no_block);
    $display("candidates: channels with more than %0d %0d, with %0d %0d, ties of f %0d",
             MAX_ECHOES, cov_many, CANDIDATES, cov_eight, cov_tie);
    $display("channels with the nominal item latency %0d", latency_nominal);
    $display(
        "directed: empty channel items %0d, GATE_HI-only items %0d (with an echo at GATE_HI %0d)",
        directed_empty, directed_edge, directed_edge_echo);
    $display("zoom: channels %0d, echoes %0d (above bin 1023 %0d, beside a page edge in a run %0d)",
             zoom_channels, cov_zoom_echo, cov_high_echo, cov_page_edge);
    $display("zoom: run starts %0d, fold bins with counts %0d, windows cut at a run start %0d",
             cov_run_starts, cov_fold_bins, cov_run_cut);
    $display("echoes with a gate above bin 1023 without zoom %0d, maxima on adjacent bins %0d",
             cov_gate_clamp, cov_adjacent_max);
    // the random channels must have reached every zoom case and full candidate lists
    if (channels >= 300) begin
      if (cov_many == 0 || cov_eight == 0 || cov_tie == 0) fail("a candidate case was not reached");
      if (cov_zoom_echo == 0 || cov_high_echo == 0 || cov_page_edge == 0 || cov_run_cut == 0
          || cov_fold_bins == 0 || cov_gate_clamp == 0 || cov_adjacent_max == 0) begin
        fail("a zoom case was not reached");
      end
    end
    $display("local threshold: channels %0d, rejected entries %0d, passes above T %0d",
             local_channels, local_rejects, cov_local_raised_pass);
    $display("local threshold: entries in blocks 0 and 15 %0d, blocks under %0d valid bins %0d",
             cov_local_end_block, LOCAL_MIN_BINS, cov_local_few_bins);
    $display("local threshold: blocks of another run %0d, entries without a member %0d",
             cov_local_other_run, cov_local_no_level);
    $display("local threshold: cut members %0d, levels from the own block %0d, from a cut block %0d (zoom %0d)",
             cov_local_cut_member, cov_local_own_level, cov_local_cut_level, cov_local_fold_level);
    if (local_cases && channels >= 300) begin
      if (local_rejects == 0 || cov_local_raised_pass == 0 || cov_local_end_block == 0
          || cov_local_few_bins == 0 || cov_local_other_run == 0 || cov_local_no_level == 0
          || cov_local_cut_member == 0 || cov_local_own_level == 0 || cov_local_cut_level == 0
          || cov_local_fold_level == 0) begin
        fail("a local threshold case was not reached");
      end
    end
    $display("directed local cases: %0d of %0d echoes that must pass seen, %0d of %0d channels with the rejects they need, %0d smallest echoes",
             directed_passes, must_sent, directed_rejects, need_sent, small_cases);
    if (directed_passes != must_sent || directed_rejects != need_sent)
      fail("a directed local case did not give its result");
    if (local_cases && small_cases != SMALL_CASES)
      fail($sformatf("%0d of %0d smallest echo cases sent", small_cases, SMALL_CASES));
    if (exp_reject_q.size() != 0) begin
      fail($sformatf("%0d reject counts never seen", exp_reject_q.size()));
    end
    $display("bin flags: channels without %0d, with uncorrectable bins %0d, marked %0d, flagged to the end %0d, items with an echo and HIST_ECC %0d",
             flag_kinds[0], flag_kinds[1], flag_kinds[2], flag_kinds[3], flag_echo_items);
    if (channels >= 300 && (flag_kinds[1] == 0 || flag_kinds[2] == 0 || flag_kinds[3] == 0 || flag_echo_items == 0))
      fail("a bin flag case was not reached");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
