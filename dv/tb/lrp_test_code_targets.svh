    // factory run under the coincidence filter

    // channels with a strong lone return, the last of them without the common surface
    int factory_lone[] = '{10, 30, 40};

    task t_coinc_factory();
      bit [31:0] d;
      int moved = 0;
      max_cycles = 2500000;
      reset();
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = 100.0;
        plant.surf_photons[ch][0] = 1.2;
        plant.n_surf[ch] = 1;
      end
      // No ambient light is sent, because its counts would form candidates that can support a lone return.
      // A lone return 30 ns before the common surface has no support from either neighbour, so the filter
      // removes it, while the factory sums must still take it as the strongest echo of its channel. It comes
      // first because the dead time caps the counts of a channel at one per shot. The common surface is kept
      // at about 22 counts a point against the 32 of the lone return, because at 6 photons both reach 32 and
      // the larger SIGNAL is a draw.
      foreach (factory_lone[i]) begin
        int ch = factory_lone[i];
        int s = (ch == 40) ? 0 : 1;
        plant.surf_ns[ch][s] = 70.0;
        plant.surf_photons[ch][s] = 16.0;
        plant.n_surf[ch] = s + 1;
      end

      coinc_bring_up(32, 4);
      coinc_write(coinc_value(1, 1, 1, 1, 0, 0, 64));
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 6 * 32);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(8);
      arm();
      sync_shot();
      plant_shots(6 * 32);
      wait_markers(1 + 5 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters();
      check(sb.points_checked == 6, $sformatf("%0d points delivered, expected 6", sb.points_checked));
      check(model.int_must[IRQ_CAL_DONE], "the factory run never ended");
      check(model.fact_n == 6, $sformatf("model: %0d points with a reference, expected 6", model.fact_n));
      coinc_rules_all();
      factory_results("after a run with the filter on");

      // the model must show the lone returns removed from the records but taken by the run
      check(model.coinc_drops >= 6 * factory_lone.size(), $sformatf(
            "model: %0d candidates removed, expected at least %0d", model.coinc_drops, 6 * factory_lone.size()));
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        check(p.factory && p.cfg.coinc_en && p.cfg.coinc_drop, $sformatf(
              "model: point %0d is not a factory point with the filter on", i));
        foreach (factory_lone[j]) begin
          int ch = factory_lone[j];
          foreach (p.reported[ch][k])
          check(coinc_ns(p.reported[ch][k]) > 85.0, $sformatf(
                "model: point %0d channel %0d reports the lone return at %0.2f ns", i, ch,
                coinc_ns(p.reported[ch][k])));
        end
      end
      foreach (factory_lone[j]) begin
        int ch = factory_lone[j];
        int left = ch - 1;
        check(!model.fact_fail[ch], $sformatf("model: channel %0d failed the run", ch));
        // 30 ns is 7,680 in 1/16 LSB, and the neighbour differs by its own offset of at most 1.2 ns
        if (model.fact_offset[left] - model.fact_offset[ch] > 7000) moved++;
        $display("coinc_factory: channel %0d offset %0d, channel %0d offset %0d", ch, model.fact_offset[ch], left,
                 model.fact_offset[left]);
      end
      check(moved == factory_lone.size(), $sformatf("model: %0d of %0d lone channels averaged the lone return",
                                                    moved, factory_lone.size()));
      apb.read(REG_CAL_FAIL1, d);
      check(d[40-32] == 0, $sformatf("CAL_FAIL1 %08h: channel 40 has no echo after the filter but must be written",
                                     d));
    endtask

    // local threshold beside a strong echo

    localparam int MASK_WEAK_BIN = 4 * 64 + 56;
    localparam int MASK_STRONG_BIN = 5 * 64 + 16;
    localparam int MASK_SECOND_BIN = 5 * 64 + 48;
    localparam bit [31:0] DET_CFG_LOCAL = 32'h0001_0000;
    // an echo is taken as the one of a surface within three bins of it
    localparam real MASK_TOL_NS = 7.0;

    bit [31:0] code_rejects;

    task code_local_check(string name);
      bit [31:0] d;
      bit [31:0] v;
      bit known;
      void'(model.apb_read(REG_CNT_LOCAL_REJECT, v, known));
      check(model.is_defined(REG_CNT_LOCAL_REJECT) && known, "model: CNT_LOCAL_REJECT is not modelled");
      apb.read(REG_CNT_LOCAL_REJECT, d);
      check(d == v, $sformatf("CNT_LOCAL_REJECT %0d, expected %0d", d, v));
      $display("%s: CNT_LOCAL_REJECT %0d", name, d);
      code_rejects = v;
    endtask

    // whether the record of a channel holds an echo of the surface at t_ns, in memory and in the model
    function bit mask_seen(dv_point p, int ch, real t_ns);
      real times[$];
      code_echo_times(p, ch, times);
      return mask_near(times, plant.measured_ns(ch, t_ns));
    endfunction

    function bit mask_expected(dv_point p, int ch, real t_ns);
      real times[$];
      foreach (p.reported[ch][k]) times.push_back(coinc_ns(p.reported[ch][k]));
      return mask_near(times, plant.measured_ns(ch, t_ns));
    endfunction

    function bit mask_near(real times[$], real t_ns);
      foreach (times[k]) if (times[k] > t_ns - MASK_TOL_NS && times[k] < t_ns + MASK_TOL_NS) return 1;
      return 0;
    endfunction

    // weak echo of the list-place scene, its strong echo and the interferer's phase
    localparam int PLACE_WEAK_BIN = 12 * 64 + 12;
    localparam int PLACE_STRONG_BIN = 14 * 64 + 34;
    localparam real PLACE_PHASE_NS = 1200.0;
    localparam int PLACE_POINTS = 2;

    // maxima of the histogram at or above the bin of the weak echo, inside the interferer's stretch, for the
    // single tap of the reset configuration
    function int place_maxima(dv_point p, int ch, int weak_h);
      int lo = int'((plant.measured_ns(ch, PLACE_PHASE_NS) - 2.0 * 128) / 2.0) - 4;
      int hi = int'(plant.measured_ns(ch, PLACE_PHASE_NS) / 2.0) + 4;
      int n = 0;
      for (int b = lo; b <= hi; b++)
        if (p.h[ch][b] >= p.h[ch][b-1] && p.h[ch][b] > p.h[ch][b+1] && p.h[ch][b] >= weak_h) n++;
      return n;
    endfunction

    // the rule of the specification for the weak echo, from the histogram
    function bit mask_rule(dv_point p, int ch, bit local_thr, output longint f_max, output longint thr);
      longint blk[16];
      longint scaled[16];
      int count[16];
      bit incl[16];
      longint b = -1;
      longint level;
      longint q = 0;
      int tapsum = 0;
      int j = MASK_WEAK_BIN / 64;
      bit [7:0] taps[8];
      for (int k = 0; k < 4; k++) begin
        taps[k] = model.regs[REG_DET_TAPS0][8*k+:8];
        taps[k+4] = model.regs[REG_DET_TAPS1][8*k+:8];
      end
      foreach (taps[k]) tapsum += taps[k];
      for (int k = 0; k < 16; k++) begin
        blk[k] = 0;
        count[k] = 0;
        for (int x = 64 * k; x < 64 * k + 64; x++)
        if (x >= p.cfg.gate_lo && x <= p.cfg.gate_hi) begin
          blk[k] += 16 * p.h[ch][x];
          count[k]++;
        end
        scaled[k] = (count[k] >= 16) ? (blk[k] * (524288 / count[k]) + 4096) / 8192 : -1;
        incl[k] = count[k] == 64;
        if (incl[k] && (b < 0 || blk[k] < b)) b = blk[k];
      end
      if (b < 0) b = 0;
      level = b;
      if (local_thr)
        for (int k = j - 1; k <= j + 1; k++) if (k >= 0 && k < 16 && scaled[k] > level) level = scaled[k];
      while ((q + 1) * (q + 1) <= 1024 * level) q++;
      thr = level + ((longint'(p.cfg.k) * q) >> 4);
      f_max = 0;
      for (int x = MASK_WEAK_BIN - 3; x <= MASK_WEAK_BIN + 3; x++) begin
        longint f = 0;
        for (int k = 0; k < 8; k++) f += longint'(taps[k]) * 16 * p.h[ch][x+k-3];
        if (f > f_max) f_max = f;
      end
      thr = thr * tapsum;
      return 64 * f_max >= thr;
    endfunction

    task t_code_local_mask();
      int reported[2][2];
      int expected[2][2];
      int channels[2][2];
      int place_first;
      int place_seen[2];
      int place_expected[2];
      int place_crowded[2];
      int place_channels[2];
      int place_floor_echoes = 0;
      max_cycles = 6000000;
      reset();

      // Odd channels see the weak surface in the block before two strong ones, even channels see it alone. The
      // dead time holds a surface to one count a shot, so the second strong surface is needed to raise the
      // block sum well above what the weak echo can reach in 32 shots.
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = 2.0 * MASK_WEAK_BIN + 1.0;
        plant.surf_photons[ch][0] = 0.12;
        plant.surf_ns[ch][1] = 2.0 * MASK_STRONG_BIN + 1.0;
        plant.surf_photons[ch][1] = 4.0;
        plant.surf_ns[ch][2] = 2.0 * MASK_SECOND_BIN + 1.0;
        plant.surf_photons[ch][2] = 4.0;
        plant.n_surf[ch] = (ch % 2 == 1) ? 3 : 1;
      end
      bring_up(frame(32, 4), gate_reg(24, 1023));
      post_points(4 + PLACE_POINTS);
      for (int local_thr = 0; local_thr < 2; local_thr++) begin
        write(REG_DET_CFG, 32'h0000_2250 | (local_thr ? DET_CFG_LOCAL : 0));
        run_points(2, 32);
      end

      // Channels 0 to 31 see an uncoded lidar at every shot, which our code spreads evenly over 128 bins, so its
      // maxima fill the candidate list. Every channel has a weak echo below those maxima, two blocks from the
      // stretch, and a strong one above them.
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = 2.0 * PLACE_WEAK_BIN + 1.0;
        plant.surf_photons[ch][0] = 0.01;
        plant.surf_ns[ch][1] = 2.0 * PLACE_STRONG_BIN + 1.0;
        plant.surf_photons[ch][1] = 0.15;
        plant.n_surf[ch] = 2;
      end
      plant.int_on = 1;
      plant.int_coded = 0;
      plant.int_lo = 0;
      plant.int_hi = 31;
      plant.int_phase_ns = PLACE_PHASE_NS;
      plant.int_prob = 1.0;
      place_first = model.points.size();
      write(REG_FRAME_CFG, frame(256, 4));
      code_local_on(8'(rng.u32()));
      coded = 1;
      run_points(PLACE_POINTS, 256);
      code_wait_idle();
      plant.int_on = 0;
      quiesce(400000);
      check_counters();
      check(sb.points_checked == 4 + PLACE_POINTS, $sformatf("%0d points delivered, expected %0d", sb.points_checked,
                                                             4 + PLACE_POINTS));
      check(model.points.size() == 4 + PLACE_POINTS, $sformatf("model has %0d points, expected %0d",
                                                               model.points.size(), 4 + PLACE_POINTS));

      // the records in memory must hold the weak echo exactly where the model reports it
      for (int i = 0; i < place_first && i < model.points.size(); i++) begin
        dv_point p = model.points[i];
        int local_thr = i / 2;
        check(p.local_thr == local_thr, $sformatf("model: point %0d has LOCAL %0d", i, p.local_thr));
        for (int ch = 0; ch < 64; ch++) begin
          bit seen = mask_seen(p, ch, 2.0 * MASK_WEAK_BIN + 1.0);
          bit want = mask_expected(p, ch, 2.0 * MASK_WEAK_BIN + 1.0);
          longint f_max;
          longint thr;
          bit pass = mask_rule(p, ch, local_thr, f_max, thr);
          bit held = 0;
          channels[local_thr][ch%2]++;
          reported[local_thr][ch%2] += seen;
          expected[local_thr][ch%2] += want;
          foreach (p.reported[ch][k]) if (p.reported[ch][k].pos >= MASK_WEAK_BIN - 3 && p.reported[ch][k].pos <= MASK_WEAK_BIN + 3) held = 1;
          check(seen == want, $sformatf("point %0d channel %0d LOCAL %0d: weak echo %s, the model %s it", i, ch,
                                        local_thr, seen ? "reported" : "missing", want ? "reports" : "rejects"));
          // a channel whose weak echo is not a maximum of its own has nothing to compare
          if (f_max != 0)
            check(held == pass, $sformatf(
                  "model: point %0d channel %0d LOCAL %0d: weak echo %s, the rule says %s (64 f %0d, T TAPSUM %0d)", i,
                  ch, local_thr, held ? "reported" : "missing", pass ? "pass" : "reject", 64 * f_max, thr));
        end
      end
      for (int local_thr = 0; local_thr < 2; local_thr++)
        for (int beside = 0; beside < 2; beside++)
          $display("code_local_mask: LOCAL %0d, %s: weak echo reported in %0d of %0d channels, the model in %0d",
                   local_thr, beside ? "beside the strong echo" : "alone", reported[local_thr][beside],
                   channels[local_thr][beside], expected[local_thr][beside]);
      check(10 * reported[0][1] >= 9 * channels[0][1], "code_local_mask: LOCAL 0 loses the weak echo beside the strong one");
      check(10 * reported[1][0] >= 9 * channels[1][0], "code_local_mask: LOCAL 1 loses the weak echo alone");
      check(4 * reported[1][1] <= channels[1][1], "code_local_mask: LOCAL 1 keeps the weak echo beside the strong one");

      // list places: the strong echo is always reported, the weak one as the model says
      for (int i = place_first; i < model.points.size(); i++) begin
        dv_point p = model.points[i];
        check(p.local_thr, $sformatf("model: point %0d has LOCAL 0", i));
        for (int ch = 0; ch < 64; ch++) begin
          int lit = ch <= plant.int_hi;
          int weak_h = 0;
          bit seen = mask_seen(p, ch, 2.0 * PLACE_WEAK_BIN + 1.0);
          bit want = mask_expected(p, ch, 2.0 * PLACE_WEAK_BIN + 1.0);
          real times[$];
          for (int b = PLACE_WEAK_BIN - 3; b <= PLACE_WEAK_BIN + 3; b++) if (p.h[ch][b] > weak_h) weak_h = p.h[ch][b];
          place_channels[lit]++;
          place_seen[lit] += seen;
          place_expected[lit] += want;
          if (lit && weak_h > 0 && place_maxima(p, ch, weak_h) >= CANDIDATES) place_crowded[lit]++;
          check(seen == want, $sformatf("point %0d channel %0d: weak echo beside the stretch %s, the model %s it", i,
                                        ch, seen ? "reported" : "missing", want ? "reports" : "loses"));
          check(mask_seen(p, ch, 2.0 * PLACE_STRONG_BIN + 1.0), $sformatf(
                "point %0d channel %0d: the echo above the stretch's maxima is missing", i, ch));
          code_echo_times(p, ch, times);
          foreach (times[k])
            if (plant.surface_at(ch, times[k], MASK_TOL_NS) < 0) place_floor_echoes++;
        end
      end
      for (int lit = 1; lit >= 0; lit--)
        $display("code_local_mask: list places, %s: weak echo reported in %0d of %0d channels, the model in %0d, %0d channels with %0d or more maxima of the stretch at its height",
                 lit ? "beside the stretch" : "without the stretch", place_seen[lit], place_channels[lit],
                 place_expected[lit], place_crowded[lit], CANDIDATES);
      $display("code_local_mask: list places, %0d echoes off both surfaces", place_floor_echoes);

      code_local_check("code_local_mask");
      check(code_rejects > 0, "model: no entry rejected by the local threshold");
    endtask

    // rate and latency with coding and the local threshold

    task code_local_on(bit [7:0] seed);
      write(REG_DET_CFG, 32'h0000_2250 | DET_CFG_LOCAL);
      code_write(code_value(1, 7, seed));
    endtask

    task t_code_throughput();
      int n = 5328;
      real pct;
      max_cycles = 500000;
      reset();
      bring_up(frame(32, 4), gate_reg(0, 1023));
      code_local_on(8'(rng.u32()));
      post_points(4);
      stream.idle_pct = 0;
      stream.shot_period = 0;
      stream.sparse_lanes = 0;
      stream.share_pct = 100;
      arm();
      sync_shot();
      for (int s = 0; s < 3 * 32; s++) begin
        bit [31:0] w[$];
        for (int i = 0; i < n; i++) begin
          bit [6:0] ch = 7'(rng.range(65, 0));
          w.push_back(ev_word(0, tag, ch, 15'(rng.u32())));
        end
        // the delay is asked for every shot, so the port runs beside the full event rate
        void'(code.ask(tag));
        new_shot(w, 0);
        if (s == 2 * 32 + 2) begin
          wait_markers(1 + 2 * 32 + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      pct = 100.0 * real'(stream.ready_cycles) / real'(stream.busy_cycles);
      $display("code_throughput: ready on %0d of %0d busy cycles (%0.3f%%), %0d events sent", stream.ready_cycles,
               stream.busy_cycles, pct, stream.sent_events);
      check(pct >= 99.5, $sformatf("ready high on %0.3f%% of cycles, below 99.5%%", pct));
      code_wait_idle();
      quiesce(120000);
      check_counters();
      code_local_check("code_throughput");
      check(model.cnt[model.CNT_ACCEPTED] == stream.sent_events - model.cnt[model.CNT_DISARMED] -
            model.cnt[model.CNT_GATED], "events sent but neither accumulated nor counted");
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
    endtask

    task t_code_latency();
      max_cycles = 1200000;
      reset();
      scene_surfaces(4, 4, 4.0, 12.0, 0.004);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      code_local_on(8'(rng.u32()));
      coded = 1;
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      post_points(6);
      run_points(4, 32, 0);
      code_wait_idle();
      quiesce();
      check_counters();
      code_local_check("code_latency");
      $display("code_latency: worst %0d cycles (%0.2f us) from the last fire to the last record beat, limit %0d cycles",
               sb.worst_latency, sb.worst_latency * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES);
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      check(sb.worst_latency <= LATENCY_LIMIT_CYCLES, $sformatf("record latency %0d cycles over the 25 us limit",
                                                                sb.worst_latency));
    endtask

    // echo times with coding and the local threshold, judged by the post-check

    task t_code_accuracy(string test);
      accuracy_point_t plan[$];
      string path;
      string dir;
      int fd;
      int seed;
      max_cycles = 8000000;
      for (int i = 0; i < ACCURACY_MULTI_POINTS; i++) plan.push_back(accuracy_config(i, 0));
      for (int i = 0; i < ACCURACY_COATES_POINTS; i++) plan.push_back(accuracy_config(i, 1));
      if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
      check($value$plusargs("seed=%d", seed), "no +seed on the command line");
      path = $sformatf("%s/%s.%0d.dump", dir, test, seed);
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));

      reset();
      bring_up(frame(32, 4, 0, 1), gate_reg(24, 1023));
      code_local_on(8'(rng.u32()));
      coded = 1;
      foreach (plan[i]) begin
        accuracy_point_t a = plan[i];
        accuracy_scene(a);
        accuracy_write_cfg(a);
        write(REG_DET_CFG, 32'(a.k) | (32'(a.pulse_width) << 8) | (32'(a.window) << 12) | DET_CFG_LOCAL);
        post_points(1, 1);
        run_points(1, a.shots);
      end
      code_wait_idle();
      quiesce(400000);
      check_counters(0);
      code_local_check("code_accuracy");
      check(sb.points_checked == plan.size() && sb.dumps_checked == plan.size(), $sformatf(
            "%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked, plan.size()));
      if (model.points.size() != plan.size()) begin
        fail($sformatf("model has %0d points, expected %0d", model.points.size(), plan.size()));
        return;
      end

      fd = $fopen(path, "w");
      check(fd != 0, $sformatf("cannot open the dump file %s", path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (model.points[i]) begin
        check(model.points[i].state == PT_DONE, $sformatf("point %0d not written back", i));
        if (model.points[i].state == PT_DONE) accuracy_put_point(fd, model.points[i]);
      end
      $fclose(fd);
      $display("code_accuracy: %0d points written to %s", plan.size(), path);
    endtask

    // first photon with Coates under sunlight, coded shots and the local threshold

    task t_code_first_photon(string test);
      int shots[COATES_BINS_POINTS] = '{32, 64, 128, 256, 48, 200};
      real ambient[COATES_BINS_POINTS] = '{0.004, 0.002, 0.006, 0.001, 0.003, 0.0015};
      int floors[COATES_BINS_POINTS] = '{4, 1, 8, 0, 16, 2};
      int gate_lo[COATES_BINS_POINTS] = '{0, 24, 0, 24, 64, 0};
      string dir;
      int fd;
      int seed;
      max_cycles = 4000000;
      if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
      check($value$plusargs("seed=%d", seed), "no +seed on the command line");
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));

      reset();
      plant.first_photon = 1;
      bring_up(frame(32, 4, 1, 1) | (1 << 13), gate_reg(0, 1023));
      code_local_on(8'(rng.u32()));
      coded = 1;
      lane_bins_channels = 0;
      lane_bins_fd = $fopen($sformatf("%s/%s.%0d.lanes", dir, test, seed), "w");
      check(lane_bins_fd != 0, "cannot open the lane file");
      for (int i = 0; i < COATES_BINS_POINTS; i++) begin
        accuracy_point_t a;
        a.shots = shots[i];
        a.coates = 1;
        a.echoes = 4;
        a.gate_lo = gate_lo[i];
        a.gate_hi = 1023;
        a.taps = '{0, 1, 2, 4, 2, 1, 0, 0};
        a.k = 80;
        a.pulse_width = 2;
        a.window = 2;
        a.ns_floor = floors[i];
        a.ambient_per_ns = ambient[i];
        a.photons_min = 0.03;
        a.photons_max = 1.5;
        accuracy_scene(a);
        accuracy_write_cfg(a);
        write(REG_DET_CFG, 32'(a.k) | (32'(a.pulse_width) << 8) | (32'(a.window) << 12) | DET_CFG_LOCAL);
        post_points(1, 1);
        run_points(1, a.shots);
      end
      code_wait_idle();
      quiesce(400000);
      if (lane_bins_fd != 0) $fclose(lane_bins_fd);
      lane_bins_fd = 0;
      check_counters(0);
      code_local_check("code_first_photon");
      $display("code_first_photon: %0d reference pulses counted missing, %0d coded shots, %0d fired late",
               model.cnt[model.CNT_REF_MISSING], stream.coded_fired, stream.late_fired);
      check(model.cnt[model.CNT_REF_MISSING] == 0, $sformatf("%0d reference pulses counted missing",
                                                              model.cnt[model.CNT_REF_MISSING]));
      check(sb.points_checked == COATES_BINS_POINTS && sb.dumps_checked == COATES_BINS_POINTS, $sformatf(
            "%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked,
            COATES_BINS_POINTS));
      check(lane_bins_channels == 64 * COATES_BINS_POINTS, $sformatf("the lane monitor wrote %0d channels, expected %0d",
                                                                     lane_bins_channels, 64 * COATES_BINS_POINTS));

      fd = $fopen($sformatf("%s/%s.%0d.dump", dir, test, seed), "w");
      check(fd != 0, "cannot open the dump file");
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (model.points[i]) if (model.points[i].state == PT_DONE) accuracy_put_point(fd, model.points[i]);
      $fclose(fd);
    endtask

    // zoom points with coding and the local threshold

    localparam real CODE_ZOOM_FAR_M = 572.0;
    localparam int CODE_ZOOM_POINTS = 4;

    // three surfaces from 20 to 560 m and one beyond 572 m, the far one bright enough to be found in every mode
    function void code_zoom_scene(bit first_photon, real ambient, ref real far_ns[64]);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        real r = -1.0e9;
        for (int s = 0; s < 3; s++) begin
          real x;
          do x = 20.0 + 180.0 * (s + rng.uniform()); while (x < r + 12.0);
          r = x;
          plant.add_surface(ch, r, first_photon ? 0.05 + 0.2 * rng.uniform() : 0.5 + 3.5 * rng.uniform());
        end
        r = CODE_ZOOM_FAR_M + 18.0 * rng.uniform();
        plant.add_surface(ch, r, first_photon ? 2.0 : 3.0);
        far_ns[ch] = r * ZOOM_NS_PER_M;
        plant.ambient_per_ns[ch] = ambient * (0.5 + rng.uniform());
      end
      plant.first_photon = first_photon;
    endfunction

    // one zoom point whose every shot asks the code port for its delay
    task code_zoom_point(zoom_plan_t z, output int first);
      longint m0 = stream.sent_markers;
      zoom_apply_plan(z);
      write(REG_DET_CFG, 32'(z.k) | (32'(z.pulse_width) << 8) | (32'(z.window) << 12) | DET_CFG_LOCAL);
      zoom_post(1, z.dump, z.offset);
      first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      repeat (z.shots) begin
        new_coded_shot();
        zoom_queued.push_back(stream.shots[$]);
      end
      wait_markers(m0 + 2);
      write(REG_CTRL, 0);
      wait_stream_idle();
    endtask

    task t_code_zoom(string test);
      zoom_plan_t plan[$];
      zoom_plan_t z;
      real far_ns[CODE_ZOOM_POINTS][64];
      real ambient[CODE_ZOOM_POINTS] = '{0.0005, 0.001, 0.0002, 0.0001};
      string dump_path;
      string lanes_path;
      int far_found[CODE_ZOOM_POINTS];
      int first;
      int fd;
      int written = 0;
      int shots = 0;
      bit [31:0] seed = rng.u32();
      max_cycles = 3000000;
      zoom_files(test, dump_path, lanes_path);

      // two MULTI_EVENT points, then FIRST_PHOTON with and without COATES
      z = zoom_plan(64, 0, 0, 1, 8, 4, 24);
      plan.push_back(z);
      z = zoom_plan(48, 0, 0, 1, 8, 3, 0);
      z.pulse_width = 3;
      z.window = 3;
      z.offset = 4032;
      plan.push_back(z);
      // Nearer surfaces and sunlight take the first photon before the far surface in 40% to 85% of shots, so 16
      // coarse shots left it below MIN_COUNT in about one channel in 14. With 32 a channel misses its page about
      // once in 350.
      z = zoom_plan(96, 1, 1, 1, 32, 2, 24);
      z.k = 112;
      plan.push_back(z);
      // without COATES the far surface must stand out in the coarse shots to get a page
      z = zoom_plan(96, 1, 0, 1, 24, 2, 24);
      z.taps = '{0, 0, 3, 5, 3, 0, 0, 0};
      plan.push_back(z);

      reset();
      zoom_plan_bring_up(plan[0]);
      code_write(code_value(1, 7, 8'(seed)));
      foreach (plan[i]) begin
        code_zoom_scene(plan[i].mode, ambient[i], far_ns[i]);
        code_zoom_point(plan[i], first);
        plan[i].first = first;
        shots += plan[i].shots;
      end
      code_wait_idle();
      quiesce(400000);
      check_counters(0);
      code_local_check(test);
      check(sb.points_checked == plan.size() && sb.dumps_checked == plan.size(), $sformatf(
            "%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked, plan.size()));
      check(code.sent == shots && code.answered == shots && stream.coded_fired == shots, $sformatf(
            "%0d shots, %0d code requests transferred, %0d answered, %0d coded shots fired", shots, code.sent,
            code.answered, stream.coded_fired));
      check(stream.late_fired == 0, $sformatf("%0d shots fired before their answer", stream.late_fired));

      // the far surface of every channel, at its measured time bin
      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        far_found[i] = 0;
        if (p == null) continue;
        zoom_check_cfg(plan[i], p, test);
        zoom_check_records(plan[i], p, test);
        check(p.local_thr, $sformatf("%s: point %0d ran without the local threshold", test, p.num));
        for (int ch = 0; ch < 64; ch++)
          if (zoom_has_echo(p, ch, zoom_meas_tbin(ch, far_ns[i][ch]), 3.0)) far_found[i]++;
        $display("%s: point %0d (%s, SHOTS %0d, N_f %0d): surface beyond %0.0f m reported in %0d of 64 channels",
                 test, p.num, plan[i].mode ? (plan[i].pileup ? "FIRST_PHOTON/COATES" : "FIRST_PHOTON") :
                 "MULTI_EVENT", plan[i].shots, p.n_fine, CODE_ZOOM_FAR_M, far_found[i]);
        check(10 * far_found[i] >= 9 * 64, $sformatf(
              "%s: point %0d reports the surface beyond %0.0f m in only %0d channels", test, p.num, CODE_ZOOM_FAR_M,
              far_found[i]));
      end
      // Every 256 consecutive tags hold each delay of SPAN 7 twice. The four sync shots are not coded and can
      // take both tags of at most two delays, so 126 distinct delays is the least a correct run gives.
      begin
        bit used[int];
        foreach (zoom_queued[i]) begin
          coded_shot c;
          if ($cast(c, zoom_queued[i]) && c.fired) used[c.delay] = 1;
        end
        $display("%s: %0d coded shots with SPAN 7 and SEED %0d, %0d code requests, %0d distinct delays", test,
                 stream.coded_fired, seed[7:0], code.sent, used.num());
        check(used.num() >= 126, $sformatf("%s: the shots were fired with %0d distinct delays, expected 126 or more",
                                           test, used.num()));
      end

      fd = $fopen(dump_path, "w");
      check(fd != 0, $sformatf("cannot open the dump file %s", dump_path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        if (p == null || p.state != PT_DONE) continue;
        zoom_put_point(fd, plan[i], p);
        written++;
      end
      $fclose(fd);
      check(written == plan.size(), $sformatf("%s: %0d of %0d points written to %s", test, written, plan.size(),
                                              dump_path));
    endtask

    // calibration with coding and the local threshold

    localparam int CODE_CAL_TEMPS = 50;

    task t_code_cal();
      real surf[64][CAL_ACCURACY_SURFACES];
      int codes[CODE_CAL_TEMPS];
      real truth[CODE_CAL_TEMPS][64][CAL_ACCURACY_SURFACES];
      bit [31:0] seed = rng.u32();
      int base;
      longint m0;
      real sum[64];
      int count[64];
      real mean[64];
      int far_echoes = 0;
      int weak_echoes = 0;
      int seen = 0;
      int worst = 0;
      int min_count = 1 << 30;
      real all_sum = 0.0;
      int all_n = 0;
      int code_lo = 1 << 30;
      int code_hi = -1;
      max_cycles = 20000000;
      reset();
      cal_accuracy_plant();
      cycles(4);
      wait_init();
      code_write(code_value(1, 7, 8'(seed)));
      write(REG_DET_CFG, 32'h0000_2250 | DET_CFG_LOCAL);
      coded = 1;

      // factory runs with coded shots, then ranging points at random codes inside the table
      cal_accuracy_factory("code_cal", 32'h0000_0302);
      foreach (codes[j]) codes[j] = rng.range(CAL_ACCURACY_TOP_CODE, 0);
      post_points(CODE_CAL_TEMPS);
      base = model.next_num;
      cal_accuracy_set_temp(codes[0]);
      cycles(20);
      m0 = stream.sent_markers;
      arm();
      sync_shot();

      // A coded shot draws its events when it fires, so the scene and temperature of a point are set once the
      // last shot of the point before has fired, and the code is moved in the middle of the point before.
      for (int j = 0; j < CODE_CAL_TEMPS; j++) begin
        coded_shot last;
        plant.temp_c = cal_accuracy_temp_c(codes[j]);
        cal_accuracy_random_scene(surf);
        truth[j] = surf;
        plant_shots(CAL_ACCURACY_SHOTS);
        check($cast(last, stream.shots[$]), "code_cal: the last shot of a point is not coded");
        if (j + 1 == CODE_CAL_TEMPS) break;
        wait_markers(m0 + 1 + j * CAL_ACCURACY_SHOTS + CAL_ACCURACY_SHOTS / 2);
        temp.code = codes[j+1];
        while (!last.fired) cycles(1);
      end
      wait_markers(m0 + 1 + (CODE_CAL_TEMPS - 1) * CAL_ACCURACY_SHOTS + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      code_wait_idle();
      quiesce();
      check_counters(0);
      code_local_check("code_cal");
      check(sb.points_checked == 16 * CAL_ACCURACY_FACTORY_POINTS + CODE_CAL_TEMPS, $sformatf(
            "%0d points delivered, expected %0d", sb.points_checked, 16 * CAL_ACCURACY_FACTORY_POINTS + CODE_CAL_TEMPS));
      check(stream.late_fired == 0, $sformatf("code_cal: %0d shots fired before their answer", stream.late_fired));
      check(code.sent == code.answered && code.sent == stream.coded_fired, $sformatf(
            "code_cal: %0d code requests transferred, %0d answered, %0d coded shots fired", code.sent,
            code.answered, stream.coded_fired));

      // bias of every echo with SIGNAL >= 200 against the nearest surface
      foreach (sum[ch]) begin
        sum[ch] = 0.0;
        count[ch] = 0;
      end
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int j = p.num - base;
        if (j < 0 || j >= CODE_CAL_TEMPS) continue;
        seen++;
        check(p.state == PT_DONE && !p.factory && p.local_thr, $sformatf(
              "code_cal: point %0d not delivered, or a factory point, or without the local threshold", p.num));
        check(p.temp == codes[j] && !p.temp_clamped && !p.ref_lost, $sformatf(
              "code_cal: point %0d has code %0d (clamped %0d, reference lost %0d), the plant ran at %0d", p.num,
              p.temp, p.temp_clamped, p.ref_lost, codes[j]));
        if (codes[j] < code_lo) code_lo = codes[j];
        if (codes[j] > code_hi) code_hi = codes[j];
        if (p.state != PT_DONE) continue;
        for (int ch = 0; ch < 64; ch++) begin
          int n = mem.read8(p.buf_addr + 64 * ch + 7);
          for (int e = 0; e < n && e < 4; e++) begin
            int sig = rec_u16(p, ch, 24 + 12 * e);
            real ps = real'(rec_i32(p, ch, 16 + 12 * e)) * 62.5 / 16.0;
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
            all_sum += bias;
            all_n++;
          end
        end
      end
      check(seen == CODE_CAL_TEMPS, $sformatf("code_cal: %0d ranging points in the model", seen));
      check(far_echoes == 0, $sformatf("code_cal: %0d echoes of SIGNAL >= %0d lie over 2 ns from every surface",
                                       far_echoes, CAL_ACCURACY_MIN_SIGNAL));
      for (int ch = 0; ch < 64; ch++) begin
        mean[ch] = (count[ch] > 0) ? sum[ch] / count[ch] : 0.0;
        if (count[ch] < min_count) min_count = count[ch];
        if (mean[ch] * mean[ch] > mean[worst] * mean[worst]) worst = ch;
      end
      $display("code_cal: 64 receive channels, %0d ranging points of %0d shots at random codes %0d to %0d (%0.1f to %0.1f C), %0d surfaces per channel",
               CODE_CAL_TEMPS, CAL_ACCURACY_SHOTS, code_lo, code_hi, cal_accuracy_temp_c(code_lo),
               cal_accuracy_temp_c(code_hi), CAL_ACCURACY_SURFACES);
      $display("code_cal: CODE_CFG SPAN 7 SEED %0d on every shot, %0d coded shots, LOCAL on in every point",
               seed[7:0], stream.coded_fired);
      $display("code_cal: %0d echoes with SIGNAL >= %0d (at least %0d per channel), %0d weaker left out", all_n,
               CAL_ACCURACY_MIN_SIGNAL, min_count, weak_echoes);
      $display("code_cal: all echoes mean %0.2f ps; worst channel %0d, mean bias %0.2f ps over %0d echoes, limit +-%0.0f ps",
               all_sum / ((all_n > 0) ? all_n : 1), worst, mean[worst], count[worst], CAL_ACCURACY_LIMIT_PS);
      for (int ch = 0; ch < 64; ch++) begin
        check(count[ch] >= CODE_CAL_TEMPS * CAL_ACCURACY_SURFACES / 2, $sformatf(
              "code_cal: channel %0d has only %0d echoes with SIGNAL >= %0d", ch, count[ch], CAL_ACCURACY_MIN_SIGNAL));
        check(mean[ch] <= CAL_ACCURACY_LIMIT_PS && mean[ch] >= -CAL_ACCURACY_LIMIT_PS, $sformatf(
              "code_cal: channel %0d mean bias %0.2f ps over %0d echoes, outside +-%0.0f ps", ch, mean[ch],
              count[ch], CAL_ACCURACY_LIMIT_PS));
      end
    endtask
