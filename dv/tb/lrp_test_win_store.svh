    // window store under record backpressure

    // Short points keep the sweep busy while W and B are held, throttled and released at random. The record
    // path then backs up through the merge into the lanes, and the sweep waits for channel credit at bin 0 of
    // a slot, so a bank is written again as soon as the credit rule allows.
    localparam int WIN_POINTS = 60;
    localparam int WIN_SHOTS = 8;
    localparam int WIN_EARLY_BIN = 8;
    localparam int WIN_SHORT_MAX = 300;
    localparam int WIN_LONG_MIN = 400;
    localparam int WIN_LONG_MAX = 4000;
    localparam int WIN_BACKED_MIN = 20;

    bit win_stop;
    lrp_rng stall_rng;
    bit win_fp[WIN_POINTS];

    // stall statistics
    int win_short_holds;
    int win_long_holds;
    int win_throttles;
    int win_opens;
    int win_backed_short;
    int win_backed_long;
    int win_w_long_waits;
    longint win_w_wait_max;
    longint win_hold_max;

    int win_taps[4][8] = '{'{0, 0, 0, 1, 0, 0, 0, 0}, '{0, 0, 1, 2, 1, 0, 0, 0}, '{0, 1, 2, 4, 2, 1, 0, 0},
                           '{0, 0, 3, 5, 3, 0, 0, 0}};

    // Two to four surfaces per channel. In three of four channels the first surface is centred on bin 0 and
    // the others follow a few bins apart, so a candidate is captured as soon as the channel enters the lane.
    function void win_scene(bit fp);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        int n = rng.range(4, 2);
        bit early = (ch % 8 == PROC_LANES - 1) || (rng.range(3, 0) != 0);
        real r = early ? (0.7 + 0.6 * rng.uniform() - plant.measured_ns(ch, 0.0)) * 0.299792458 / 2.0 :
            2.0 + 20.0 * rng.uniform();
        for (int s = 0; s < n; s++) begin
          real photons = fp ? 0.2 + 1.0 * rng.uniform() : 2.0 + 10.0 * rng.uniform();
          plant.add_surface(ch, r, photons);
          r = r + (early ? 1.3 + 1.7 * rng.uniform() : 5.0 + 50.0 * rng.uniform());
        end
        plant.ambient_per_ns[ch] = fp ? 0.0005 + 0.0015 * rng.uniform() : 0.001 + 0.003 * rng.uniform();
      end
      plant.first_photon = fp;
    endfunction

    function bit [31:0] win_taps_word(int set, int half);
      bit [31:0] v = 0;
      for (int k = 0; k < 4; k++) v[8*k+:8] = 8'(win_taps[set][4*half+k]);
      return v;
    endfunction

    // configuration of point k, written while the point before is open
    task win_config(int k);
      bit coates = win_fp[k] && (rng.range(1, 0) == 1);
      int set = rng.range(3, 0);
      int lo = (rng.range(7, 0) == 0) ? rng.range(3, 1) : 0;
      int hi = (rng.range(1, 0) == 1) ? 1023 : rng.range(1023, 900);
      bit [31:0] v;
      write(REG_FRAME_CFG, frame(WIN_SHOTS, 4, win_fp[k]) | (32'(coates) << 13));
      write(REG_FRAME_GATE, gate_reg(lo, hi));
      write(REG_DET_TAPS0, win_taps_word(set, 0));
      write(REG_DET_TAPS1, win_taps_word(set, 1));
      v = rng.range(96, 32);
      v |= rng.range(3, 1) << 8;
      write(REG_DET_CFG, v | (rng.range(3, 1) << 12));
      write(REG_PILEUP_CFG, rng.range(8, 1));
    endtask

    // cycles, cut short by the end of the run
    task win_wait(int n);
      for (int i = 0; i < n && !win_stop; i++) @(posedge vif.clk);
    endtask

    function bit win_backed_up();
      return vif.wvalid || axi.bq.size() > 0;
    endfunction

    // W, B or both held for len cycles, a pair released together or one after the other
    task win_hold(int len, bit is_long);
      int which = stall_rng.range(2, 0);
      longint t0 = vif.cycle;
      axi.w_stall = (which != 1) ? 100 : 0;
      axi.b_stall = (which != 0) ? 100 : 0;
      win_wait(len);
      if (win_backed_up()) begin
        if (is_long) win_backed_long++;
        else win_backed_short++;
      end
      if (which == 2 && stall_rng.range(1, 0) == 1) begin
        if (stall_rng.range(1, 0) == 1) axi.w_stall = 0;
        else axi.b_stall = 0;
        win_wait(stall_rng.range(WIN_SHORT_MAX, 1));
      end
      if (vif.cycle - t0 > win_hold_max) win_hold_max = vif.cycle - t0;
      axi.w_stall = 0;
      axi.b_stall = 0;
    endtask

    task win_stalls();
      while (!win_stop) begin
        int pick = stall_rng.range(99, 0);
        if (pick < 25) begin
          win_hold(stall_rng.range(WIN_LONG_MAX, WIN_LONG_MIN), 1);
          win_long_holds++;
        end else if (pick < 45) begin
          win_hold(stall_rng.range(WIN_SHORT_MAX, 10), 0);
          win_short_holds++;
        end else if (pick < 70) begin
          // B answered hundreds to thousands of cycles late, so four bursts in flight set the record rate
          axi.b_lat_max = stall_rng.range(3000, 600);
          win_wait(stall_rng.range(15000, 4000));
          axi.b_lat_max = 4;
          win_throttles++;
        end else if (pick < 90) begin
          axi.w_stall = stall_rng.range(99, 96);
          win_wait(stall_rng.range(10000, 3000));
          axi.w_stall = 0;
          win_throttles++;
        end else begin
          axi.w_stall = stall_rng.range(20, 0);
          axi.b_stall = stall_rng.range(20, 0);
          win_wait(stall_rng.range(2500, 1));
          axi.w_stall = 0;
          axi.b_stall = 0;
          win_opens++;
        end
        // a short gap after a release leaves the record path near its limit
        if (stall_rng.range(1, 0) == 1) win_wait(stall_rng.range(40, 1));
        else win_wait(stall_rng.range(1500, 100));
      end
      axi.w_stall = 0;
      axi.b_stall = 0;
      axi.b_lat_max = 4;
    endtask

    task win_monitor();
      longint run = 0;
      while (!win_stop) begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.wvalid && !vif.wready) begin
          run++;
          if (run > win_w_wait_max) win_w_wait_max = run;
        end else begin
          if (run >= WIN_LONG_MIN) win_w_long_waits++;
          run = 0;
        end
      end
    endtask

    task t_win_store_stress();
      int fp_points = 0;
      int channels = 0;
      int four = 0;
      int early = 0;
      int at_zero = 0;
      longint t_start;
      longint t0;
      max_cycles = 4000000;
      reset();
      foreach (win_fp[k]) win_fp[k] = (k < 2) ? 1'(k) : 1'(rng.range(1, 0));
      bring_up(frame(WIN_SHOTS, 4), gate_reg(0, 1023));
      axi.b_lat_max = 4;
      post_points(WIN_POINTS);
      stream.shot_period = 0;
      win_config(0);
      win_stop = 0;
      win_short_holds = 0;
      win_long_holds = 0;
      win_throttles = 0;
      win_opens = 0;
      win_backed_short = 0;
      win_backed_long = 0;
      win_w_long_waits = 0;
      win_w_wait_max = 0;
      win_hold_max = 0;
      t_start = vif.cycle;
      stall_rng = process_rng("stalls");
      fork
        win_stalls();
        win_monitor();
      join_none
      arm();
      sync_shot();

      // point k is open once its marker count is reached, and its last shot waits for the next configuration
      for (int k = 0; k < WIN_POINTS; k++) begin
        bit [31:0] last[$];
        win_scene(win_fp[k]);
        plant_shots(WIN_SHOTS - 1);
        plant.gen_shot(tag, last);
        wait_markers(1 + WIN_SHOTS * k);
        if (k + 1 < WIN_POINTS) win_config(k + 1);
        else write(REG_CTRL, 0);
        new_shot(last, 0);
      end
      wait_stream_idle();

      // stalls go on until the last point is written back
      t0 = vif.cycle;
      while (model.claim_q.size() > 0 && vif.cycle - t0 < 1500000) cycles(64);
      win_stop = 1;
      cycles(2);
      quiesce(200000);
      check_counters(0);

      // every event and marker accounted for, every point delivered
      check(stream.sent_events == model.cnt[model.CNT_ACCEPTED] + model.cnt[model.CNT_TAG_ERR] +
            model.cnt[model.CNT_CHAN_ERR] + model.cnt[model.CNT_TDC_ERR] + model.cnt[model.CNT_GATED] +
            model.cnt[model.CNT_DISARMED], $sformatf("%0d events sent, not all counted", stream.sent_events));
      check(stream.sent_markers == WIN_POINTS * WIN_SHOTS + 1 &&
            model.cnt[model.CNT_MARKER_DISARMED] == 1 && model.cnt[model.CNT_MARKER_ERR] == 0,
            $sformatf("%0d markers sent, %0d disarmed, %0d out of sequence", stream.sent_markers,
                      model.cnt[model.CNT_MARKER_DISARMED], model.cnt[model.CNT_MARKER_ERR]));
      check(model.cnt[model.CNT_POINTS] == WIN_POINTS, $sformatf("%0d points closed, expected %0d",
                                                                 model.cnt[model.CNT_POINTS], WIN_POINTS));
      // a descriptor waits for every point, so the model drops none
      check(model.drop_count == 0, $sformatf("model dropped %0d points", model.drop_count));
      check(sb.points_checked == WIN_POINTS, $sformatf("%0d points delivered, expected %0d",
                                                       sb.points_checked, WIN_POINTS));
      check(sb.records_checked == 64 * WIN_POINTS, $sformatf("%0d records checked, expected %0d",
                                                             sb.records_checked, 64 * WIN_POINTS));

      // scene and stalls reached what the test is for
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        if (p.cfg.mode) fp_points++;
        for (int ch = 0; ch < 64; ch++) begin
          channels++;
          if (p.echoes[ch].size() == 4) four++;
          if (p.echoes[ch].size() > 0 && p.echoes[ch][0].pos < WIN_EARLY_BIN) early++;
          if (p.echoes[ch].size() > 0 && p.echoes[ch][0].pos == 0) at_zero++;
        end
      end
      $display("win_store_stress: %0d points (%0d FIRST_PHOTON) in %0d cycles, %0d of %0d channels with four echoes, %0d with an echo below bin %0d, %0d at bin 0",
               model.points.size(), fp_points, vif.cycle - t_start, four, channels, early, WIN_EARLY_BIN, at_zero);
      $display("win_store_stress: holds %0d long, %0d short, %0d throttles, %0d open periods, longest hold %0d cycles",
               win_long_holds, win_short_holds, win_throttles, win_opens, win_hold_max);
      $display("win_store_stress: released with a record or response waiting %0d long, %0d short; W waited up to %0d cycles, %0d times over %0d",
               win_backed_long, win_backed_short, win_w_wait_max, win_w_long_waits, WIN_LONG_MIN);
      check(fp_points > 0 && fp_points < WIN_POINTS, $sformatf("%0d of %0d points in FIRST_PHOTON mode",
                                                               fp_points, WIN_POINTS));
      check(four >= channels / 4, $sformatf("only %0d of %0d channels kept four echoes", four, channels));
      check(early >= channels / 4, $sformatf("only %0d of %0d channels had an echo below bin %0d", early,
                                            channels, WIN_EARLY_BIN));
      check(at_zero >= channels / 4, $sformatf("only %0d of %0d channels had an echo at bin 0", at_zero, channels));
      check(win_backed_long + win_backed_short >= WIN_BACKED_MIN, $sformatf(
            "only %0d releases with a record or response waiting", win_backed_long + win_backed_short));
    endtask
