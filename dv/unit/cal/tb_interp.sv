module tb_interp;
  import lrp_pkg::*;

  localparam int ITEMS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  ctx_t       [CONTEXTS-1:0] ctx;
  logic                      in_valid;
  echo_cand_t                cand;
  logic                      out_valid;
  echo_meas_t                meas;

  always #1 clk = !clk;

  lrp_interp dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_ctx  (ctx),
      .i_valid(in_valid),
      .i_cand (cand),
      .o_valid(out_valid),
      .o_meas (meas)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned dropped_seen = 0;
  int unsigned clamped_seen = 0;
  int unsigned scaled_seen = 0;
  int unsigned top_seen[2] = '{0, 0};
  int unsigned far_seen = 0;
  echo_meas_t expect_q[$];

  // model of the spec fragment
  function automatic longint floor_div(longint num, longint den);
    longint q;
    q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  function automatic echo_meas_t model(echo_cand_t c, int win, bit fp, bit zoom);
    echo_meas_t m;
    bit used[7];
    longint v[7];
    longint s0, dsum, msum, rsum, s1x2, q, t, bsum, centre, width, t_max;
    int shift;
    int inner[2];
    longint frac[2];

    m = '0;
    m.ctx = c.ctx;
    m.chan = c.chan;
    m.last = c.last;
    m.has_echo = c.has_echo;
    m.rank = c.rank;
    m.flags = c.flags;
    m.bsum = c.bsum;
    if (!c.has_echo) return m;

    bsum = c.bsum;
    s0   = 0;
    dsum = 0;
    msum = 0;
    rsum = 0;
    for (int i = 0; i < 7; i++) begin
      int d;
      longint rq;
      d = i - 3;
      used[i] = c.wvalid[i] && (d <= win) && (d >= -win);
      v[i] = 0;
      if (!used[i]) continue;
      v[i] = 4 * longint'(c.wc[i]) - bsum;
      s0 += v[i];
      dsum += d * longint'(c.wc[i]);
      msum += 64 * d + 31;
      if (fp) begin
        longint mean;
        if (c.wh[i] == 0) mean = 0;
        else if (longint'(c.wr[i]) >= 32 * longint'(c.wh[i])) mean = 2047;
        else mean = (64 * longint'(c.wr[i])) / longint'(c.wh[i]);
        rq = (mean * longint'(c.wc[i])) / 64;
      end else begin
        rq = 256 * longint'(c.wr[i]);
      end
      rsum += rq;
    end
    s1x2 = 256 * dsum + 8 * rsum - msum * bsum;

    if (s0 <= 0) begin
      m.dropped = 1'b1;
      return m;
    end

    // divisor cut to 22 bits together with the numerator
    shift = 0;
    while ((s0 >> shift) >= (longint'(1) << 22)) shift++;
    q = (((s1x2 < 0 ? -s1x2 : s1x2) * 8) >> shift) + ((s0 >> shift) / 2);
    q = q / (s0 >> shift);
    if (s1x2 < 0) q = -q;
    if (shift > 0) scaled_seen++;
    // times reach 2^21 - 1 in a zoom point
    t = 512 * longint'(c.pos) + q;
    t_max = zoom ? (1 << 21) - 1 : (1 << 20) - 1;
    if (t < 0) t = 0;
    if (t > t_max) begin
      t = t_max;
      top_seen[zoom]++;
    end
    if (t >= 1 << 20 && t < t_max) far_seen++;
    m.time16 = TIME_W'(t);
    m.sig = (s0 >> 10) > 65535 ? 16'hffff : SIG_W'(s0 >> 10);

    centre = v[3];
    width = 0;
    if (used[3] && centre > 0) begin
      for (int side = 0; side < 2; side++) begin
        int dir;
        bit found;
        dir = side == 0 ? 1 : -1;
        found = 0;
        inner[side] = win;
        frac[side] = 0;
        for (int k = 1; k <= win; k++) begin
          int b;
          if (found) continue;
          b = 3 + dir * k;
          if (!used[b]) begin
            found = 1;
            inner[side] = k - 1;
          end else if (2 * v[b] < centre) begin
            longint a, den, vin;
            found = 1;
            inner[side] = k - 1;
            vin = v[3+dir*(k-1)];
            a = 2 * vin - centre;
            den = 2 * (vin - v[b]);
            frac[side] = (512 * a) / den;
          end
        end
      end
      width = 512 * (inner[0] + inner[1]) + frac[0] + frac[1];
    end
    m.width = WIDTH_W'(width);
    return m;
  endfunction

  // stimulus
  function automatic echo_cand_t random_cand(int kind);
    echo_cand_t c;
    int peak;
    int spread;
    int bg;
    int top;

    c = '0;
    c.ctx = CTX_W'($urandom_range(0, CONTEXTS - 1));
    c.chan = CH_W'($urandom_range(0, 63));
    c.last = 1'($urandom_range(0, 1));
    c.has_echo = $urandom_range(0, 9) != 0;
    c.idx = CAND_IDX_W'($urandom_range(0, CANDIDATES - 1));
    c.rank = CAND_RANK_W'($urandom_range(0, CANDIDATES - 1));
    c.flags = ch_flags_t'($urandom_range(0, 15));
    // peak positions are time bins up to 2,047 in a zoom point, often near the end of the range
    top = ctx[c.ctx].cfg.zoom ? 2047 : 1023;
    c.pos =
        TBIN_W'($urandom_range(0, 7) == 0 ? $urandom_range(top - 7, top) : $urandom_range(0, top));
    case (kind)
      0: begin
        // pulse over a flat background
        bg = $urandom_range(0, 40);
        peak = $urandom_range(1, 1000);
        spread = $urandom_range(1, 3);
        c.bsum = BSUM_W'(bg * 1024 + $urandom_range(0, 1023));
        for (int i = 0; i < 7; i++) begin
          int h;
          int d;
          d = i - 3 + ($urandom_range(0, 2) - 1);
          h = bg + peak / (1 + d * d * (4 - spread)) + $urandom_range(0, 3);
          if (h > 1023) h = 1023;
          c.wh[i] = CNT_W'(h);
          c.wr[i] = RSUM_W'(h * $urandom_range(0, 31));
          c.wc[i] = CF_W'(h * 256 + $urandom_range(0, 255));
          c.wvalid[i] = $urandom_range(0, 15) != 0;
        end
        c.wvalid[3] = $urandom_range(0, 30) != 0;
      end
      1: begin
        // weak or absent signal, often dropped
        bg = $urandom_range(0, 200);
        c.bsum = BSUM_W'(bg * 1024 + $urandom_range(0, 4095));
        for (int i = 0; i < 7; i++) begin
          int h;
          h = bg + $urandom_range(0, 6) - 3;
          if (h < 0) h = 0;
          c.wh[i] = CNT_W'(h);
          c.wr[i] = RSUM_W'(h * $urandom_range(0, 31));
          c.wc[i] = CF_W'(h * 256 + $urandom_range(0, 255));
          c.wvalid[i] = 1'($urandom_range(0, 1));
        end
      end
      3: begin
        // a centroid far from the peak: little signal with large residual sums and no background
        c.bsum = '0;
        for (int i = 0; i < 7; i++) begin
          c.wh[i] = CNT_W'($urandom_range(1, 1023));
          c.wr[i] = RSUM_W'($urandom_range(0, 32767) >> $urandom_range(0, 14));
          c.wc[i] = CF_W'($urandom_range(1, 64));
          c.wvalid[i] = 1'b1;
        end
      end
      default: begin
        // any field value
        c.bsum = BSUM_W'($urandom());
        if ($urandom_range(0, 1)) c.bsum = BSUM_W'(c.bsum >> $urandom_range(0, 21));
        for (int i = 0; i < 7; i++) begin
          c.wh[i] = CNT_W'($urandom());
          c.wr[i] = RSUM_W'($urandom());
          c.wc[i] = CF_W'($urandom());
          c.wvalid[i] = 1'($urandom());
        end
      end
    endcase
    return c;
  endfunction

  task automatic set_config();
    for (int i = 0; i < CONTEXTS; i++) begin
      ctx[i].cfg.window = 2'($urandom_range(1, 3));
      ctx[i].cfg.mode   = acq_mode_e'($urandom_range(0, 1));
      ctx[i].cfg.zoom   = 1'($urandom_range(0, 1));
    end
  endtask

  // checker
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      echo_meas_t e;
      if (expect_q.size() == 0) begin
        $error("output without input");
        errors++;
      end else begin
        e = expect_q.pop_front();
        checks++;
        if (e.dropped) dropped_seen++;
        if (e.has_echo && !e.dropped && (e.time16 == 0 || e.time16 == '1 || e.time16 == (1 << 20) - 1)) begin
          clamped_seen++;
        end
        if (meas !== e) begin
          errors++;
          if (errors < 20) begin
            $error(
                "mismatch: got time %0d sig %0d width %0d dropped %0d has %0d, expected time %0d sig %0d width %0d dropped %0d has %0d",
                meas.time16, meas.sig, meas.width, meas.dropped, meas.has_echo, e.time16, e.sig,
                e.width, e.dropped, e.has_echo);
          end
        end
      end
    end
  end

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    ctx = '0;
    set_config();
    in_valid = 1'b0;
    cand = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < ITEMS; n++) begin
      echo_cand_t c;
      // configuration changes only while the pipeline is empty
      if (n % 2000 == 1999) begin
        in_valid <= 1'b0;
        wait (expect_q.size() == 0);
        @(posedge clk);
        set_config();
        @(posedge clk);
      end
      c = random_cand($urandom_range(0, 3));
      if ($urandom_range(0, 3) == 0) begin
        in_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      in_valid <= 1'b1;
      cand <= c;
      expect_q.push_back(model(
                         c,
                         int'(ctx[c.ctx].cfg.window),
                         ctx[c.ctx].cfg.mode == MODE_FIRST_PHOTON,
                         ctx[c.ctx].cfg.zoom
                         ));
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (100) @(posedge clk);
    if (expect_q.size() != 0) begin
      $error("%0d items never came out", expect_q.size());
      errors++;
    end
    if (top_seen[0] == 0 || top_seen[1] == 0 || far_seen == 0) begin
      $error(
          "time clamps not reached: %0d and %0d at the top without and with zoom, %0d beyond 2^20",
          top_seen[0], top_seen[1], far_seen);
      errors++;
    end
    $display("tb_interp: %0d checks, %0d errors, %0d dropped, %0d clamped, %0d scaled", checks,
             errors, dropped_seen, clamped_seen, scaled_seen);
    $display(
        "tb_interp: %0d and %0d clamped at the top without and with zoom, %0d zoom times beyond 2^20",
        top_seen[0], top_seen[1], far_seen);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
