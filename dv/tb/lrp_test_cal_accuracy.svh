    // calibration accuracy over temperature

    // The plant's SPAD has a 4 ns dead time, so a surface gives at most about one count per shot and a signal of
    // 200 needs SHOTS of 256. Shots follow each other without the 400 kHz spacing, and every lane is busy whenever
    // events wait, to keep the run short.
    localparam int CAL_ACCURACY_SHOTS = 256;
    localparam int CAL_ACCURACY_FACTORY_POINTS = 16;
    localparam int CAL_ACCURACY_TEMPS = 50;
    localparam int CAL_ACCURACY_SURFACES = 4;
    localparam int CAL_ACCURACY_T_SHIFT = 8;
    localparam int CAL_ACCURACY_TOP_CODE = 15 << CAL_ACCURACY_T_SHIFT;
    localparam int CAL_ACCURACY_TARGET_T = 1600;
    localparam real CAL_ACCURACY_TARGET_NS = 100.0;
    localparam real CAL_ACCURACY_NEAR_M = 10.0;
    localparam real CAL_ACCURACY_FAR_M = 290.0;
    localparam real CAL_ACCURACY_GAP_M = 20.0;
    localparam real CAL_ACCURACY_DRIFT_NS = 1.5;
    localparam real CAL_ACCURACY_REF_DRIFT_NS = 0.2;
    localparam real CAL_ACCURACY_LIMIT_PS = 30.0;
    localparam int CAL_ACCURACY_MIN_SIGNAL = 200;

    // photons per shot of each channel's surfaces, the same in factory and ranging points
    real cal_accuracy_photons[64];

    function real cal_accuracy_temp_c(int code);
      return real'(code) / 4095.0 * 165.0 - 40.0;
    endfunction

    function void cal_accuracy_set_temp(int code);
      temp.code = code;
      plant.temp_c = cal_accuracy_temp_c(code);
    endfunction

    // peak-to-peak of a x + b x^2 over [x0, x1]
    function real cal_accuracy_span(real a, real b, real x0, real x1);
      real lo = a * x0 + b * x0 * x0;
      real hi = lo;
      real v = a * x1 + b * x1 * x1;
      if (v < lo) lo = v;
      if (v > hi) hi = v;
      if (b != 0.0) begin
        real xv = -a / (2.0 * b);
        if (xv > x0 && xv < x1) begin
          v = a * xv + b * xv * xv;
          if (v < lo) lo = v;
          if (v > hi) hi = v;
        end
      end
      return hi - lo;
    endfunction

    // Every receive channel drifts by exactly DRIFT_NS peak to peak over the table's range, with its own mix of
    // slope and curvature. The reference channels drift only with the reference path, REF_DRIFT_NS over the range.
    function void cal_accuracy_plant();
      real x0 = (cal_accuracy_temp_c(0) - 25.0) / 100.0;
      real x1 = (cal_accuracy_temp_c(CAL_ACCURACY_TOP_CODE) - 25.0) / 100.0;
      for (int ch = 0; ch < 64; ch++) begin
        real a = 2.0 * (rng.uniform() - 0.5);
        real b = 0.3 + 0.7 * rng.uniform();
        real s;
        if (rng.range(1, 0) == 0) b = -b;
        s = CAL_ACCURACY_DRIFT_NS / cal_accuracy_span(a, b, x0, x1);
        plant.off1_ns[ch] = a * s;
        plant.off2_ns[ch] = b * s;
        cal_accuracy_photons[ch] = 2.5 + 1.5 * rng.uniform();
      end
      for (int ch = 64; ch < 66; ch++) begin
        plant.off1_ns[ch] = 0.0;
        plant.off2_ns[ch] = 0.0;
      end
      plant.ref_drift_ns = CAL_ACCURACY_REF_DRIFT_NS / (x1 - x0);
    endfunction

    // n surfaces per channel at round-trip times in ns
    function void cal_accuracy_scene(real surf_ns[64][CAL_ACCURACY_SURFACES], int n);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.n_surf[ch] = n;
        for (int s = 0; s < n; s++) begin
          plant.surf_ns[ch][s] = surf_ns[ch][s];
          plant.surf_photons[ch][s] = cal_accuracy_photons[ch];
        end
        plant.ambient_per_ns[ch] = 0.0005;
      end
    endfunction

    // surfaces uniform from NEAR_M to FAR_M and at least GAP_M apart
    function void cal_accuracy_random_scene(ref real surf_ns[64][CAL_ACCURACY_SURFACES]);
      real span = CAL_ACCURACY_FAR_M - CAL_ACCURACY_NEAR_M - (CAL_ACCURACY_SURFACES - 1) * CAL_ACCURACY_GAP_M;
      for (int ch = 0; ch < 64; ch++) begin
        real r[CAL_ACCURACY_SURFACES];
        foreach (r[s]) r[s] = span * rng.uniform();
        for (int s = 1; s < CAL_ACCURACY_SURFACES; s++)
        for (int i = s; i > 0 && r[i] < r[i-1]; i--) begin
          real x = r[i];
          r[i] = r[i-1];
          r[i-1] = x;
        end
        foreach (r[s])
        surf_ns[ch][s] = 2.0 * (CAL_ACCURACY_NEAR_M + r[s] + s * CAL_ACCURACY_GAP_M) / 0.299792458;
      end
      cal_accuracy_scene(surf_ns, CAL_ACCURACY_SURFACES);
    endfunction

    // factory run at every breakpoint with the target on every channel, from a table of known gains
    task cal_accuracy_factory(string name, bit [31:0] cal_ctrl);
      lrp_table t;
      real surf[64][CAL_ACCURACY_SURFACES];
      bit [31:0] d;
      foreach (surf[ch, s]) surf[ch][s] = CAL_ACCURACY_TARGET_NS;
      cal_accuracy_scene(surf, 1);
      cal_accuracy_set_temp(0);
      bring_up(frame(CAL_ACCURACY_SHOTS, 4), gate_reg(24, 1023));
      stream.shot_period = 0;
      stream.idle_pct = 0;
      write(REG_TEMP_CFG, CAL_ACCURACY_T_SHIFT << 16);

      // The image carries the plant's known gains, which factory mode keeps, and zero offsets, so every offset in
      // use later was written by a factory run. Walk is zero because the photon level of each channel is the same
      // in factory and ranging points.
      t = fw.make_table(plant, 0, CAL_ACCURACY_T_SHIFT, 0);
      for (int ch = 0; ch < 66; ch++)
      for (int k = 0; k < 16; k++) t.set_row(ch, k, 0, t.gain_dev(ch, k));
      for (int j = 0; j < 32; j++) t.set_walk(j, 0);
      load_table(t);

      write(REG_CAL_CTRL, cal_ctrl);
      write(REG_CAL_TARGET, CAL_ACCURACY_TARGET_T);
      write(REG_CAL_SHOTS, CAL_ACCURACY_FACTORY_POINTS * CAL_ACCURACY_SHOTS);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));

      // factory run at every breakpoint, the target at 100 ns on every channel
      for (int k = 0; k < 16; k++) begin
        longint t0;
        cal_accuracy_set_temp(k << CAL_ACCURACY_T_SHIFT);
        post_points(CAL_ACCURACY_FACTORY_POINTS);
        write(REG_CAL_CTRL, cal_ctrl | 1);
        cycles(20);
        run_points(CAL_ACCURACY_FACTORY_POINTS, CAL_ACCURACY_SHOTS, 0);
        t0 = vif.cycle;
        while ((model.fact_pending || model.fact_busy) && vif.cycle - t0 < 200000) cycles(32);
        check(!model.fact_pending && !model.fact_busy, $sformatf("%s: factory run %0d never ended", name, k));
        check(model.int_must[IRQ_CAL_DONE] && !model.int_must[IRQ_CAL_ERR],
              $sformatf("%s: factory run %0d raised no CAL_DONE or raised CAL_ERR", name, k));
        check(model.fact_k == k && model.fact_fail == 0, $sformatf(
              "%s: factory run %0d wrote breakpoint %0d, failed channels %017h", name, k, model.fact_k,
              model.fact_fail));
        quiesce();
        factory_results($sformatf("after the factory run at breakpoint %0d", k));
        apb.read(REG_CAL_STATUS, d);
        check(d[0] == 0 && d[2] == 0, $sformatf("%s: CAL_STATUS %08h after run %0d", name, d, k));
        write(REG_INT_STATUS, 1 << IRQ_CAL_DONE);
        cycles(4);
      end
      write(REG_CAL_CTRL, cal_ctrl);
      check_counters(0);
      for (int ch = 0; ch < 66; ch++)
      for (int k = 0; k < 16; k++)
      check(model.active.offset(ch, k) != 0, $sformatf(
            "%s: channel %0d breakpoint %0d offset still 0 after the factory runs", name, ch, k));
    endtask

    task t_cal_accuracy();
      real surf[64][CAL_ACCURACY_SURFACES];
      int codes[CAL_ACCURACY_TEMPS];
      real truth[CAL_ACCURACY_TEMPS][64][CAL_ACCURACY_SURFACES];
      bit [31:0] cal_ctrl;
      int base;
      longint m0;
      // per channel, and per channel and point
      real sum[64];
      int count[64];
      real mean[64];
      real cell_sum[CAL_ACCURACY_TEMPS][64];
      real cell_sq[CAL_ACCURACY_TEMPS][64];
      int cell_n[CAL_ACCURACY_TEMPS][64];
      int far_echoes = 0;
      int weak_echoes = 0;
      int run_points_seen = 0;
      int worst = 0;
      int spread[14];
      real all_sum = 0.0;
      real all_sq = 0.0;
      int all_n = 0;
      int min_count = 1 << 30;
      int max_count = 0;
      real scatter_sq = 0.0;
      int scatter_dof = 0;
      real inv_n = 0.0;
      real dev_sq = 0.0;
      real common_sq = 0.0;
      int cells = 0;
      real common_lo = 1.0e9;
      real common_hi = -1.0e9;
      int common_lo_code = 0;
      int common_hi_code = 0;
      max_cycles = 20000000;
      reset();
      cal_accuracy_plant();
      // each point uses its own reference time: TRACK with TRACK_SHIFT = 0
      cal_ctrl = 32'h0000_0302;
      cal_accuracy_factory("cal_accuracy", cal_ctrl);

      // one ranging point at each random code inside the table
      foreach (codes[j]) codes[j] = rng.range(CAL_ACCURACY_TOP_CODE, 0);
      post_points(CAL_ACCURACY_TEMPS);
      base = model.next_num;
      cal_accuracy_set_temp(codes[0]);
      cycles(20);
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int j = 0; j < CAL_ACCURACY_TEMPS; j++) begin
        plant.temp_c = cal_accuracy_temp_c(codes[j]);
        cal_accuracy_random_scene(surf);
        truth[j] = surf;
        plant_shots(CAL_ACCURACY_SHOTS);
      end
      // a point latches the code at its start, so the next code is set in the middle of the point before
      for (int j = 1; j < CAL_ACCURACY_TEMPS; j++) begin
        wait_markers(m0 + 1 + (j - 1) * CAL_ACCURACY_SHOTS + CAL_ACCURACY_SHOTS / 2);
        temp.code = codes[j];
      end
      wait_markers(m0 + 1 + (CAL_ACCURACY_TEMPS - 1) * CAL_ACCURACY_SHOTS + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      check(sb.points_checked == 16 * CAL_ACCURACY_FACTORY_POINTS + CAL_ACCURACY_TEMPS, $sformatf(
            "%0d points delivered, expected %0d", sb.points_checked,
            16 * CAL_ACCURACY_FACTORY_POINTS + CAL_ACCURACY_TEMPS));

      // bias of every echo with SIGNAL >= 200 against the round-trip time of the nearest surface
      foreach (sum[ch]) begin
        sum[ch] = 0.0;
        count[ch] = 0;
      end
      foreach (cell_n[j, ch]) begin
        cell_sum[j][ch] = 0.0;
        cell_sq[j][ch] = 0.0;
        cell_n[j][ch] = 0;
      end
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int j = p.num - base;
        if (j < 0 || j >= CAL_ACCURACY_TEMPS) continue;
        run_points_seen++;
        check(p.state == PT_DONE && !p.factory, $sformatf("cal_accuracy: point %0d not delivered", p.num));
        check(p.temp == codes[j] && !p.temp_clamped && !p.ref_lost, $sformatf(
              "cal_accuracy: point %0d has code %0d (clamped %0d, reference lost %0d), the plant ran at %0d",
              p.num, p.temp, p.temp_clamped, p.ref_lost, codes[j]));
        if (p.state != PT_DONE) continue;
        for (int ch = 0; ch < 64; ch++) begin
          int n = mem.read8(p.buf_addr + 64 * ch + 7);
          for (int e = 0; e < n && e < 4; e++) begin
            int sig = rec_u16(p, ch, 24 + 12 * e);
            int range16 = rec_i32(p, ch, 16 + 12 * e);
            real ps = real'(range16) * 62.5 / 16.0;
            real bias = ps - 1000.0 * truth[j][ch][0];
            if (sig < CAL_ACCURACY_MIN_SIGNAL) begin
              weak_echoes++;
              continue;
            end
            for (int s = 1; s < CAL_ACCURACY_SURFACES; s++) begin
              real b = ps - 1000.0 * truth[j][ch][s];
              if (b * b < bias * bias) bias = b;
            end
            if (bias > 2000.0 || bias < -2000.0) far_echoes++;
            sum[ch] += bias;
            count[ch]++;
            cell_sum[j][ch] += bias;
            cell_sq[j][ch] += bias * bias;
            cell_n[j][ch]++;
            all_sum += bias;
            all_sq += bias * bias;
            all_n++;
          end
        end
      end
      check(run_points_seen == CAL_ACCURACY_TEMPS, $sformatf("cal_accuracy: %0d ranging points in the model",
                                                            run_points_seen));
      check(far_echoes == 0, $sformatf("cal_accuracy: %0d echoes of SIGNAL >= %0d lie over 2 ns from every surface",
                                       far_echoes, CAL_ACCURACY_MIN_SIGNAL));

      // per channel means and their distribution in 5 ps bins from -30 to 30 ps
      foreach (spread[i]) spread[i] = 0;
      for (int ch = 0; ch < 64; ch++) begin
        int b;
        mean[ch] = (count[ch] > 0) ? sum[ch] / count[ch] : 0.0;
        if (count[ch] < min_count) min_count = count[ch];
        if (count[ch] > max_count) max_count = count[ch];
        if (mean[ch] * mean[ch] > mean[worst] * mean[worst]) worst = ch;
        b = (mean[ch] < -30.0) ? 0 : (mean[ch] >= 30.0) ? 13 : 1 + int'($floor((mean[ch] + 30.0) / 5.0));
        spread[b]++;
        if ($test$plusargs("dbg_cal"))
          $display("cal_accuracy: channel %2d mean bias %7.2f ps over %0d echoes, drift %6.3f x plus %6.3f x^2 ns",
                   ch, mean[ch], count[ch], plant.off1_ns[ch], plant.off2_ns[ch]);
      end

      // Scatter of the point means about each channel's mean, with the common part of each point taken out,
      // against what the echo scatter within a point explains: the rest is channel error that moves with
      // temperature.
      for (int j = 0; j < CAL_ACCURACY_TEMPS; j++) begin
        real common = 0.0;
        int used = 0;
        for (int ch = 0; ch < 64; ch++) begin
          if (cell_n[j][ch] == 0) continue;
          common += cell_sum[j][ch] / cell_n[j][ch] - mean[ch];
          used++;
        end
        common = (used > 0) ? common / used : 0.0;
        common_sq += common * common;
        if (common < common_lo) begin
          common_lo = common;
          common_lo_code = codes[j];
        end
        if (common > common_hi) begin
          common_hi = common;
          common_hi_code = codes[j];
        end
        for (int ch = 0; ch < 64; ch++) begin
          real m;
          if (cell_n[j][ch] == 0) continue;
          m = cell_sum[j][ch] / cell_n[j][ch];
          dev_sq += (m - mean[ch] - common) * (m - mean[ch] - common);
          inv_n += 1.0 / cell_n[j][ch];
          cells++;
          scatter_sq += cell_sq[j][ch] - cell_sum[j][ch] * m;
          scatter_dof += cell_n[j][ch] - 1;
        end
        if ($test$plusargs("dbg_cal"))
          $display("cal_accuracy: code %4d common bias %7.2f ps over %0d channels", codes[j], common, used);
      end
      begin
        real scatter = (scatter_dof > 0) ? scatter_sq / scatter_dof : 0.0;
        real noise = (cells > 0) ? scatter * inv_n / cells : 0.0;
        real dev = (cells > 0) ? dev_sq / cells : 0.0;
        real excess = (dev > noise) ? $sqrt(dev - noise) : 0.0;
        $display("cal_accuracy: SHOTS %0d, factory CAL_SHOTS %0d at each of 16 breakpoints, %0d ranging points at random codes 0 to %0d, %0d surfaces per channel",
                 CAL_ACCURACY_SHOTS, CAL_ACCURACY_FACTORY_POINTS * CAL_ACCURACY_SHOTS, CAL_ACCURACY_TEMPS,
                 CAL_ACCURACY_TOP_CODE, CAL_ACCURACY_SURFACES);
        $display("cal_accuracy: offset drift %0.2f ns and reference drift %0.0f ps peak to peak over the table's range",
                 CAL_ACCURACY_DRIFT_NS, 1000.0 * CAL_ACCURACY_REF_DRIFT_NS);
        $display("cal_accuracy: %0d echoes with SIGNAL >= %0d (%0d to %0d per channel), %0d weaker echoes left out",
                 all_n, CAL_ACCURACY_MIN_SIGNAL, min_count, max_count, weak_echoes);
        $display("cal_accuracy: all echoes mean %0.2f ps, rms %0.2f ps; echo scatter within a point %0.2f ps rms",
                 all_sum / ((all_n > 0) ? all_n : 1), $sqrt(all_sq / ((all_n > 0) ? all_n : 1)), $sqrt(scatter));
        $display("cal_accuracy: common bias of a point %0.2f ps rms, from %0.2f ps (code %0d) to %0.2f ps (code %0d)",
                 $sqrt(common_sq / CAL_ACCURACY_TEMPS), common_lo, common_lo_code, common_hi, common_hi_code);
        $display("cal_accuracy: point means about the channel mean %0.2f ps rms, %0.2f ps from echo scatter, %0.2f ps left over",
                 $sqrt(dev), $sqrt(noise), excess);
      end
      $display("cal_accuracy: worst channel %0d, mean bias %0.2f ps over %0d echoes, limit +-%0.0f ps", worst,
               mean[worst], count[worst], CAL_ACCURACY_LIMIT_PS);
      $display("cal_accuracy: channel mean bias distribution (ps): <-30 %0d | -30 %0d | -25 %0d | -20 %0d | -15 %0d | -10 %0d | -5 %0d | 0 %0d | 5 %0d | 10 %0d | 15 %0d | 20 %0d | 25 %0d | >=30 %0d",
               spread[0], spread[1], spread[2], spread[3], spread[4], spread[5], spread[6], spread[7], spread[8],
               spread[9], spread[10], spread[11], spread[12], spread[13]);
      for (int ch = 0; ch < 64; ch++) begin
        check(count[ch] >= CAL_ACCURACY_TEMPS * CAL_ACCURACY_SURFACES / 2, $sformatf(
              "cal_accuracy: channel %0d has only %0d echoes with SIGNAL >= %0d", ch, count[ch],
              CAL_ACCURACY_MIN_SIGNAL));
        check(mean[ch] <= CAL_ACCURACY_LIMIT_PS && mean[ch] >= -CAL_ACCURACY_LIMIT_PS, $sformatf(
              "cal_accuracy: channel %0d mean bias %0.2f ps over %0d echoes, outside +-%0.0f ps", ch, mean[ch],
              count[ch], CAL_ACCURACY_LIMIT_PS));
      end
    endtask
