    // calibration over a temperature sweep with drift tracking

    localparam int CAL_SWEEP_TEMPS = 50;
    localparam int CAL_SWEEP_POINTS_PER_TEMP = 3;
    localparam int CAL_SWEEP_SURFACES = 2;
    localparam int CAL_SWEEP_POINTS = CAL_SWEEP_TEMPS * CAL_SWEEP_POINTS_PER_TEMP;
    localparam int CAL_SWEEP_SHOTS = CAL_ACCURACY_SHOTS;
    localparam int CAL_SWEEP_RAMP_SHOTS = CAL_SWEEP_POINTS_PER_TEMP * CAL_SWEEP_SHOTS;
    localparam int CAL_SWEEP_FIRST_POSTS = 40;
    localparam real CAL_SWEEP_OFFSET_PP_NS = 1.5;
    localparam real CAL_SWEEP_GAIN_PP = 300.0e-6;
    localparam real CAL_SWEEP_REF_PP_NS = 0.2;
    localparam real CAL_SWEEP_LIMIT_PS = 30.0;
    localparam int CAL_SWEEP_MIN_SIGNAL = 200;
    // CAL_CTRL: WALK_SHIFT 3 and TRACK_SHIFT 4 as after reset, TRACK off for the factory runs and on for ranging
    localparam bit [31:0] CAL_SWEEP_FACTORY_CTRL = 32'h0000_0340;
    localparam bit [31:0] CAL_SWEEP_RUN_CTRL = 32'h0000_0342;

    // temperature codes of the sweep in the order drawn, so the die steps up and down at random
    function void cal_sweep_path(ref real path[CAL_SWEEP_TEMPS]);
      foreach (path[i]) path[i] = real'(CAL_ACCURACY_TOP_CODE) * rng.uniform();
    endfunction

    function real cal_sweep_temp_c(real code);
      return code / 4095.0 * 165.0 - 40.0;
    endfunction

    // static scene: two surfaces per channel, uniform from NEAR_M to FAR_M and at least GAP_M apart
    function void cal_sweep_scene(ref real surf_ns[64][CAL_ACCURACY_SURFACES]);
      real span = CAL_ACCURACY_FAR_M - CAL_ACCURACY_NEAR_M - CAL_ACCURACY_GAP_M;
      for (int ch = 0; ch < 64; ch++) begin
        real a = span * rng.uniform();
        real b = span * rng.uniform();
        surf_ns[ch][0] = 2.0 * (CAL_ACCURACY_NEAR_M + ((a < b) ? a : b)) / 0.299792458;
        surf_ns[ch][1] = 2.0 * (CAL_ACCURACY_NEAR_M + CAL_ACCURACY_GAP_M + ((a < b) ? b : a)) / 0.299792458;
      end
      cal_accuracy_scene(surf_ns, CAL_SWEEP_SURFACES);
    endfunction

    // die temperature code at a shot of the sweep, a raised-cosine ramp from one temperature to the next
    function real cal_sweep_code(real path[CAL_SWEEP_TEMPS], int shot);
      int j = shot / CAL_SWEEP_RAMP_SHOTS;
      real from = (j == 0) ? path[0] : path[j-1];
      real s = real'(shot % CAL_SWEEP_RAMP_SHOTS + 1) / CAL_SWEEP_RAMP_SHOTS;
      return from + (path[j] - from) * (1.0 - $cos(PI * s)) / 2.0;
    endfunction

    task t_cal_temp_sweep();
      real surf[64][CAL_ACCURACY_SURFACES];
      real path[CAL_SWEEP_TEMPS];
      int shot_code[CAL_SWEEP_POINTS * CAL_SWEEP_SHOTS];
      real x0 = (cal_accuracy_temp_c(0) - 25.0) / 100.0;
      real x1 = (cal_accuracy_temp_c(CAL_ACCURACY_TOP_CODE) - 25.0) / 100.0;
      int base;
      longint m0;
      longint last_marker;
      int fed = 0;
      real sum[64];
      int count[64];
      real mean[64];
      real point_sum[CAL_SWEEP_POINTS];
      int point_n[CAL_SWEEP_POINTS];
      int far_echoes = 0;
      int weak_echoes = 0;
      int run_points_seen = 0;
      int drift_points = 0;
      int worst_filter = 0;
      int worst = 0;
      int spread[14];
      real all_sum = 0.0;
      real all_sq = 0.0;
      int all_n = 0;
      int min_count = 1 << 30;
      int max_count = 0;
      real common_sq = 0.0;
      max_cycles = 30000000;
      reset();

      // plant: smooth offset, gain and reference drift, and the photon level of every channel
      plant.smooth_drift(x0, x1, CAL_SWEEP_OFFSET_PP_NS, CAL_SWEEP_GAIN_PP, CAL_SWEEP_REF_PP_NS);
      for (int ch = 0; ch < 64; ch++) cal_accuracy_photons[ch] = 2.5 + 1.5 * rng.uniform();
      cal_accuracy_factory("cal_temp_sweep", CAL_SWEEP_FACTORY_CTRL);

      // static scene, and the die at the start of the sweep
      cal_sweep_scene(surf);
      cal_sweep_path(path);
      foreach (shot_code[i]) shot_code[i] = int'(cal_sweep_code(path, i) + 0.5);
      write(REG_CAL_CTRL, CAL_SWEEP_RUN_CTRL);
      plant.temp_c = cal_sweep_temp_c(path[0]);
      temp.code = shot_code[0];
      post_points(CAL_SWEEP_FIRST_POSTS);
      // every lane busy whenever events wait, to keep the run short
      stream.idle_pct = 0;
      base = model.next_num;
      cycles(20);
      m0 = stream.sent_markers;
      last_marker = m0 + 1 + (CAL_SWEEP_POINTS - 1) * CAL_SWEEP_SHOTS + 1;
      arm();
      sync_shot();

      // Shots are made a point ahead of the stream at the die temperature of each shot, and the sensor code
      // follows the die shot by shot, so every point latches the code of its first shot.
      while (stream.sent_markers < last_marker) begin
        longint k = stream.sent_markers - m0 - 1;
        if (k >= 0 && k < CAL_SWEEP_POINTS * CAL_SWEEP_SHOTS) temp.code = shot_code[k];
        if (fed < CAL_SWEEP_POINTS && stream.shots.size() < CAL_SWEEP_SHOTS) begin
          if (fed >= CAL_SWEEP_FIRST_POSTS) post_points(1);
          for (int i = fed * CAL_SWEEP_SHOTS; i < (fed + 1) * CAL_SWEEP_SHOTS; i++) begin
            plant.temp_c = cal_sweep_temp_c(cal_sweep_code(path, i));
            plant_shots(1);
          end
          fed++;
        end
        cycles(1);
      end
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      check(sb.points_checked == 16 * CAL_ACCURACY_FACTORY_POINTS + CAL_SWEEP_POINTS, $sformatf(
            "%0d points delivered, expected %0d", sb.points_checked,
            16 * CAL_ACCURACY_FACTORY_POINTS + CAL_SWEEP_POINTS));

      // bias of every echo with SIGNAL >= 200 against the round-trip time of the nearest surface
      foreach (sum[ch]) begin
        sum[ch] = 0.0;
        count[ch] = 0;
      end
      foreach (point_n[j]) begin
        point_sum[j] = 0.0;
        point_n[j] = 0;
      end
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int j = p.num - base;
        int first = j * CAL_SWEEP_SHOTS;
        int filter;
        if (j < 0 || j >= CAL_SWEEP_POINTS) continue;
        run_points_seen++;
        check(p.state == PT_DONE && !p.factory, $sformatf("cal_temp_sweep: point %0d not delivered", p.num));
        check(p.cfg.track && p.cfg.track_shift == 4 && p.cfg.track_margin == 16'h0100, $sformatf(
              "cal_temp_sweep: point %0d has TRACK %0d, TRACK_SHIFT %0d, TRACK_MARGIN %0d", p.num, p.cfg.track,
              p.cfg.track_shift, p.cfg.track_margin));
        check((p.temp == shot_code[first] || (first > 0 && p.temp == shot_code[first-1])) && !p.temp_clamped &&
              !p.ref_lost, $sformatf(
              "cal_temp_sweep: point %0d has code %0d (clamped %0d, reference lost %0d), its first shot ran at %0d",
              p.num, p.temp, p.temp_clamped, p.ref_lost, shot_code[first]));
        filter = p.t_use - p.t_nom;
        if (filter < 0) filter = -filter;
        if (filter > worst_filter) worst_filter = filter;
        if (p.drift) drift_points++;
        if (p.state != PT_DONE) continue;
        for (int ch = 0; ch < 64; ch++) begin
          int n = mem.read8(p.buf_addr + 64 * ch + 7);
          for (int e = 0; e < n && e < 4; e++) begin
            int sig = rec_u16(p, ch, 24 + 12 * e);
            real ps = real'(rec_i32(p, ch, 16 + 12 * e)) * 62.5 / 16.0;
            real bias = ps - 1000.0 * surf[ch][0];
            if (sig < CAL_SWEEP_MIN_SIGNAL) begin
              weak_echoes++;
              continue;
            end
            for (int s = 1; s < CAL_SWEEP_SURFACES; s++) begin
              real b = ps - 1000.0 * surf[ch][s];
              if (b * b < bias * bias) bias = b;
            end
            if (bias > 2000.0 || bias < -2000.0) far_echoes++;
            sum[ch] += bias;
            count[ch]++;
            point_sum[j] += bias;
            point_n[j]++;
            all_sum += bias;
            all_sq += bias * bias;
            all_n++;
          end
        end
      end
      check(run_points_seen == CAL_SWEEP_POINTS, $sformatf("cal_temp_sweep: %0d ranging points in the model",
                                                          run_points_seen));
      check(far_echoes == 0, $sformatf(
            "cal_temp_sweep: %0d echoes of SIGNAL >= %0d lie over 2 ns from every surface", far_echoes,
            CAL_SWEEP_MIN_SIGNAL));
      // the table follows the temperature, so the filtered deviation stays far inside the margin
      check(drift_points == 0, $sformatf("cal_temp_sweep: %0d points with DRIFT, largest filtered deviation %0d",
                                         drift_points, worst_filter));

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
          $display("cal_temp_sweep: channel %2d mean bias %7.2f ps over %0d echoes", ch, mean[ch], count[ch]);
      end
      foreach (point_n[j]) begin
        real common = (point_n[j] > 0) ? point_sum[j] / point_n[j] - all_sum / ((all_n > 0) ? all_n : 1) : 0.0;
        common_sq += common * common;
        if ($test$plusargs("dbg_cal"))
          $display("cal_temp_sweep: point %3d code %4d common bias %7.2f ps", j, shot_code[j*CAL_SWEEP_SHOTS],
                   common);
      end

      $display("cal_temp_sweep: SHOTS %0d, factory CAL_SHOTS %0d at each of 16 breakpoints, %0d temperatures with %0d points each, %0d surfaces per channel",
               CAL_SWEEP_SHOTS, CAL_ACCURACY_FACTORY_POINTS * CAL_SWEEP_SHOTS, CAL_SWEEP_TEMPS,
               CAL_SWEEP_POINTS_PER_TEMP, CAL_SWEEP_SURFACES);
      $display("cal_temp_sweep: offset drift %0.2f ns, gain drift %0.0f ppm and reference drift %0.0f ps peak to peak over codes 0 to %0d",
               CAL_SWEEP_OFFSET_PP_NS, 1.0e6 * CAL_SWEEP_GAIN_PP, 1000.0 * CAL_SWEEP_REF_PP_NS,
               CAL_ACCURACY_TOP_CODE);
      $display("cal_temp_sweep: TRACK_SHIFT 4, TRACK_MARGIN 256; largest filtered deviation %0d (1/16 LSB), %0d points with DRIFT",
               worst_filter, drift_points);
      $display("cal_temp_sweep: %0d echoes with SIGNAL >= %0d (%0d to %0d per channel), %0d weaker echoes left out",
               all_n, CAL_SWEEP_MIN_SIGNAL, min_count, max_count, weak_echoes);
      $display("cal_temp_sweep: all echoes mean %0.2f ps, rms %0.2f ps; common bias of a point %0.2f ps rms",
               all_sum / ((all_n > 0) ? all_n : 1), $sqrt(all_sq / ((all_n > 0) ? all_n : 1)),
               $sqrt(common_sq / CAL_SWEEP_POINTS));
      $display("cal_temp_sweep: worst channel %0d, mean bias %0.2f ps over %0d echoes, limit +-%0.0f ps", worst,
               mean[worst], count[worst], CAL_SWEEP_LIMIT_PS);
      $display("cal_temp_sweep: channel mean bias distribution (ps): <-30 %0d | -30 %0d | -25 %0d | -20 %0d | -15 %0d | -10 %0d | -5 %0d | 0 %0d | 5 %0d | 10 %0d | 15 %0d | 20 %0d | 25 %0d | >=30 %0d",
               spread[0], spread[1], spread[2], spread[3], spread[4], spread[5], spread[6], spread[7], spread[8],
               spread[9], spread[10], spread[11], spread[12], spread[13]);
      for (int ch = 0; ch < 64; ch++) begin
        check(count[ch] >= CAL_SWEEP_POINTS * CAL_SWEEP_SURFACES / 2, $sformatf(
              "cal_temp_sweep: channel %0d has only %0d echoes with SIGNAL >= %0d", ch, count[ch],
              CAL_SWEEP_MIN_SIGNAL));
        check(mean[ch] <= CAL_SWEEP_LIMIT_PS && mean[ch] >= -CAL_SWEEP_LIMIT_PS, $sformatf(
              "cal_temp_sweep: channel %0d mean bias %0.2f ps over %0d echoes, outside +-%0.0f ps", ch, mean[ch],
              count[ch], CAL_SWEEP_LIMIT_PS));
      end
    endtask
