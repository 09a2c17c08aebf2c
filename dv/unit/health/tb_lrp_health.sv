`timescale 1ns / 1ps

module tb_lrp_health;
  import lrp_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = !i_clk;

  logic [15:0] rate_hi = 16'hffff;
  logic [15:0] rate_lo = 16'h0000;
  logic [15:0] sat_thr = 16'hffff;
  logic [EV_LANES-1:0] acc_valid = '0;
  logic [EV_LANES-1:0][CH_W-1:0] acc_chan = '0;
  logic [BANKS-1:0][HITS_W-1:0] sat_events = '0;
  logic point_close = 1'b0;
  logic fence_done = 1'b0;
  logic ref_valid = 1'b0;
  logic [REF_CHANNELS-1:0] ref_have = '0;
  logic overrun = 1'b0;
  ctx_t [CONTEXTS-1:0] ctx = '0;
  sweep_t sweep = '0;
  bin_t [RX_BANKS-1:0] sweep_data = '0;
  zinfo_t [PROC_LANES-1:0] sweep_info = '0;
  logic [STUCK_W-1:0] stuck_thr = STUCK_W'(4);
  logic [CNT_W-1:0] stuck_min = CNT_W'(8);
  logic [HEALTH_W-1:0] clear = '0;
  logic [HEALTH_W-1:0] status;
  logic [CH_W-1:0] chan;
  logic [CH_W-1:0] stuck_chan;
  logic [RX_CHANNELS-1:0] stuck_map;
  logic evt;

  lrp_health u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rate_hi    (rate_hi),
      .i_rate_lo    (rate_lo),
      .i_sat_thr    (sat_thr),
      .i_acc_valid  (acc_valid),
      .i_acc_chan   (acc_chan),
      .i_sat_events (sat_events),
      .i_point_close(point_close),
      .i_fence_done (fence_done),
      .i_ref_valid  (ref_valid),
      .i_ref_have   (ref_have),
      .i_overrun    (overrun),
      .i_ctx        (ctx),
      .i_sweep      (sweep),
      .i_sweep_data (sweep_data),
      .i_sweep_info (sweep_info),
      .i_stuck_thr  (stuck_thr),
      .i_stuck_min  (stuck_min),
      .i_clear      (clear),
      .o_status     (status),
      .o_chan       (chan),
      .o_stuck_chan (stuck_chan),
      .o_stuck_map  (stuck_map),
      .o_evt        (evt)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int trips = 0;
  int sat_trips = 0;
  int fence_decided = 0;
  int stuck_sets = 0;
  int stuck_exits = 0;
  int stuck_full_runs = 0;
  int wrap_traps = 0;
  int thr_moves = 0;
  int full_channels = 0;
  int fold_saves = 0;
  int zoom_channels = 0;
  int zoom_overrides = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 10) $error("[%0d] check failed: %s", cycle, what);
    end
  endtask

  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // model state, updated at each clock edge from the inputs of the cycle before it
  int cnt[64];
  int sat_cnt;
  int snap[64];
  int snap_sat;
  int rate_hi_snap;
  int rate_lo_snap;
  int sat_thr_snap;
  int sat_at_close;
  bit close_d1;
  bit close_d2;
  bit fence_d1;
  bit fence_d2;
  logic [HEALTH_W-1:0] set_rate_d1;
  logic [HEALTH_W-1:0] set_sat_d1;
  logic [CH_W-1:0] chan_rate_d1;
  bit trip_d1;
  logic [HEALTH_W-1:0] set_ref_d1;
  logic [HEALTH_W-1:0] exp_status;
  logic [CH_W-1:0] exp_chan;
  logic [CH_W-1:0] exp_stuck_chan;
  bit exp_evt;

  // Stuck checks in flight. A channel ending at edge e is classified with STUCK_MIN at edge e + 2,
  // counted with STUCK_POINTS at edge e + 3 and reaches HEALTH_STATUS at edge e + 4, the
  // latencies of the design's pipeline.
  localparam int unsigned STUCK_CLASSIFY_AT = 2;
  localparam int unsigned STUCK_COUNT_AT = 3;
  localparam int unsigned STUCK_STATUS_AT = 4;

  typedef struct {
    int edge_at;
    int slot;
    bit zoom;
    bit coarse_stuck[RX_BANKS];
    int total[RX_BANKS];
    int largest[RX_BANKS];
    int largest_all[RX_BANKS];
    bit stuck[RX_BANKS];
    bit kept[RX_BANKS];
  } stuck_check_t;

  stuck_check_t stuck_queue[$];
  int lane_total[RX_BANKS];
  int lane_largest[RX_BANKS];
  int lane_largest_all[RX_BANKS];
  int run[RX_CHANNELS];
  logic [RX_CHANNELS-1:0] map_before;
  logic [STUCK_W-1:0] thr_before;

  function automatic int sat16(input int value);
    return value > 65535 ? 65535 : value;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (cnt[c]) cnt[c] = 0;
      sat_cnt = 0;
      sat_at_close = 0;
      close_d1 = 0;
      close_d2 = 0;
      fence_d1 = 0;
      fence_d2 = 0;
      set_rate_d1 = '0;
      set_sat_d1 = '0;
      trip_d1 = 0;
      chan_rate_d1 = '0;
      set_ref_d1 = '0;
      exp_status = '0;
      exp_chan = '0;
      exp_stuck_chan = '0;
      exp_evt = 0;
      stuck_queue.delete();
      foreach (run[c]) run[c] = 0;
      foreach (lane_total[l]) begin
        lane_total[l] = 0;
        lane_largest[l] = 0;
        lane_largest_all[l] = 0;
      end
      map_before = '0;
      thr_before = stuck_thr;
    end else begin
      logic [HEALTH_W-1:0] set_now;
      logic [HEALTH_W-1:0] next_status;
      logic [RX_CHANNELS-1:0] exp_map;
      int inc[64];
      int sat_inc;

      cycle++;
      check(status == exp_status, $sformatf("status %b expected %b", status, exp_status));
      check(chan == exp_chan, $sformatf("chan %0d expected %0d", chan, exp_chan));
      check(stuck_chan == exp_stuck_chan, $sformatf(
            "stuck chan %0d expected %0d", stuck_chan, exp_stuck_chan));
      check(evt == exp_evt, $sformatf("evt %0d expected %0d", evt, exp_evt));

      // the map follows STUCK_POINTS at once
      foreach (run[c]) exp_map[c] = run[c] >= int'(stuck_thr);
      check(stuck_map == exp_map, $sformatf("stuck map %h expected %h", stuck_map, exp_map));
      if (stuck_thr != thr_before && exp_map != map_before) thr_moves++;
      map_before = exp_map;
      thr_before = stuck_thr;

      // rate results of a close and saturation results of a fence two cycles back
      set_now = set_ref_d1;
      if (close_d2) begin
        set_now |= set_rate_d1;
        if (trip_d1) begin
          exp_chan = chan_rate_d1;
          trips++;
        end
      end
      if (fence_d2) begin
        set_now |= set_sat_d1;
      end

      // results of a close or a fence one cycle back, against the thresholds of that cycle
      if (close_d1) begin
        logic [4:0] rate_set;
        rate_set = '0;
        trip_d1  = 0;
        for (int c = 0; c < 64; c++) begin
          if (snap[c] > rate_hi_snap) rate_set[0] = 1;
          if (snap[c] < rate_lo_snap) rate_set[1] = 1;
          if (snap[c] > rate_hi_snap || snap[c] < rate_lo_snap) begin
            trip_d1 = 1;
            chan_rate_d1 = CH_W'(c);
          end
        end
        set_rate_d1 = rate_set;
      end
      if (fence_d1) begin
        set_sat_d1 = '0;
        set_sat_d1[2] = snap_sat > sat_thr_snap;
        if (set_sat_d1[2]) sat_trips++;
        // saturation that arrived between close and fence decided the outcome
        if ((snap_sat > sat_thr_snap) != (sat_at_close > sat_thr_snap)) fence_decided++;
      end
      stuck_step(set_now);
      next_status = (exp_status & ~clear) | set_now;
      exp_evt = (next_status & ~exp_status) != 0;
      exp_status = next_status;
      close_d2 = close_d1;
      fence_d2 = fence_d1;

      // counts from this cycle's inputs
      foreach (inc[c]) inc[c] = 0;
      for (int l = 0; l < EV_LANES; l++) begin
        if (acc_valid[l] && acc_chan[l] < 64) inc[acc_chan[l]]++;
      end
      sat_inc = 0;
      for (int b = 0; b < BANKS; b++) sat_inc += int'(sat_events[b]);
      close_d1 = point_close;
      fence_d1 = fence_done;
      if (point_close) begin
        foreach (cnt[c]) begin
          snap[c] = cnt[c];
          cnt[c]  = inc[c];
        end
        sat_at_close = sat_cnt;
        rate_hi_snap = int'(rate_hi);
        rate_lo_snap = int'(rate_lo);
      end else begin
        foreach (cnt[c]) cnt[c] = sat16(cnt[c] + inc[c]);
      end
      if (fence_done) begin
        snap_sat = sat_cnt;
        sat_cnt = sat_inc;
        sat_thr_snap = int'(sat_thr);
      end else begin
        sat_cnt = sat16(sat_cnt + sat_inc);
      end
      set_ref_d1 = '0;
      set_ref_d1[3] = ref_valid && ref_have == 0;
      set_ref_d1[4] = overrun;
      stuck_sweep_in();
    end
  end

  // sum and largest count of each lane's channel, from this edge's sweep inputs
  // the fold bin of the swept point's context, or -1
  function automatic int fold_of(int c);
    if (!ctx[c].cfg.zoom && ctx[c].cfg.mode == MODE_FIRST_PHOTON && ctx[c].cfg.gate_lo != 0) begin
      return int'(ctx[c].cfg.gate_lo) - 1;
    end
    return -1;
  endfunction

  function automatic void stuck_sweep_in();
    stuck_check_t entry;
    bit fold;
    if (!sweep.valid) return;
    fold = int'(sweep.bin) == fold_of(int'(sweep.ctx));
    for (int l = 0; l < RX_BANKS; l++) begin
      int count;
      count = int'(sweep_data[l].cnt);
      if (sweep.first) begin
        lane_total[l] = 0;
        lane_largest[l] = 0;
        lane_largest_all[l] = 0;
      end
      lane_total[l] += count;
      if (!fold && count > lane_largest[l]) lane_largest[l] = count;
      if (count > lane_largest_all[l]) lane_largest_all[l] = count;
    end
    if (!sweep.last) return;
    entry.edge_at = cycle;
    entry.slot = int'(sweep.slot);
    entry.zoom = ctx[sweep.ctx].cfg.zoom;
    for (int l = 0; l < RX_BANKS; l++) begin
      entry.coarse_stuck[l] = sweep_info[l].coarse_stuck;
      entry.total[l] = lane_total[l];
      entry.largest[l] = lane_largest[l];
      entry.largest_all[l] = lane_largest_all[l];
      entry.stuck[l] = 0;
      entry.kept[l] = 0;
    end
    stuck_queue.push_back(entry);
  endfunction

  // classify, count and report the checks that reach their stage at this edge
  function automatic void stuck_step(ref logic [HEALTH_W-1:0] set_now);
    for (int i = 0; i < stuck_queue.size(); i++) begin
      int age;
      age = cycle - stuck_queue[i].edge_at;
      if (age == STUCK_CLASSIFY_AT) begin
        for (int l = 0; l < RX_BANKS; l++) begin
          int total;
          int largest;
          total = stuck_queue[i].total[l];
          largest = stuck_queue[i].largest[l];
          stuck_queue[i].stuck[l] = total == 0 || (total >= int'(stuck_min) && largest == total);
          // a zoom point takes the condition that the pick found in the coarse histogram
          if (stuck_queue[i].zoom) begin
            zoom_channels++;
            if (stuck_queue[i].coarse_stuck[l] != stuck_queue[i].stuck[l]) zoom_overrides++;
            stuck_queue[i].stuck[l] = stuck_queue[i].coarse_stuck[l];
            continue;
          end
          // an 11-bit sum that wrapped instead of saturating would call this channel stuck
          if (total >= 2048 && total % 2048 == largest && largest >= int'(stuck_min)) wrap_traps++;
          // the fold bin alone would have made this channel stuck
          if (total > 0 && total >= int'(stuck_min) && stuck_queue[i].largest_all[l] == total
              && largest != total) begin
            fold_saves++;
          end
        end
      end
      if (age == STUCK_COUNT_AT) begin
        for (int l = 0; l < RX_BANKS; l++) begin
          int c;
          c = RX_BANKS * stuck_queue[i].slot + l;
          if (stuck_queue[i].stuck[l]) begin
            run[c] = run[c] < 15 ? run[c] + 1 : 15;
            if (run[c] == 15) stuck_full_runs++;
          end else begin
            if (run[c] >= int'(stuck_thr)) stuck_exits++;
            run[c] = 0;
          end
          stuck_queue[i].kept[l] = run[c] >= int'(stuck_thr);
        end
      end
      if (age == STUCK_STATUS_AT) begin
        for (int l = 0; l < RX_BANKS; l++) begin
          if (stuck_queue[i].kept[l]) begin
            set_now[5] = 1'b1;
            exp_stuck_chan = CH_W'(RX_BANKS * stuck_queue[i].slot + l);
          end
        end
        if (set_now[5]) stuck_sets++;
      end
    end
    while (stuck_queue.size() != 0 && cycle - stuck_queue[0].edge_at >= STUCK_STATUS_AT) begin
      void'(stuck_queue.pop_front());
    end
  endfunction

  // sweep: points of eight slots, each lane one channel per slot, bins with gaps
  typedef enum int {
    PATTERN_EMPTY,
    PATTERN_ONE_BIN,
    PATTERN_WRAP,
    PATTERN_SPREAD,
    PATTERN_LARGE,
    PATTERN_FOLD
  } pattern_e;

  bit sweep_stop = 0;
  int sweep_points = 0;
  pattern_e pattern[RX_CHANNELS];
  int pattern_left[RX_CHANNELS];
  int one_bin_value[RX_CHANNELS];
  // the coarse condition of a channel holds over runs of zoom points, as the fine patterns do
  bit coarse_value[RX_CHANNELS];
  int coarse_left[RX_CHANNELS];

  function automatic pattern_e pick_pattern();
    int roll;
    roll = $urandom % 100;
    if (roll < 25) return PATTERN_EMPTY;
    if (roll < 55) return PATTERN_ONE_BIN;
    if (roll < 65) return PATTERN_WRAP;
    if (roll < 80) return PATTERN_SPREAD;
    if (roll < 88) return PATTERN_FOLD;
    return PATTERN_LARGE;
  endfunction

  // counts of one channel in one point, len bins
  function automatic void fill_channel(input int c, input int len, input int fold,
                                       ref int counts[]);
    int where;
    counts = new[len];
    foreach (counts[b]) counts[b] = 0;
    case (pattern[c])
      PATTERN_ONE_BIN: begin
        where = $urandom % len;
        counts[where] = one_bin_value[c];
        // now and then a stray hit elsewhere breaks the run
        if (len > 1 && $urandom % 8 == 0) counts[(where+1)%len] += 1;
      end
      PATTERN_WRAP: begin
        // largest m, and m + 2048 in all, so an 11-bit sum that wraps reads m
        int m;
        int k;
        int parts[$];
        m = 300 + $urandom % 724;
        k = 2048 / m;
        parts.push_back(m);
        for (int i = 0; i < k; i++) parts.push_back(m);
        parts.push_back(2048 % m);
        parts.shuffle();
        foreach (parts[i]) if (i < len) counts[i] = parts[i];
      end
      PATTERN_SPREAD: begin
        foreach (counts[b]) counts[b] = $urandom % 3;
      end
      PATTERN_FOLD: begin
        // every hit in the fold bin, and now and then one more elsewhere
        where = (fold >= 0 && fold < len) ? fold : $urandom % len;
        counts[where] = one_bin_value[c];
        if (len > 1 && $urandom % 3 == 0) counts[(where+1)%len] = 1;
      end
      PATTERN_LARGE: begin
        foreach (counts[b]) counts[b] = ($urandom % 3 == 0) ? 700 + $urandom % 324 : $urandom % 4;
      end
      default: ;
    endcase
  endfunction

  task automatic sweep_point();
    int len;
    int counts[RX_BANKS][];
    int point_ctx;
    bit zoom;
    bit coarse_stuck[RX_BANKS];
    // the swept point's context, FIRST_PHOTON with a fold bin inside short channels half the time
    // and a zoom point one time in three, whose gates are time bins up to 2,047
    point_ctx = $urandom % CONTEXTS;
    zoom = $urandom % 3 == 0;
    ctx[point_ctx].cfg.zoom <= zoom;
    ctx[point_ctx].cfg.mode <= ($urandom % 2 == 0) ? MODE_FIRST_PHOTON : MODE_MULTI_EVENT;
    if (zoom) begin
      ctx[point_ctx].cfg.gate_lo <= TBIN_W'($urandom);
    end else begin
      ctx[point_ctx].cfg.gate_lo <= ($urandom % 4 == 0) ? BIN_W'($urandom) : BIN_W'($urandom % 12);
    end
    @(posedge i_clk);
    for (int c = 0; c < RX_CHANNELS; c++) begin
      if (pattern_left[c] == 0) begin
        pattern[c] = pick_pattern();
        pattern_left[c] = 1 + $urandom % 20;
        // single-bin counts around STUCK_MIN, or anywhere
        one_bin_value[c] = ($urandom % 2 == 0) ? int'(stuck_min) - 2 + $urandom % 5 : $urandom % 1024;
        if (one_bin_value[c] < 0) one_bin_value[c] = 0;
        if (one_bin_value[c] > 1023) one_bin_value[c] = 1023;
      end
      pattern_left[c]--;
      if (zoom) begin
        if (coarse_left[c] == 0) begin
          coarse_value[c] = $urandom % 2 == 0;
          coarse_left[c]  = 1 + $urandom % 20;
        end
        coarse_left[c]--;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      case ($urandom % 100)
        0: begin
          len = BINS;
          full_channels++;
        end
        1, 2, 3, 4, 5, 6, 7, 8, 9, 10: len = 1 + $urandom % 3;
        default: len = 8 + $urandom % 17;
      endcase
      for (int l = 0; l < RX_BANKS; l++) begin
        fill_channel(RX_BANKS * slot + l, len, fold_of(point_ctx), counts[l]);
        // the coarse condition, now and then against what the swept bins would say
        coarse_stuck[l] = coarse_value[RX_BANKS*slot+l];
      end
      for (int b = 0; b < len; b++) begin
        // pauses as the lanes or the dump path hold the sweep, with no channel info meanwhile
        if ($urandom % 5 == 0) begin
          sweep.valid <= 1'b0;
          sweep_info  <= {PROC_LANES{zinfo_t'($urandom)}};
          repeat (1 + $urandom % 3) @(posedge i_clk);
        end
        for (int l = 0; l < RX_BANKS; l++) begin
          sweep_info[l].mask <= PAGES'($urandom);
          sweep_info[l].coarse_sat <= 1'($urandom);
          sweep_info[l].coarse_stuck <= zoom ? coarse_stuck[l] : 1'($urandom);
        end
        sweep.valid <= 1'b1;
        sweep.ctx   <= CTX_W'(point_ctx);
        sweep.slot  <= SLOT_W'(slot);
        sweep.bin   <= BIN_W'(b);
        sweep.first <= b == 0;
        sweep.last  <= b == len - 1;
        for (int l = 0; l < RX_BANKS; l++) begin
          sweep_data[l].cnt  <= CNT_W'(counts[l][b]);
          sweep_data[l].rsum <= RSUM_W'($urandom);
        end
        @(posedge i_clk);
      end
      sweep.valid <= 1'b0;
      if ($urandom % 2 == 0) @(posedge i_clk);
    end
    sweep_points++;
  endtask

  initial begin
    foreach (pattern_left[c]) pattern_left[c] = 0;
    foreach (coarse_left[c]) coarse_left[c] = 0;
    @(posedge i_clk iff i_rst_n);
    while (!sweep_stop) begin
      sweep_point();
      sweep.valid <= 1'b0;
      repeat ($urandom % 30) @(posedge i_clk);
    end
  end

  // thresholds of the stuck check, moved at any time
  initial begin
    @(posedge i_clk iff i_rst_n);
    while (!sweep_stop) begin
      @(posedge i_clk);
      if ($urandom % 600 == 0) begin
        stuck_min <= ($urandom % 4 == 0) ? CNT_W'($urandom) : CNT_W'($urandom % 40);
      end
      if ($urandom % 900 == 0) begin
        stuck_thr <= ($urandom % 3 == 0) ? STUCK_W'(1 + $urandom % 15) : STUCK_W'(1 + $urandom % 5);
      end
    end
  end

  // stimulus
  int fence_due[$];

  initial begin
    int point_len;
    int point_max;
    int hot;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    point_len = 0;
    point_max = 500;
    hot = 5;
    for (int k = 0; k < CYCLES; k++) begin
      @(posedge i_clk);
      // fences retire in close order, 6 to 80 cycles after their close
      fence_done <= 1'b0;
      if (fence_due.size() != 0 && k >= fence_due[0]) begin
        fence_done <= 1'b1;
        void'(fence_due.pop_front());
      end
      for (int l = 0; l < EV_LANES; l++) begin
        acc_valid[l] <= ($urandom % 4) != 0;
        // one hot channel, lanes often on one channel, some reference channels
        case ($urandom % 4)
          0: acc_chan[l] <= CH_W'(hot);
          1: acc_chan[l] <= CH_W'(64 + $urandom % 2);
          default: acc_chan[l] <= CH_W'($urandom % 64);
        endcase
      end
      for (int b = 0; b < BANKS; b++)
      sat_events[b] <= ($urandom % 8 == 0) ? HITS_W'($urandom % 5) : '0;
      // thresholds that move right after a close or a fence must not reach its check
      if ((point_close || fence_done) && $urandom % 2 == 0) begin
        rate_hi <= 16'($urandom % 110);
        rate_lo <= 16'($urandom % 30);
        sat_thr <= 16'($urandom % 220);
      end
      point_len++;
      point_close <= 1'b0;
      if (point_len > point_max) begin
        point_close <= 1'b1;
        point_len = 0;
        // some short points close again before the fence of the last one
        point_max = ($urandom % 4 == 0) ? 10 + $urandom % 40 : 300 + $urandom % 500;
        fence_due.push_back(
            (fence_due.size() != 0 && fence_due[$] >= k + 6) ? fence_due[$] + 1 : k + 6 + $urandom % 75);
        hot = $urandom % 64;
        // narrow thresholds near the typical count put counts on the limits
        if ($urandom % 2 == 0) begin
          rate_hi <= 16'(8 + $urandom % 12);
          rate_lo <= 16'(4 + $urandom % 12);
          sat_thr <= 16'(5 + $urandom % 30);
        end else begin
          rate_hi <= 16'(30 + $urandom % 80);
          rate_lo <= 16'($urandom % 20);
          sat_thr <= 16'(20 + $urandom % 200);
        end
      end
      ref_valid <= ($urandom % 200) == 0;
      ref_have <= REF_CHANNELS'($urandom);
      overrun <= ($urandom % 500) == 0;
      clear <= ($urandom % 40 == 0) ? HEALTH_W'($urandom) : '0;
    end
    sweep_stop = 1;
    $display(
        "checks %0d, errors %0d, rate trips %0d, saturation trips %0d, decided at the fence %0d",
        checks, errors, trips, sat_trips, fence_decided);
    $display(
        "stuck: points %0d, full channels %0d, status sets %0d, map exits %0d, runs at 15 %0d, wrap traps %0d, threshold moves %0d, fold saves %0d, zoom channels %0d, coarse overrides %0d",
        sweep_points, full_channels, stuck_sets, stuck_exits, stuck_full_runs, wrap_traps,
        thr_moves, fold_saves, zoom_channels, zoom_overrides);
    if (errors == 0 && checks > 0 && trips > 0 && sat_trips > 0 && fence_decided > 0
        && stuck_sets > 0 && stuck_exits > 0 && stuck_full_runs > 0 && wrap_traps > 0
        && thr_moves > 0 && full_channels > 0 && fold_saves > 0 && zoom_overrides > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
