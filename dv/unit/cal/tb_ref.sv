module tb_ref;
  import lrp_pkg::*;

  localparam int POINTS = 60;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  ctx_t     [    CONTEXTS-1:0]           ctx;
  sweep_t                                sweep;
  bin_t     [REF_CHANNELS-1:0]           ref_data;
  logic     [REF_CHANNELS-1:0]           ref_flag;
  logic     [    EV_LANES-1:0]           evt_valid;
  logic     [    EV_LANES-1:0]           evt_chan;
  logic     [    EV_LANES-1:0][TS_W-1:0] evt_ts;
  logic                                  shot_close;
  logic     [       CTX_W-1:0]           shot_ctx;
  logic                                  ref_valid;
  ref_res_t                              ref_res;
  logic                                  ref_ecc;
  logic                                  missing_inc;
  logic                                  double_inc;

  always #1 clk = !clk;

  lrp_ref dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ctx        (ctx),
      .i_sweep      (sweep),
      .i_ref_data   (ref_data),
      .i_ref_ecc    (ref_flag),
      .i_evt_valid  (evt_valid),
      .i_evt_chan   (evt_chan),
      .i_evt_ts     (evt_ts),
      .i_shot_close (shot_close),
      .i_shot_ctx   (shot_ctx),
      .o_ref_valid  (ref_valid),
      .o_ref        (ref_res),
      .o_ref_ecc    (ref_ecc),
      .o_missing_inc(missing_inc),
      .o_double_inc (double_inc)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned have_count = 0;
  int unsigned marked_one = 0;
  int unsigned marked_both = 0;
  int unsigned marked_late = 0;
  int unsigned missing_total_model = 0;
  int unsigned double_total_model = 0;
  int unsigned missing_pulses = 0;
  int unsigned double_pulses = 0;
  int          cycles = 0;
  int          ref_cycle = -1;

  ref_res_t    res_q                   [       $];
  bit          ecc_q                   [       $];
  int          res_cycle_q             [       $];

  // events of a close cycle, carried to the next shot
  int          carry_bin               [       $];
  int          carry_ch                [       $];

  // per-context expected counts
  int          exp_missing             [CONTEXTS];
  int          exp_double              [CONTEXTS];

  // model of one channel's reference time
  task automatic model_time(input int h[1024], input int r[1024], input ctx_t c, output bit have,
                            output int unsigned t);
    int best;
    int best_bin;
    int lo;
    int hi;
    int weight;
    int side;
    int rsum;
    longint x;
    longint q;
    longint tt;
    int min_count;

    lo = c.cfg.ref_lo;
    hi = c.cfg.ref_hi;
    best = -1;
    best_bin = 0;
    for (int b = lo; b <= hi; b++) begin
      if (h[b] > best) begin
        best = h[b];
        best_bin = b;
      end
    end
    min_count = c.cfg.ref_min == 0 ? 1 : c.cfg.ref_min;
    have = best >= min_count;
    t = 0;
    if (!have) return;
    weight = h[best_bin];
    side   = 0;
    rsum   = r[best_bin];
    if (best_bin - 1 >= lo && best_bin - 1 >= 0) begin
      weight += h[best_bin-1];
      side -= h[best_bin-1];
      rsum += r[best_bin-1];
    end
    if (best_bin + 1 <= hi && best_bin + 1 <= 1023) begin
      weight += h[best_bin+1];
      side += h[best_bin+1];
      rsum += r[best_bin+1];
    end
    x = 32 * longint'(side) + rsum;
    q = (32 * (x < 0 ? -x : x) + weight) / (2 * weight);
    if (x < 0) q = -q;
    tt = 512 * longint'(best_bin) + q;
    if (tt < 0) tt = 0;
    if (tt > (1 << 20) - 1) tt = (1 << 20) - 1;
    t = int'(tt);
  endtask

  task automatic random_hist(output int h[1024], output int r[1024]);
    int kind;
    int centre;
    int amp;
    kind = $urandom_range(0, 9);
    for (int b = 0; b < 1024; b++) begin
      h[b] = $urandom_range(0, 7) == 0 ? $urandom_range(0, 2) : 0;
    end
    if (kind != 0) begin
      centre = $urandom_range(0, 1023);
      if (kind == 1) centre = $urandom_range(0, 1) ? 0 : 1023;
      amp = $urandom_range(1, 1023);
      for (int d = -2; d <= 2; d++) begin
        int b;
        b = centre + d;
        if (b >= 0 && b <= 1023) begin
          h[b] = amp / (1 + 3 * d * d);
        end
      end
      if (kind == 2 && centre < 1020) h[centre+3] = h[centre];
    end
    for (int b = 0; b < 1024; b++) begin
      r[b] = h[b] * $urandom_range(0, 31);
    end
  endtask

  // reference window of the point being built
  int ctx_lo;
  int ctx_hi;

  // bin flags of a channel: none, a few uncorrectable bins read as zero, every bin of a marked
  // channel, or the bins from an uncorrectable read to the end
  task automatic random_flags(inout int h[1024], inout int r[1024], output bit flag[1024],
                              output bit marked);
    int kind;
    int from;
    kind = $urandom_range(0, 9);
    marked = kind >= 6;
    for (int b = 0; b < 1024; b++) flag[b] = 0;
    case (kind)
      6, 7: begin
        repeat ($urandom_range(1, 3)) begin
          int b;
          b = $urandom_range(0, 2) == 0 ? $urandom_range(0, 1023) : $urandom_range(
              ctx_lo, ctx_hi);
          flag[b] = 1;
          h[b] = 0;
          r[b] = 0;
        end
      end
      8: begin
        for (int b = 0; b < 1024; b++) flag[b] = 1;
      end
      9: begin
        from = $urandom_range(0, 1023);
        h[from] = 0;
        r[from] = 0;
        for (int b = from; b < 1024; b++) flag[b] = 1;
        if (from > 900) marked_late++;
      end
      default: ;
    endcase
  endtask

  task automatic random_cfg(int c);
    int lo;
    int hi;
    lo = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 1023);
    hi = $urandom_range(0, 3) == 0 ? 1023 : $urandom_range(lo, 1023);
    ctx[c].cfg.ref_lo = BIN_W'(lo);
    ctx[c].cfg.ref_hi = BIN_W'(hi);
    ctx[c].cfg.ref_min = CNT_W'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 300));
    ctx[c].cfg.pulse_width = PW_W'($urandom_range(1, 15));
    ctx[c].cfg.mode = acq_mode_e'($urandom_range(0, 1));
    // the reference path is that of a point without zoom in a zoom point too
    ctx[c].cfg.zoom = 1'($urandom_range(0, 1));
  endtask

  // shots of one point, with events of the next shot sometimes in the close cycle
  task automatic run_shots(int c, int shots, int next_c);
    int lo;
    int hi;
    for (int s = 0; s < shots; s++) begin
      int len;
      int seen[2];
      int min_bin[2];
      int max_bin[2];
      len = $urandom_range(2, 12);
      lo  = ctx[c].cfg.ref_lo;
      hi  = ctx[c].cfg.ref_hi;
      for (int ch = 0; ch < 2; ch++) begin
        seen[ch] = 0;
        min_bin[ch] = 1024;
        max_bin[ch] = -1;
      end
      foreach (carry_bin[i]) begin
        if (carry_bin[i] >= lo && carry_bin[i] <= hi) begin
          seen[carry_ch[i]] = 1;
          if (carry_bin[i] < min_bin[carry_ch[i]]) min_bin[carry_ch[i]] = carry_bin[i];
          if (carry_bin[i] > max_bin[carry_ch[i]]) max_bin[carry_ch[i]] = carry_bin[i];
        end
      end
      carry_bin.delete();
      carry_ch.delete();
      for (int cyc = 0; cyc < len; cyc++) begin
        shot_ctx   <= CTX_W'(c);
        shot_close <= 1'b0;
        for (int l = 0; l < EV_LANES; l++) begin
          evt_valid[l] <= 1'b0;
          if (cyc > 0 && $urandom_range(0, 5) == 0) begin
            int bin;
            int ch;
            ch  = $urandom_range(0, 1);
            bin = $urandom_range(0, 2) == 0 ? $urandom_range(0, 1023) : $urandom_range(lo, hi);
            evt_valid[l] <= 1'b1;
            evt_chan[l] <= 1'(ch);
            evt_ts[l] <= TS_W'(bin * 32 + $urandom_range(0, 31));
            if (bin >= lo && bin <= hi) begin
              seen[ch] = 1;
              if (bin < min_bin[ch]) min_bin[ch] = bin;
              if (bin > max_bin[ch]) max_bin[ch] = bin;
            end
          end
        end
        @(posedge clk);
      end
      // events of the close cycle belong to the next shot of the same point
      shot_close <= 1'b1;
      shot_ctx   <= CTX_W'(c);
      for (int l = 0; l < EV_LANES; l++) begin
        evt_valid[l] <= 1'b0;
        if (s < shots - 1 && $urandom_range(0, 3) == 0) begin
          int bin;
          int ch;
          ch  = $urandom_range(0, 1);
          bin = $urandom_range(0, 2) == 0 ? $urandom_range(0, 1023) : $urandom_range(lo, hi);
          evt_valid[l] <= 1'b1;
          evt_chan[l] <= 1'(ch);
          evt_ts[l] <= TS_W'(bin * 32 + $urandom_range(0, 31));
          carry_bin.push_back(bin);
          carry_ch.push_back(ch);
        end
      end
      @(posedge clk);
      shot_close <= 1'b0;
      shot_ctx   <= CTX_W'(s == shots - 1 ? next_c : c);
      for (int ch = 0; ch < 2; ch++) begin
        if (!seen[ch]) begin
          exp_missing[c]++;
          missing_total_model++;
        end else if (ctx[c].cfg.mode == MODE_MULTI_EVENT && max_bin[ch] - min_bin[ch] > ctx[c].cfg.pulse_width) begin
          exp_double[c]++;
          double_total_model++;
        end
      end
    end
  endtask

  task automatic run_sweep(int c, input int h[2][1024], input int r[2][1024], input bit flag[2][1024]);
    for (int b = 0; b < 1024; b++) begin
      while ($urandom_range(
          0, 7
      ) == 0) begin
        sweep.valid <= 1'b0;
        ref_flag <= REF_CHANNELS'($urandom);
        @(posedge clk);
      end
      sweep.valid <= 1'b1;
      sweep.ctx   <= CTX_W'(c);
      sweep.slot  <= '0;
      sweep.bin   <= BIN_W'(b);
      for (int ch = 0; ch < 2; ch++) begin
        ref_data[ch].cnt  <= CNT_W'(h[ch][b]);
        ref_data[ch].rsum <= RSUM_W'(r[ch][b]);
        ref_flag[ch] <= flag[ch][b];
      end
      @(posedge clk);
    end
    // a few bins of later slots, which must be ignored
    for (int b = 0; b < 40; b++) begin
      sweep.valid <= 1'b1;
      sweep.slot <= 3'(1 + b % 7);
      sweep.bin <= BIN_W'(b);
      ref_data <= '1;
      ref_flag <= REF_CHANNELS'($urandom);
      @(posedge clk);
    end
    sweep.valid <= 1'b0;
    ref_flag <= '0;
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
    if (rst_n && sweep.valid && sweep.slot == '0 && sweep.bin == BIN_W'(1023)) ref_cycle = cycles;
    if (rst_n && ref_valid) begin
      res_q.push_back(ref_res);
      ecc_q.push_back(ref_ecc);
      res_cycle_q.push_back(cycles);
    end
    if (rst_n && missing_inc) missing_pulses++;
    if (rst_n && double_inc) double_pulses++;
  end

  initial begin
    int prev_c;
    ctx = '0;
    sweep = '0;
    ref_data = '0;
    ref_flag = '0;
    evt_valid = '0;
    evt_chan = '0;
    evt_ts = '0;
    shot_close = 1'b0;
    shot_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      random_cfg(c);
      exp_missing[c] = 0;
      exp_double[c]  = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    prev_c = 0;
    for (int p = 0; p < POINTS; p++) begin
      int c;
      int h[2][1024];
      int r[2][1024];
      bit flag[2][1024];
      bit marked[2];
      bit got_ecc;
      bit have[2];
      int unsigned t[2];
      int shots;
      ref_res_t got;
      int got_cycle;
      c = (prev_c + 1) % CONTEXTS;
      random_cfg(c);
      shots = $urandom_range(8, 40);
      run_shots(c, shots, (c + 1) % CONTEXTS);
      ctx_lo = ctx[c].cfg.ref_lo;
      ctx_hi = ctx[c].cfg.ref_hi;
      for (int ch = 0; ch < 2; ch++) begin
        random_hist(h[ch], r[ch]);
        random_flags(h[ch], r[ch], flag[ch], marked[ch]);
        model_time(h[ch], r[ch], ctx[c], have[ch], t[ch]);
        // a channel with a flagged bin has no time
        if (marked[ch]) have[ch] = 0;
      end
      if (marked[0] && marked[1]) marked_both++;
      else if (marked[0] || marked[1]) marked_one++;
      run_sweep(c, h, r, flag);
      while (res_q.size() == 0) @(posedge clk);
      got = res_q.pop_front();
      got_ecc = ecc_q.pop_front();
      checks++;
      if (got_ecc != (marked[0] || marked[1])) begin
        errors++;
        $error("point %0d: all-channel ECC %0b, expected %0b (channels marked %0b%0b)", p, got_ecc,
               marked[0] || marked[1], marked[1], marked[0]);
      end
      got_cycle = res_cycle_q.pop_front();
      checks++;
      if (got_cycle - ref_cycle != 31) begin
        errors++;
        $error("result %0d cycles after bin 1023, expected 31", got_cycle - ref_cycle);
      end
      if (got.ctx != CTX_W'(c) || got.have != {have[1], have[0]}
          || got.ch_time[0] != (have[0] ? TIME_W'(t[0]) : '0)
          || got.ch_time[1] != (have[1] ? TIME_W'(t[1]) : '0)
          || got.missing != 8'(exp_missing[c] > 255 ? 255 : exp_missing[c])
          || got.double_pulse != 8'(exp_double[c] > 255 ? 255 : exp_double[c])) begin
        errors++;
        $error(
            "point %0d: got ctx %0d have %b times %0d %0d missing %0d double %0d, expected ctx %0d have %b%b times %0d %0d missing %0d double %0d",
            p, got.ctx, got.have, got.ch_time[0], got.ch_time[1], got.missing, got.double_pulse, c,
            have[1], have[0], t[0], t[1], exp_missing[c], exp_double[c]);
      end
      if (have[0]) have_count++;
      exp_missing[c] = 0;
      exp_double[c]  = 0;
      @(posedge clk);
      prev_c = c;
    end
    repeat (20) @(posedge clk);
    checks++;
    if (missing_pulses != missing_total_model || double_pulses != double_total_model) begin
      errors++;
      $error("pulses: missing %0d double %0d, expected %0d %0d", missing_pulses, double_pulses,
             missing_total_model, double_total_model);
    end
    $display(
        "tb_ref: %0d checks, %0d errors, %0d points with a time on channel 64, %0d missing, %0d double",
        checks, errors, have_count, missing_total_model, double_total_model);
    $display("tb_ref: points with one marked channel %0d, both marked %0d, marked after bin 900 %0d",
             marked_one, marked_both, marked_late);
    if (marked_one == 0 || marked_both == 0) begin
      errors++;
      $error("no point with one or with both reference channels marked");
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
