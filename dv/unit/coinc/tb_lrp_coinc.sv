`timescale 1ns / 1ps

module tb_lrp_coinc;
  import lrp_pkg::*;

  localparam int POINTS = 400;
  localparam int RESETS = 5;
  localparam int CREDITS = 4;
  localparam int END_LIMIT = 64;
  localparam int DRAIN_TIMEOUT = 2000;
  localparam longint RS_MAX = 2 ** 21 - 1;
  localparam longint RS_MIN = -(2 ** 21);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ctx_t [CONTEXTS-1:0] ctx;
  logic in_valid;
  cand_rec_t in_item;
  logic ref_valid;
  logic [CTX_W-1:0] ref_ctx;
  logic ref_ecc;
  logic out_valid;
  coinc_rec_t out_item;
  logic [COINC_DROP_INC_W-1:0] drop_inc;

  lrp_coinc u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_ctx     (ctx),
      .i_valid   (in_valid),
      .i_item     (in_item),
      .i_ref_valid(ref_valid),
      .i_ref_ctx  (ref_ctx),
      .i_ref_ecc  (ref_ecc),
      .o_valid    (out_valid),
      .o_item     (out_item),
      .o_drop_inc (drop_inc)
  );

  // points as driven: candidates of a channel in time order

  typedef struct {
    int n;
    bit dropped[CANDIDATES];
    int rank[CANDIDATES];
    longint range16[CANDIDATES];
    int time16[CANDIDATES];
    int sig[CANDIDATES];
    int width[CANDIDATES];
    rec_flags_t flags;
    int bsum;
    int ref_missing;
    int ref_double;
  } chan_t;

  // flags.hist_ecc of an item is the mark of its channel, and ref_ecc the marked reference
  // channel of the point, which comes with the reference result
  typedef struct {
    int id;
    int ctx;
    coinc_cfg_t cfg;
    int echoes;
    bit run_first;
    bit zoom_short;
    bit burst;
    bit ref_ecc;
    int mark_pct;
    chan_t chan[RX_CHANNELS];
  } point_t;

  typedef struct {
    coinc_rec_t item;
    int point_id;
    int chan;
    bit first;
    int drops;
  } expect_t;

  expect_t expect_q[$];

  int errors;
  int checks;
  int cycle;

  // model state: candidate lists of the previous point, whether there is one usable
  longint prev_lists[RX_CHANNELS][$];
  bit prev_marks[RX_CHANNELS];
  bit prev_exists;
  bit prev_short;

  // coverage of the model
  int cov_support[COINC_NEIGHBOURS+1];
  int cov_need[COINC_NEED_MAX+1];
  int cov_echoes[MAX_ECHOES+1];
  int cov_sets[8];
  int cov_edge_hit;
  int cov_edge_miss;
  int cov_end_channels;
  int cov_flag_mode;
  int cov_drop_mode;
  int cov_disabled;
  int cov_strong_pass;
  int cov_strong_equal;
  int cov_dropped_reached;
  int cov_dropped_beyond;
  int cov_removed;
  int cov_removed_beyond;
  int cov_all_removed;
  int cov_empty;
  int cov_run_first;
  int cov_zoom_short;
  int cov_after_short;
  int cov_prev_used;
  int cov_saturated;
  int cov_resets;
  int cov_full_channels;
  int longest_run;
  int cov_mark_support;
  int cov_mark_prev_support;
  int cov_mark_flag;
  int cov_mark_prev_flag;
  int cov_mark_no_cand;
  int cov_mark_off;
  int cov_ref_ecc;

  // timing
  int arrive_cycle[int];
  int first_lat_min;
  int first_lat_max;
  int end_lat_max;
  int end_lat_count;

  task automatic check(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endtask

  // marks and reference results draw from a generator of their own, so the points of every seed
  // stay those of the stimulus without marks
  int unsigned mark_state = 1;

  function automatic int mark_range(int low, int high);
    mark_state ^= mark_state << 13;
    mark_state ^= mark_state >> 17;
    mark_state ^= mark_state << 5;
    return low + int'(mark_state % (high - low + 1));
  endfunction

  // a random int in [low, high], kept signed for the range arithmetic below
  function automatic int rand_int(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic longint saturate(longint value);
    if (value > RS_MAX) return RS_MAX;
    if (value < RS_MIN) return RS_MIN;
    return value;
  endfunction

  function automatic longint distance(longint a, longint b);
    return a > b ? a - b : b - a;
  endfunction

  // a present list supports x when one of its ranges lies within 16 WINDOW
  function automatic bit supports(longint x, longint list[$], int w16);
    longint nearest;
    nearest = -1;
    foreach (list[i]) begin
      if (nearest < 0 || distance(x, list[i]) < nearest) nearest = distance(x, list[i]);
    end
    if (nearest == w16) cov_edge_hit++;
    if (nearest == w16 + 1) cov_edge_miss++;
    return nearest >= 0 && nearest <= w16;
  endfunction

  // the same test without coverage, for the coverage of marked neighbours
  function automatic bit in_window(longint x, longint list[$], int w16);
    foreach (list[i]) if (distance(x, list[i]) <= w16) return 1;
    return 0;
  endfunction

  function automatic void candidate_lists(point_t p, ref longint lists[RX_CHANNELS][$]);
    for (int c = 0; c < RX_CHANNELS; c++) begin
      lists[c].delete();
      for (int e = 0; e < p.chan[c].n; e++) begin
        if (!p.chan[c].dropped[e]) lists[c].push_back(saturate(p.chan[c].range16[e]));
      end
    end
  endfunction

  // the filter of the specification for one point; a neighbour record of a channel marked in its
  // own point counts as absent, and marks the records of a channel with a candidate
  task automatic model_point(point_t p);
    longint lists[RX_CHANNELS][$];
    bit marks[RX_CHANNELS];
    bit has_prev;
    int w16;

    candidate_lists(p, lists);
    for (int c = 0; c < RX_CHANNELS; c++) marks[c] = p.chan[c].flags.hist_ecc;
    if (p.ref_ecc) cov_ref_ecc++;
    has_prev = !p.run_first && prev_exists && !prev_short;
    w16 = 16 * int'(p.cfg.window);
    if (!has_prev && prev_exists && prev_short && !p.run_first) cov_after_short++;
    if (has_prev && (p.cfg.prev || p.cfg.diag) && p.cfg.enable) cov_prev_used++;
    if (p.cfg.enable) begin
      cov_sets[{p.cfg.diag, p.cfg.prev, p.cfg.space}]++;
      cov_need[p.cfg.need]++;
      if (p.cfg.action == COINC_DROP) cov_drop_mode++;
      else cov_flag_mode++;
    end else begin
      cov_disabled++;
    end
    cov_echoes[p.echoes]++;

    for (int c = 0; c < RX_CHANNELS; c++) begin
      chan_t ch;
      int support[CANDIDATES];
      bit pass[CANDIDATES];
      bit keep[CANDIDATES];
      int by_rank[CANDIDATES];
      int used;
      int drops;
      int kept;
      bit echo_dropped;
      bit coinc_drop;
      expect_t exp;
      bit first;
      bit marked_near;
      bit marked_prev;
      bit hist_ecc;

      ch = p.chan[c];
      marked_near = p.cfg.space && ((c > 0 && marks[c-1]) || (c < RX_CHANNELS - 1 && marks[c+1]));
      marked_prev = has_prev && ((p.cfg.prev && prev_marks[c]) ||
          (p.cfg.diag && ((c > 0 && prev_marks[c-1]) || (c < RX_CHANNELS - 1 && prev_marks[c+1]))));
      hist_ecc = marks[c] || p.ref_ecc;
      if (p.cfg.enable && lists[c].size() > 0 && (marked_near || marked_prev)) begin
        hist_ecc = 1;
        if (!marks[c] && !p.ref_ecc) begin
          cov_mark_flag++;
          if (marked_prev && !marked_near) cov_mark_prev_flag++;
        end
      end
      if (p.cfg.enable && lists[c].size() == 0 && (marked_near || marked_prev)) cov_mark_no_cand++;
      if (!p.cfg.enable && lists[c].size() > 0 && (marked_near || marked_prev)) cov_mark_off++;
      for (int e = 0; e < ch.n; e++) by_rank[ch.rank[e]] = e;

      // support of every candidate that has a range
      for (int e = 0; e < ch.n; e++) begin
        longint x;
        support[e] = 0;
        pass[e] = 0;
        keep[e] = 0;
        if (ch.dropped[e]) continue;
        x = saturate(ch.range16[e]);
        if (p.cfg.space) begin
          if (c == 0 || marks[c-1] || supports(x, lists[c-1], w16)) support[e]++;
          if (c == RX_CHANNELS - 1 || marks[c+1] || supports(x, lists[c+1], w16)) support[e]++;
          if (p.cfg.enable && ((c > 0 && marks[c-1] && !in_window(x, lists[c-1], w16)) ||
              (c < RX_CHANNELS - 1 && marks[c+1] && !in_window(x, lists[c+1], w16)))) cov_mark_support++;
        end
        if (p.cfg.prev) begin
          if (!has_prev || prev_marks[c] || supports(x, prev_lists[c], w16)) support[e]++;
          if (p.cfg.enable && has_prev && prev_marks[c] && !in_window(x, prev_lists[c], w16)) cov_mark_prev_support++;
        end
        if (p.cfg.diag) begin
          if (!has_prev || c == 0 || prev_marks[c-1] || supports(x, prev_lists[c-1], w16)) support[e]++;
          if (!has_prev || c == RX_CHANNELS - 1 || prev_marks[c+1] || supports(x, prev_lists[c+1], w16))
            support[e]++;
        end
        pass[e] = support[e] >= int'(p.cfg.need);
        if (p.cfg.strong_min != 0 && ch.sig[e] >= int'(p.cfg.strong_min)) begin
          if (!pass[e] && p.cfg.enable) cov_strong_pass++;
          pass[e] = 1;
        end
        if (p.cfg.strong_min != 0 && ch.sig[e] == int'(p.cfg.strong_min)) cov_strong_equal++;
        if (p.cfg.enable) cov_support[support[e]]++;
      end
      if (p.cfg.enable && p.cfg.space && (c == 0 || c == RX_CHANNELS - 1) && ch.n > 0) cov_end_channels++;

      // echo cut in rank order
      used = 0;
      drops = 0;
      kept = 0;
      echo_dropped = 0;
      coinc_drop = 0;
      for (int r = 0; r < ch.n; r++) begin
        int e;
        e = by_rank[r];
        if (ch.dropped[e]) begin
          if (used < p.echoes) begin
            echo_dropped = 1;
            used++;
            cov_dropped_reached++;
          end else begin
            cov_dropped_beyond++;
          end
        end else if (p.cfg.enable && p.cfg.action == COINC_DROP && !pass[e]) begin
          coinc_drop = 1;
          drops++;
          cov_removed++;
          if (used >= p.echoes) cov_removed_beyond++;
        end else if (used < p.echoes) begin
          keep[e] = 1;
          kept++;
          used++;
        end
      end
      if (ch.n == 0) cov_empty++;
      if (ch.n > 0 && drops > 0 && kept == 0) cov_all_removed++;
      if (ch.n == CANDIDATES) cov_full_channels++;

      // record items in time order, or one without echo
      exp.point_id = p.id;
      exp.chan = c;
      exp.drops = drops;
      exp.item = '0;
      exp.item.rec.ctx = CTX_W'(p.ctx);
      exp.item.rec.chan = CH_W'(c);
      exp.item.rec.flags = ch.flags;
      exp.item.rec.flags.echo_dropped = echo_dropped;
      exp.item.rec.flags.coinc_drop = coinc_drop;
      exp.item.rec.flags.hist_ecc = hist_ecc;
      exp.item.rec.bsum = BSUM_W'(ch.bsum);
      exp.item.rec.ref_missing = 8'(ch.ref_missing);
      exp.item.rec.ref_double = 8'(ch.ref_double);
      exp.item.coinc_on = p.cfg.enable;
      first = 1;
      for (int e = 0; e < ch.n; e++) begin
        if (keep[e]) begin
          expect_t item;
          kept--;
          item = exp;
          item.first = first;
          item.item.rec.has_echo = 1'b1;
          item.item.rec.last = kept == 0;
          item.item.rec.time16 = TIME_W'(ch.time16[e]);
          item.item.rec.sig = SIG_W'(ch.sig[e]);
          item.item.rec.width = WIDTH_W'(ch.width[e]);
          item.item.rec.range16 = RANGE_W'(ch.range16[e]);
          item.item.support = p.cfg.enable ? SUPPORT_W'(support[e]) : '0;
          item.item.pass = p.cfg.enable && pass[e];
          expect_q.push_back(item);
          first = 0;
        end
      end
      if (first) begin
        exp.first = 1;
        exp.item.rec.last = 1'b1;
        expect_q.push_back(exp);
      end
    end

    // this point is the previous one of the next point
    for (int c = 0; c < RX_CHANNELS; c++) prev_lists[c] = lists[c];
    prev_marks = marks;
    prev_exists = 1;
    prev_short  = p.zoom_short;
  endtask

  // stimulus: ranges around a few surfaces that drift from point to point, ranges at exactly
  // 16 WINDOW and 16 WINDOW + 1 from a neighbour, and noise, some of it past 22 bits

  localparam int SURFACES = 4;
  longint surface_base[SURFACES];
  int surface_slope[SURFACES];

  function automatic int window_value();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 1;
      2: return 1023;
      3: return 16;
      default: return $urandom_range(1, 40);
    endcase
  endfunction

  function automatic longint noise_range();
    case ($urandom_range(
        0, 5
    ))
      0: return longint'(rand_int(-(2 ** 21) - 2 ** 20, 2 ** 21 + 2 ** 20));
      1: return $urandom_range(0, 1) ? RS_MAX + rand_int(0, 3) : RS_MIN - rand_int(0, 3);
      2: return longint'($signed($urandom));
      default: return longint'(rand_int(0, 2 ** 20));
    endcase
  endfunction

  function automatic void move_surfaces(int w16, bit far);
    for (int s = 0; s < SURFACES; s++) begin
      if (far || $urandom_range(0, 9) == 0) begin
        surface_base[s]  = $urandom_range(0, 4) == 0 ? noise_range() : longint'(rand_int(0, 2 ** 20));
        surface_slope[s] = rand_int(-3 * w16 - 4, 3 * w16 + 4);
      end else begin
        surface_base[s] += longint'(rand_int(-w16 - 1, w16 + 1));
      end
    end
  endfunction

  function automatic void make_channel(ref point_t p, input int c, input int w16, input int strong_min, input bit full);
    chan_t ch;
    int order[$];
    int times[$];

    ch.n = $urandom_range(0, 9);
    if (ch.n == 9) ch.n = $urandom_range(0, 1) ? 0 : CANDIDATES;
    if (full) ch.n = CANDIDATES;
    if (p.zoom_short) ch.n = 0;

    for (int r = 0; r < ch.n; r++) order.push_back(r);
    order.shuffle();
    for (int e = 0; e < ch.n; e++) times.push_back($urandom_range(0, 2 ** TIME_W - 1));
    times.sort();

    for (int e = 0; e < CANDIDATES; e++) begin
      ch.dropped[e] = 0;
      ch.rank[e] = 0;
      ch.range16[e] = 0;
      ch.time16[e] = 0;
      ch.sig[e] = 0;
      ch.width[e] = 0;
    end

    for (int e = 0; e < ch.n; e++) begin
      int kind;
      longint value;
      ch.rank[e] = order[e];
      ch.time16[e] = times[e];
      ch.width[e] = $urandom_range(0, 65535);
      // with STRONG on, signals lie mostly below it, some at it and a few far above
      ch.sig[e] = $urandom_range(0, 65535);
      if (strong_min > 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: ch.sig[e] = strong_min + rand_int(-2, 2);
          1: ch.sig[e] = $urandom_range(0, 65535);
          default: ch.sig[e] = $urandom_range(0, strong_min - 1);
        endcase
        if (ch.sig[e] < 0) ch.sig[e] = 0;
      end
      kind = $urandom_range(0, 9);
      if (kind < 5) begin
        int s;
        s = $urandom_range(0, SURFACES - 1);
        value = surface_base[s] + longint'(surface_slope[s]) * c + longint'(rand_int(-2 * w16 - 2, 2 * w16 + 2));
      end else if (kind < 8) begin
        longint refs[$];
        if (c > 0) begin
          for (int i = 0; i < p.chan[c-1].n; i++) begin
            if (!p.chan[c-1].dropped[i]) refs.push_back(saturate(p.chan[c-1].range16[i]));
          end
        end
        for (int n = c - 1; n <= c + 1; n++) begin
          if (n >= 0 && n < RX_CHANNELS) begin
            for (int i = 0; i < prev_lists[n].size(); i++) refs.push_back(prev_lists[n][i]);
          end
        end
        if (refs.size() == 0) begin
          value = noise_range();
        end else begin
          int offset;
          offset = w16 + rand_int(0, 1);
          if ($urandom_range(0, 1) == 0) offset = -offset;
          value = refs[$urandom_range(0, refs.size()-1)] + longint'(offset);
        end
      end else begin
        value = noise_range();
      end
      if (value > 2 ** 31 - 1) value = 2 ** 31 - 1;
      if (value < -(2 ** 31)) value = -(2 ** 31);
      ch.range16[e] = value;
      if (value > RS_MAX || value < RS_MIN) cov_saturated++;
      // a candidate dropped by the centroid has no time nor range
      if ($urandom_range(0, 9) == 0) begin
        ch.dropped[e] = 1;
        ch.range16[e] = longint'($signed($urandom));
        ch.time16[e]  = $urandom_range(0, 2 ** TIME_W - 1);
      end
    end

    ch.flags = rec_flags_t'($urandom);
    ch.flags.echo_dropped = 1'b0;
    ch.flags.coinc_drop = 1'b0;
    ch.flags.hist_ecc = mark_range(0, 99) < p.mark_pct;
    ch.bsum = $urandom_range(0, 2 ** BSUM_W - 1);
    ch.ref_missing = $urandom_range(0, 255);
    ch.ref_double = $urandom_range(0, 255);
    p.chan[c] = ch;
  endfunction

  function automatic point_t make_point(int id, bit run_first);
    point_t p;
    int w16;
    int strong_min;

    p.id = id;
    p.cfg = coinc_cfg_t'($urandom);
    p.cfg.enable = $urandom_range(0, 3) != 0;
    p.cfg.need = COINC_NEED_W'($urandom_range(1, COINC_NEED_MAX));
    p.cfg.window = COINC_WIN_W'(window_value());
    p.cfg.strong_min = $urandom_range(0, 1) ? '0 : COINC_STRONG_W'($urandom_range(1, 2 ** COINC_STRONG_W - 1));
    p.echoes = $urandom_range(1, MAX_ECHOES);
    p.run_first = run_first || $urandom_range(0, 11) == 0;
    p.zoom_short = $urandom_range(0, 11) == 0;
    p.burst = $urandom_range(0, 3) == 0;
    p.ref_ecc = mark_range(0, 11) == 0;
    case (mark_range(0, 3))
      0: p.mark_pct = 50;
      1: p.mark_pct = 10;
      default: p.mark_pct = 0;
    endcase
    if (p.run_first) cov_run_first++;
    if (p.zoom_short) cov_zoom_short++;
    w16 = 16 * int'(p.cfg.window);
    strong_min = int'(p.cfg.strong_min);
    move_surfaces(w16, run_first);
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit full;
      full = p.burst && $urandom_range(0, 1) == 0;
      for (int b = 0; b < RX_BANKS; b++) make_channel(p, RX_BANKS * slot + b, w16, strong_min, full);
    end
    return p;
  endfunction

  // credits of the merge, each back a few cycles after the last item of a record leaves
  int credits;
  int credit_due[$];
  int credit_delay_max;
  bit in_use[CONTEXTS];
  int send_point_id;
  int run_length;

  // output monitor
  int prev_drop_inc;
  int drop_total;
  int drop_expected_total;
  int drops_cut;
  int items_out;
  int stall;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // a count whose first item a reset cut off is neither expected nor checked
      drop_total -= prev_drop_inc;
      drops_cut += prev_drop_inc;
      prev_drop_inc = 0;
      run_length = 0;
      stall = 0;
    end else begin
      // a filter that stops with items owed would hold the stimulus forever waiting for a credit
      stall = out_valid || expect_q.size() == 0 ? 0 : stall + 1;
      if (stall > DRAIN_TIMEOUT) begin
        errors++;
        $error("no output for %0d cycles with %0d items expected", DRAIN_TIMEOUT, expect_q.size());
        $display("TEST FAILED");
        $finish;
      end

      // input timing
      if (in_valid) begin
        run_length++;
        if (run_length > longest_run) longest_run = run_length;
        if (in_item.last) arrive_cycle[send_point_id*RX_CHANNELS+int'(in_item.chan)] = cycle;
      end else begin
        run_length = 0;
      end

      // the count of a channel comes in the cycle before its first item
      if (prev_drop_inc != 0 && !(out_valid && expect_q.size() > 0 && expect_q[0].first)) begin
        errors++;
        $error("drop count %0d not followed by the first item of a channel", prev_drop_inc);
      end
      drop_total += int'(drop_inc);

      if (out_valid) begin
        expect_t exp;
        items_out++;
        if (expect_q.size() == 0) begin
          errors++;
          $error("output item without an expected item: channel %0d", out_item.rec.chan);
        end else begin
          exp = expect_q.pop_front();
          checks++;
          if (out_item !== exp.item) begin
            errors++;
            $error("point %0d channel %0d: got %p, expected %p", exp.point_id, exp.chan, out_item, exp.item);
          end
          if (exp.first) begin
            check($sformatf("drops of point %0d channel %0d", exp.point_id, exp.chan), prev_drop_inc, exp.drops);
            drop_expected_total += exp.drops;
            if (exp.chan < RX_CHANNELS - 1 && arrive_cycle.exists(exp.point_id * RX_CHANNELS + exp.chan + 1)) begin
              int lat;
              lat = cycle - arrive_cycle[exp.point_id*RX_CHANNELS+exp.chan+1];
              if (lat < first_lat_min) first_lat_min = lat;
              if (lat > first_lat_max) first_lat_max = lat;
            end
          end
          if (exp.item.rec.last) begin
            credit_due.push_back(cycle + $urandom_range(0, credit_delay_max));
            if (exp.chan == RX_CHANNELS - 1) begin
              int lat;
              lat = cycle - arrive_cycle[exp.point_id*RX_CHANNELS+exp.chan];
              if (lat > end_lat_max) end_lat_max = lat;
              end_lat_count++;
              check("last record within 64 cycles", lat <= END_LIMIT, 1);
              in_use[exp.item.rec.ctx] = 0;
            end
          end
        end
      end
      prev_drop_inc = int'(drop_inc);

      // credits, one back in the cycle of the last item at the earliest
      for (int i = credit_due.size() - 1; i >= 0; i--) begin
        if (credit_due[i] <= cycle) begin
          credits++;
          credit_due.delete(i);
        end
      end
    end
  end

  // stimulus

  task automatic idle_inputs();
    in_valid = 1'b0;
    ref_valid = 1'b0;
    ref_ctx = CTX_W'(mark_range(0, CONTEXTS - 1));
    ref_ecc = 1'(mark_range(0, 1));
    in_item  = cand_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endtask

  // contexts of no point in flight change at random
  always @(negedge clk) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (!in_use[i] && $urandom_range(0, 4) == 0) begin
        ctx[i] = ctx_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
      end
    end
  end

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    expect_q.delete();
    credit_due.delete();
    credits = CREDITS;
    prev_exists = 0;
    prev_short = 0;
    for (int i = 0; i < CONTEXTS; i++) in_use[i] = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // one point; with abort set a reset cuts it short at a random item, and the next
  // point's first item follows in the first cycle after the reset
  task automatic run_point(int id, bit run_first, bit abort, output bit aborted);
    point_t p;
    int free_ctx[$];
    int sent;
    int total;
    int abort_at;

    aborted = 0;
    do begin
      free_ctx.delete();
      for (int i = 0; i < CONTEXTS; i++) if (!in_use[i]) free_ctx.push_back(i);
      if (free_ctx.size() == 0) @(negedge clk);
    end while (free_ctx.size() == 0);
    p = make_point(id, run_first);
    p.ctx = free_ctx[$urandom_range(0, free_ctx.size()-1)];
    in_use[p.ctx] = 1;
    ctx[p.ctx].cfg.coinc = p.cfg;
    ctx[p.ctx].cfg.echoes = 3'(p.echoes);
    ctx[p.ctx].run_first = p.run_first;
    ctx[p.ctx].zoom_short = p.zoom_short;
    model_point(p);
    credit_delay_max = p.burst ? 0 : $urandom_range(0, 30);
    total = 0;
    for (int c = 0; c < RX_CHANNELS; c++) total += p.chan[c].n == 0 ? 1 : p.chan[c].n;
    abort_at = abort ? $urandom_range(1, total - 1) : -1;

    sent = 0;
    for (int c = 0; c < RX_CHANNELS; c++) begin
      int items;
      items = p.chan[c].n == 0 ? 1 : p.chan[c].n;
      while (credits == 0) begin
        idle_inputs();
        @(negedge clk);
      end
      credits--;
      for (int e = 0; e < items; e++) begin
        if (sent == abort_at) begin
          apply_reset($urandom_range(1, 4));
          cov_resets++;
          aborted = 1;
          return;
        end
        // the reference result of the point comes with its first item at the latest, and those of
        // contexts without a point in flight at random
        ref_valid = 1'b0;
        if (sent == 0) begin
          ref_valid = 1'b1;
          ref_ctx = CTX_W'(p.ctx);
          ref_ecc = p.ref_ecc;
        end else if (mark_range(0, 9) == 0) begin
          ref_ctx = CTX_W'(mark_range(0, CONTEXTS - 1));
          ref_ecc = 1'(mark_range(0, 1));
          ref_valid = !in_use[ref_ctx];
        end
        in_valid = 1'b1;
        send_point_id = id;
        in_item = cand_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        in_item.ctx = CTX_W'(p.ctx);
        in_item.chan = CH_W'(c);
        in_item.last = e == items - 1;
        in_item.flags = p.chan[c].flags;
        in_item.bsum = BSUM_W'(p.chan[c].bsum);
        in_item.ref_missing = 8'(p.chan[c].ref_missing);
        in_item.ref_double = 8'(p.chan[c].ref_double);
        if (p.chan[c].n == 0) begin
          in_item.has_echo = 1'b0;
          in_item.dropped = 1'b0;
          in_item.rank = '0;
        end else begin
          in_item.has_echo = 1'b1;
          in_item.dropped = p.chan[c].dropped[e];
          in_item.rank = CAND_RANK_W'(p.chan[c].rank[e]);
          in_item.time16 = TIME_W'(p.chan[c].time16[e]);
          in_item.sig = SIG_W'(p.chan[c].sig[e]);
          in_item.width = WIDTH_W'(p.chan[c].width[e]);
          in_item.range16 = RANGE_W'(p.chan[c].range16[e]);
        end
        sent++;
        @(negedge clk);
        if (!p.burst && $urandom_range(0, 5) == 0) begin
          idle_inputs();
          repeat ($urandom_range(1, 3)) @(negedge clk);
        end
      end
      // a gap between the slots of the sweep
      if (!p.burst && c % RX_BANKS == RX_BANKS - 1 && $urandom_range(0, 1) == 0) begin
        idle_inputs();
        repeat ($urandom_range(1, 60)) @(negedge clk);
      end
    end
    idle_inputs();
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (expect_q.size() > 0 && waited < DRAIN_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (expect_q.size() > 0) begin
      errors++;
      $error("%0d expected items never came out", expect_q.size());
    end
  endtask

  initial begin
    int reset_points[$];
    bit next_first;

    errors = 0;
    checks = 0;
    if ($value$plusargs("seed=%d", mark_state)) mark_state = mark_state * 32'h9e37_79b9 + 32'h7f4a_7c15;
    if (mark_state == 0) mark_state = 1;
    cycle = 0;
    longest_run = 0;
    first_lat_min = 1 << 30;
    first_lat_max = 0;
    end_lat_max = 0;
    end_lat_count = 0;
    drop_total = 0;
    drop_expected_total = 0;
    drops_cut = 0;
    items_out = 0;
    credits = CREDITS;
    credit_delay_max = 0;
    send_point_id = 0;
    for (int i = 0; i < CONTEXTS; i++) begin
      in_use[i] = 0;
      ctx[i] = '0;
    end
    for (int s = 0; s < SURFACES; s++) begin
      surface_base[s]  = 0;
      surface_slope[s] = 0;
    end
    // distinct points, so every drawn reset happens
    while (reset_points.size() < RESETS) begin
      int point = $urandom_range(10, POINTS - 10);
      int seen[$] = reset_points.find_first with (item == point);
      if (seen.size() == 0) reset_points.push_back(point);
    end
    idle_inputs();
    repeat (3) @(negedge clk);
    apply_reset(3);

    // after a reset the first point carries the first-point mark
    next_first = 1;
    for (int id = 0; id < POINTS; id++) begin
      bit aborted;
      bit abort;
      abort = 0;
      foreach (reset_points[i]) if (reset_points[i] == id) abort = 1;
      run_point(id, next_first, abort, aborted);
      next_first = aborted;
      if (!aborted && $urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 100)) @(negedge clk);
      end
    end
    drain();
    repeat (20) @(negedge clk);
    check("drops counted against the model", drop_total, drop_expected_total);

    $display("points %0d, resets %0d, items out %0d, removed %0d, counts cut off by a reset %0d", POINTS, cov_resets,
             items_out, drop_total, drops_cut);
    $display("support 0..5: %0d %0d %0d %0d %0d %0d, edge at 16 WINDOW %0d, at 16 WINDOW + 1 %0d", cov_support[0],
             cov_support[1], cov_support[2], cov_support[3], cov_support[4], cov_support[5], cov_edge_hit,
             cov_edge_miss);
    $display("need 1..5: %0d %0d %0d %0d %0d, echoes 1..4: %0d %0d %0d %0d", cov_need[1], cov_need[2], cov_need[3],
             cov_need[4], cov_need[5], cov_echoes[1], cov_echoes[2], cov_echoes[3], cov_echoes[4]);
    $display("neighbour sets: %0d %0d %0d %0d %0d %0d %0d %0d", cov_sets[0], cov_sets[1], cov_sets[2], cov_sets[3],
             cov_sets[4], cov_sets[5], cov_sets[6], cov_sets[7]);
    $display("points: FLAG %0d, DROP %0d, off %0d, first-point mark %0d, ZOOM_SHORT %0d, after ZOOM_SHORT %0d",
             cov_flag_mode, cov_drop_mode, cov_disabled, cov_run_first, cov_zoom_short, cov_after_short);
    $display("candidates: strong pass %0d, sig at STRONG %0d, dropped reached %0d, beyond %0d, removed %0d",
             cov_strong_pass, cov_strong_equal, cov_dropped_reached, cov_dropped_beyond, cov_removed);
    $display("removed beyond the cut %0d, channels all removed %0d, empty %0d, of eight %0d, end channels %0d",
             cov_removed_beyond, cov_all_removed, cov_empty, cov_full_channels, cov_end_channels);
    $display("saturated ranges %0d, points reading the previous point %0d, longest input run %0d", cov_saturated,
             cov_prev_used, longest_run);
    $display("latency: first item %0d to %0d cycles after channel c + 1, last record %0d at most after channel 63",
             first_lat_min, first_lat_max, end_lat_max);
    $display("points timed %0d", end_lat_count);
    $display("marks: supports from a marked neighbour %0d (previous point %0d), records marked by a neighbour %0d (previous point only %0d)",
             cov_mark_support, cov_mark_prev_support, cov_mark_flag, cov_mark_prev_flag);
    $display("marks: marked neighbours of a channel without candidate %0d, with the filter off %0d, points with a marked reference %0d",
             cov_mark_no_cand, cov_mark_off, cov_ref_ecc);
    $display("checks %0d, errors %0d", checks, errors);

    // the stimulus must have reached every case it is meant to cover
    for (int s = 0; s <= COINC_NEIGHBOURS; s++) begin
      if (cov_support[s] == 0) begin
        $error("no candidate with support %0d", s);
        errors++;
      end
    end
    for (int n = 1; n <= COINC_NEED_MAX; n++) begin
      if (cov_need[n] == 0) begin
        $error("no point with NEED %0d", n);
        errors++;
      end
    end
    for (int e = 1; e <= MAX_ECHOES; e++) begin
      if (cov_echoes[e] == 0) begin
        $error("no point with ECHOES %0d", e);
        errors++;
      end
    end
    for (int s = 0; s < 8; s++) begin
      if (cov_sets[s] == 0) begin
        $error("no point with neighbour set %0d", s);
        errors++;
      end
    end
    if (cov_edge_hit == 0 || cov_edge_miss == 0 || cov_flag_mode == 0 || cov_drop_mode == 0 ||
        cov_disabled == 0 || cov_strong_pass == 0 || cov_strong_equal == 0 || cov_dropped_reached == 0 ||
        cov_dropped_beyond == 0 || cov_removed_beyond == 0 || cov_all_removed == 0 || cov_empty == 0 ||
        cov_run_first == 0 || cov_zoom_short == 0 || cov_after_short == 0 || cov_prev_used == 0 ||
        cov_saturated == 0 || cov_resets < RESETS || cov_full_channels == 0 || cov_end_channels == 0 ||
        longest_run < 4 * CANDIDATES || end_lat_count == 0 || cov_mark_support == 0 ||
        cov_mark_prev_support == 0 || cov_mark_flag == 0 || cov_mark_prev_flag == 0 || cov_mark_no_cand == 0 ||
        cov_mark_off == 0 || cov_ref_ecc == 0) begin
      $error("stimulus missed a case it must cover");
      errors++;
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
