    // coincidence filter

    localparam real COINC_TOL_NS = 1.5;

    string coinc_kinds[] = '{"space", "prev", "diag"};

    // scene of every point queued, in point order
    lrp_plant coinc_scenes[$];
    // words of every shot queued by coinc_shots, in shot order, for a replay
    tb_shot coinc_sent[$];

    function bit [31:0] coinc_value(bit enable, bit drop, int need, bit space, bit prev, bit diag, int window,
                                    int strong_min = 0);
      return 32'(enable) | (32'(drop) << 1) | (32'(need) << 2) | (32'(space) << 5) | (32'(prev) << 6) |
          (32'(diag) << 7) | (32'(window) << 8) | (32'(strong_min) << 18);
    endfunction

    task coinc_write(bit [31:0] v);
      write(REG_COINC_CFG, v);
      check(model.regs[REG_COINC_CFG] == v, $sformatf("COINC_CFG %08h refused", v));
    endtask

    // one point of shots from the plant's scene as it stands
    function void coinc_shots(int shots, int gap = 0);
      coinc_scenes.push_back(plant.copy_scene());
      for (int i = 0; i < shots; i++) begin
        bit [31:0] x[$];
        plant.gen_shot(tag, x);
        new_shot(x, gap);
        coinc_sent.push_back(stream.shots[$]);
      end
    endfunction

    // the same events again under new tags
    function void coinc_replay(int first, int n, int gap = 0);
      for (int i = first; i < first + n; i++) begin
        bit [31:0] x[$] = coinc_sent[i].words;
        foreach (x[k]) x[k][29:22] = tag;
        new_shot(x, gap);
      end
    endfunction

    // byte i of the record of channel ch as written to memory
    function byte unsigned coinc_rec8(dv_point p, int ch, int i);
      return mem.read8(p.buf_addr + 64 * ch + i);
    endfunction

    function bit [31:0] coinc_rec32(dv_point p, int ch, int i);
      return {coinc_rec8(p, ch, i + 3), coinc_rec8(p, ch, i + 2), coinc_rec8(p, ch, i + 1), coinc_rec8(p, ch, i)};
    endfunction

    // the rules of the record that need no model: ECHO_COUNT within ECHOES, no support bits with the filter off,
    // the pass bit on every echo of a DROP point, a support no higher than the lists enabled and a pass bit that
    // follows NEED and STRONG
    function void coinc_record_rules(dv_point p);
      dv_cfg_t c = p.cfg;
      int lists = 2 * c.coinc_space + c.coinc_prev + 2 * c.coinc_diag;
      if (p.state != PT_DONE) return;
      for (int ch = 0; ch < 64; ch++) begin
        int n = coinc_rec8(p, ch, 7) & 7;
        bit [15:0] flags = {coinc_rec8(p, ch, 5), coinc_rec8(p, ch, 4)};
        check(n <= c.echoes, $sformatf("point %0d channel %0d: %0d echoes above ECHOES %0d", p.num, ch, n, c.echoes));
        if (!c.coinc_en || !c.coinc_drop)
          check(!flags[14], $sformatf("point %0d channel %0d: COINC_DROP without DROP", p.num, ch));
        for (int e = 0; e < n; e++) begin
          bit [31:0] t = coinc_rec32(p, ch, 20 + 12 * e);
          int sig = {coinc_rec8(p, ch, 25 + 12 * e), coinc_rec8(p, ch, 24 + 12 * e)};
          if (!c.coinc_en) check(t[31:21] == 0, $sformatf("point %0d channel %0d: TIME %08h with the filter off",
                                                         p.num, ch, t));
          else begin
            check(t[27:21] == 0 && t[30:28] <= lists, $sformatf(
                  "point %0d channel %0d: TIME %08h, support above the %0d lists", p.num, ch, t, lists));
            check(!c.coinc_drop || t[31], $sformatf("point %0d channel %0d: echo without pass in DROP mode", p.num,
                                                    ch));
            check(t[31] == (t[30:28] >= c.coinc_need || (c.coinc_strong != 0 && sig >= c.coinc_strong)),
                  $sformatf("point %0d channel %0d: pass bit of TIME %08h and signal %0d against NEED %0d", p.num, ch,
                            t, sig, c.coinc_need));
          end
        end
      end
    endfunction

    function void coinc_rules_all();
      foreach (model.points[i]) coinc_record_rules(model.points[i]);
    endfunction

    // time of a model candidate in ns
    function real coinc_ns(dv_echo e);
      return real'(e.time16) * TDC_LSB_NS / 16.0;
    endfunction

    // The echo of a surface of at least min_span channels is the strongest candidate within twice COINC_TOL_NS of
    // it, because the first photon of a pulse arrives about 1 ns early, and a candidate farther than that from every
    // surface of its channel lies on none. Counts of both, with the removed ones of each.
    function void coinc_classify(dv_point p, lrp_plant scene, int min_span, ref int on_wall, ref int wall_removed,
                                 ref int off, ref int off_removed);
      for (int ch = 0; ch < 64; ch++) begin
        for (int s = 0; s < scene.n_surf[ch]; s++) begin
          real at = scene.measured_ns(ch, scene.surf_ns[ch][s]);
          int best = -1;
          if (scene.surf_span[ch][s] < min_span) continue;
          foreach (p.cands[ch][i]) begin
            real d = coinc_ns(p.cands[ch][i]) - at;
            if (d < 0.0) d = -d;
            if (!p.cands[ch][i].dropped && d <= 2.0 * COINC_TOL_NS &&
                (best < 0 || p.cands[ch][i].sig > p.cands[ch][best].sig))
              best = i;
          end
          if (best < 0) continue;
          on_wall++;
          wall_removed += p.cands[ch][best].removed;
          if (p.cands[ch][best].removed)
            $display("removed surface echo: point %0d channel %0d bin %0d rank %0d sig %0d range %0d support %0d",
                     p.num, ch, p.cands[ch][best].pos, p.cands[ch][best].rank, p.cands[ch][best].sig,
                     p.cands[ch][best].range16, p.cands[ch][best].support);
        end
        foreach (p.cands[ch][i]) begin
          dv_echo e = p.cands[ch][i];
          if (e.dropped || scene.surface_at(ch, coinc_ns(e), 2.0 * COINC_TOL_NS) >= 0) continue;
          off++;
          off_removed += e.removed;
        end
      end
    endfunction

    // shared start: filter registers read in check_counters, ring, table and configuration
    task coinc_bring_up(int shots, int echoes, bit [31:0] det_cfg = 32'h0000_2250, int ring = 64);
      coinc_regs = 1;
      coinc_scenes.delete();
      coinc_sent.delete();
      bring_up(frame(shots, echoes), gate_reg(24, 1023), ring);
      write(REG_DET_CFG, det_cfg);
    endtask

    // the wall scene of point i: two tilted walls moving between points, walls over the edge channels, a lone
    // target in one channel and ambient light
    function void coinc_wall_scene(int i, real ambient = 0.001);
      plant.clear_scene();
      plant.add_wall(3, 40, 30.0 + 0.04 * i, 0.015, 6.0);
      plant.add_wall(28, 60, 21.0 - 0.03 * i, -0.02, 5.0);
      plant.add_wall(0, 2, 75.0 + 0.02 * i, 0.01, 5.0);
      plant.add_wall(61, 63, 90.0 - 0.02 * i, 0.0, 5.0);
      plant.add_surface((7 + 11 * i) % 64, 120.0 + 3.0 * i, 6.0);
      plant.sun(ambient);
    endfunction

    // the model's filter on a case worked by hand from the specification
    function dv_echo coinc_cand(int rank, int range16, int sig, int pos, bit dropped = 0);
      dv_echo e = new();
      e.rank = rank;
      e.range16 = range16;
      e.sig = sig;
      e.pos = pos;
      e.time16 = 512 * pos;
      e.dropped = dropped;
      return e;
    endfunction

    function void coinc_model_cases();
      int unsigned saved[string] = model.stat;
      dv_point p0 = new(0);
      dv_point p1 = new(1);
      bit [31:0] t;
      bit [15:0] flags;
      p0.cfg = model.decode_cfg();
      p0.cfg.coinc_en = 1;
      p0.cfg.coinc_drop = 1;
      p0.cfg.coinc_need = 2;
      p0.cfg.coinc_space = 1;
      p0.cfg.coinc_prev = 1;
      p0.cfg.coinc_diag = 0;
      p0.cfg.coinc_window = 4;
      p0.cfg.coinc_strong = 0;
      p0.cfg.echoes = 2;
      p1.cfg = p0.cfg;
      p0.cands[5].push_back(coinc_cand(0, 1000, 9, 100));
      p0.cands[6].push_back(coinc_cand(0, 5000, 9, 300));
      p1.cands[0].push_back(coinc_cand(0, 0, 9, 50));
      p1.cands[4].push_back(coinc_cand(0, 1128, 9, 100));
      // channel 5: A at 64 from its left neighbour and from the point before, B at 65 from its right neighbour, C
      // dropped by the centroid, D without any support
      p1.cands[5].push_back(coinc_cand(1, 1064, 10, 100));
      p1.cands[5].push_back(coinc_cand(0, 3000, 20, 200));
      p1.cands[5].push_back(coinc_cand(2, 0, 0, 400, 1));
      p1.cands[5].push_back(coinc_cand(3, 9999, 50, 600));
      p1.cands[6].push_back(coinc_cand(0, 3065, 9, 200));
      model.coinc_last = p0;
      model.coinc_drops = 0;
      model.coinc(p1);
      check(p1.has_prev && p1.cands[5][0].support == 2 && p1.cands[5][1].support == 0 &&
            p1.cands[5][3].support == 0 && p1.cands[4][0].support == 1 && p1.cands[6][0].support == 0 &&
            p1.cands[0][0].support == 1, $sformatf("model case: supports %0d %0d %0d, %0d %0d %0d",
                                                  p1.cands[5][0].support, p1.cands[5][1].support,
                                                  p1.cands[5][3].support, p1.cands[4][0].support,
                                                  p1.cands[6][0].support, p1.cands[0][0].support));
      check(model.coinc_drops == 5 && p1.coinc_removed == 5, $sformatf("model case: %0d removed, expected 5",
                                                                      model.coinc_drops));
      t = {p1.rec[5][23], p1.rec[5][22], p1.rec[5][21], p1.rec[5][20]};
      flags = {p1.rec[5][5], p1.rec[5][4]};
      check(p1.rec[5][7] == 1 && t == (32'(512 * 100) | (32'd2 << 28) | (32'd1 << 31)) && flags[6] && flags[14] &&
            {p1.rec[5][17], p1.rec[5][16]} == 16'd1064, $sformatf(
            "model case: channel 5 record with %0d echoes, TIME %08h, flags %04h", p1.rec[5][7], t, flags));
      flags = {p1.rec[4][5], p1.rec[4][4]};
      check(p1.rec[4][7] == 0 && flags[14] && !flags[6], "model case: channel 4 emptied by the filter");
      model.coinc_last = null;
      model.coinc_drops = 0;
      model.stat = saved;
    endfunction

    task t_coinc_wall();
      bit [31:0] cfgs[8] = '{coinc_value(1, 0, 2, 1, 0, 0, 16), coinc_value(1, 0, 3, 1, 1, 1, 16),
                             coinc_value(1, 1, 2, 1, 1, 0, 16), coinc_value(1, 1, 4, 1, 1, 1, 12),
                             coinc_value(1, 0, 1, 0, 1, 0, 8), coinc_value(1, 1, 1, 0, 0, 1, 16),
                             coinc_value(1, 1, 5, 1, 1, 1, 20, 60), coinc_value(0, 1, 2, 1, 1, 1, 16)};
      int n = 8;
      int shots = 16;
      int flagged = 0;
      max_cycles = 1500000;
      coinc_model_cases();
      reset();
      coinc_bring_up(shots, 4);
      post_points(n + 2);
      coinc_write(cfgs[0]);
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        coinc_wall_scene(i);
        coinc_shots(shots, 40);
      end
      // each point's configuration is written in the middle of the point before it
      for (int i = 1; i < n; i++) begin
        wait_point_mid(i - 1, shots);
        coinc_write(cfgs[i]);
      end
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters(0);
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      coinc_rules_all();
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        check(p.cfg.coinc_en == cfgs[i][0] && p.cfg.coinc_need == cfgs[i][4:2],
              $sformatf("point %0d latched another COINC_CFG", i));
        if (p.cfg.coinc_en && !p.cfg.coinc_drop)
          for (int ch = 0; ch < 64; ch++) foreach (p.reported[ch][k]) flagged += !p.reported[ch][k].pass;
      end
      check(model.coinc_drops > 0, "coinc_wall: no candidate removed");
      check(flagged > 0, "coinc_wall: no echo flagged without pass in FLAG mode");
      foreach (coinc_kinds[i])
      check(model.seen({"coinc_", coinc_kinds[i], "_support"}) > 0,
            $sformatf("coinc_wall: no support from a %s record", coinc_kinds[i]));
      check(model.seen("coinc_absent_edge") > 0, "coinc_wall: no absent record beside channel 0 or 63");
      check(model.seen("coinc_first_point") == 1, "coinc_wall: the first point was not marked");
      $display("coinc_wall: %0d candidates removed, %0d echoes flagged", model.coinc_drops, flagged);
    endtask

    task t_coinc_noise();
      int n = 6;
      int shots = 16;
      int on_wall = 0;
      int wall_removed = 0;
      int off = 0;
      int off_removed = 0;
      max_cycles = 2000000;
      reset();
      coinc_bring_up(shots, 4, 32'h0000_2210);
      post_points(n + 2);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 0, 24));
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        plant.clear_scene();
        plant.add_wall(2, 30, 25.0 + 0.03 * i, 0.02, 8.0);
        plant.add_wall(34, 63, 50.0 - 0.03 * i, -0.03, 8.0);
        plant.add_wall(0, 2, 140.0, 0.0, 8.0);
        plant.sun(0.008);
        coinc_shots(shots, 0);
      end
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters(0);
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      coinc_rules_all();
      foreach (model.points[i])
      coinc_classify(model.points[i], coinc_scenes[i], 3, on_wall, wall_removed, off, off_removed);
      $display("coinc_noise: %0d of %0d echoes on no surface removed, %0d of %0d on surfaces of 3 channels or more",
               off_removed, off, wall_removed, on_wall);
      check(off >= 100, $sformatf("coinc_noise: only %0d echoes on no surface, the sun is too weak", off));
      check(10 * off_removed >= 9 * off, $sformatf("coinc_noise: %0d of %0d false echoes removed, below 90%%",
                                                  off_removed, off));
      check(on_wall > 0 && wall_removed == 0, $sformatf("coinc_noise: %0d of %0d surface echoes removed",
                                                       wall_removed, on_wall));
    endtask

    // lone strong targets in front of a weak wall over every channel
    task t_coinc_echo_cut();
      int n = 4;
      int shots = 16;
      int wall_seen[2] = '{0, 0};
      int lone_seen[2] = '{0, 0};
      int channels[2] = '{0, 0};
      max_cycles = 2000000;
      reset();
      coinc_bring_up(shots, 1, 32'h0000_2230);
      post_points(2 * n + 2);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 0, 16));
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        plant.clear_scene();
        for (int ch = 0; ch < 64; ch++) begin
          plant.add_surface(ch, 10.0 + 20.0 * rng.uniform() + 60.0 * (ch % 2), 8.0);
          plant.add_surface(ch, 100.0 + 40.0 * rng.uniform(), 6.0);
        end
        plant.add_wall(0, 63, 180.0 + 0.05 * i, 0.01, 1.5);
        plant.sun(0.002);
        coinc_shots(shots, 20);
      end
      coinc_replay(0, n * shots, 20);
      for (int i = 1; i < 2 * n; i++) begin
        wait_point_mid(i - 1, shots);
        write(REG_FRAME_CFG, frame(shots, (i % 2) ? 2 : 1));
        if (i == n) coinc_write(coinc_value(0, 1, 2, 1, 1, 0, 16));
      end
      wait_markers(1 + (2 * n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters(0);
      check(sb.points_checked == 2 * n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, 2 * n));
      coinc_rules_all();
      if (model.points.size() != 2 * n) return;

      // the weak wall is reported with the filter, the strong lone targets without it
      for (int i = 0; i < 2 * n; i++) begin
        dv_point p = model.points[i];
        lrp_plant scene = coinc_scenes[i % n];
        int off = (i < n) ? 0 : 1;
        check(p.cfg.coinc_en == (i < n) && p.cfg.echoes == ((i % 2) ? 2 : 1),
              $sformatf("point %0d latched another configuration", i));
        for (int ch = 0; ch < 64; ch++) begin
          bit wall = 0;
          bit lone = 0;
          foreach (p.reported[ch][k]) begin
            int s = scene.surface_at(ch, coinc_ns(p.reported[ch][k]), COINC_TOL_NS);
            if (s >= 0 && scene.surf_span[ch][s] == 64) wall = 1;
            if (s >= 0 && scene.surf_span[ch][s] == 1) lone = 1;
          end
          channels[off]++;
          wall_seen[off] += wall;
          lone_seen[off] += lone;
        end
      end
      $display("coinc_echo_cut: with the filter %0d of %0d channels report the wall and %0d a lone target, without it %0d and %0d",
               wall_seen[0], channels[0], lone_seen[0], wall_seen[1], lone_seen[1]);
      check(10 * wall_seen[0] >= 9 * channels[0], "coinc_echo_cut: the weak wall is missing with the filter on");
      check(20 * lone_seen[0] <= channels[0], "coinc_echo_cut: lone targets reported with the filter on");
      check(10 * lone_seen[1] >= 9 * channels[1], "coinc_echo_cut: lone targets missing with the filter off");
      // the scene hides the wall behind stronger false echoes in most channels without the filter; the share
      // depends on the random draws, which differ between simulators
      check(5 * wall_seen[1] <= channels[1], "coinc_echo_cut: the wall is reported with the filter off");
      check(model.seen("coinc_slot_taken_by_lower_rank") > 0, "coinc_echo_cut: no slot went to a lower rank");
      check(model.seen("coinc_removed_past_cut") > 0, "coinc_echo_cut: no candidate removed past the cut");
    endtask

    // coinc_edges: the same events on every channel and in every point, so that ranges differ only by the table's
    // offsets, which the temperature of each point selects row by row

    localparam int COINC_EDGE_WINDOW = 6;
    int coinc_row_shift[16];
    int coinc_row_noise[64][16];
    int coinc_template[$][$];

    function lrp_table coinc_edge_table();
      lrp_table t = new();
      int g = 16 * COINC_EDGE_WINDOW;
      foreach (t.w[i]) t.w[i] = 0;
      for (int k = 0; k < 16; k++) begin
        coinc_row_shift[k] = g * ((k % 3 == 0) ? 0 : (k % 3 == 1) ? 1 : -1);
        for (int ch = 0; ch < 64; ch++) begin
          coinc_row_noise[ch][k] = rng.range(2, 0) - 1;
          t.set_row(ch, k, g * ch + coinc_row_shift[k] + coinc_row_noise[ch][k], 0);
        end
        t.set_row(64, k, 16 * 16 * 192, 0);
        t.set_row(65, k, 16 * 16 * 192, 0);
      end
      return t;
    endfunction

    // timestamps of each shot, the same for every receive channel
    function void coinc_make_template(int shots, int ts_centre);
      coinc_template.delete();
      for (int s = 0; s < shots; s++) begin
        int x[$];
        repeat (6) x.push_back(ts_centre + int'(8.0 * plant.gauss()));
        coinc_template.push_back(x);
      end
    endfunction

    function void coinc_template_shots(bit long_range, int gap, int n = 0);
      if (n == 0) n = coinc_template.size();
      for (int s = 0; s < n; s++) begin
        bit [31:0] x[$];
        int ts[$] = coinc_template[s % coinc_template.size()];
        for (int ch = 0; ch < 64; ch++)
        foreach (ts[i])
        if (long_range) x.push_back(ev_word_long(0, tag, 7'(ch), 16'(ts[i])));
        else x.push_back(ev_word(0, tag, 7'(ch), 15'(ts[i])));
        for (int ch = 64; ch < 66; ch++)
        for (int i = 0; i < 3; i++)
        if (long_range) x.push_back(ev_word_long(0, tag, 7'(ch), 16'(192 + i)));
        else x.push_back(ev_word(0, tag, 7'(ch), 15'(192 + i)));
        new_shot(x, gap);
      end
    endfunction

    // points of one armed run, each at the temperature of its table row
    task coinc_edge_run(int rows[$], int shots, bit long_range = 0, int gap = 40);
      longint m0 = stream.sent_markers;
      temp.code = 256 * rows[0];
      cycles(4);
      arm();
      sync_shot();
      foreach (rows[i]) coinc_template_shots(long_range, gap, shots);
      for (int i = 1; i < rows.size(); i++) begin
        wait_markers(m0 + 1 + (i - 1) * shots + shots / 2);
        temp.code = 256 * rows[i];
      end
      wait_markers(m0 + 1 + (rows.size() - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
    endtask

    task coinc_edge_setup(int shots);
      coinc_bring_up(shots, 4, 32'h0000_2250);
      load_table(coinc_edge_table());
      coinc_write(coinc_value(1, 0, 3, 0, 1, 1, COINC_EDGE_WINDOW));
    endtask

    // every echo of a first point has the absent lists as its support
    function void coinc_first_support(dv_point p, string what, int lists = 3);
      if (p.state != PT_DONE) return;
      check(p.run_first || !p.has_prev, $sformatf("%s: point %0d has a previous point in the model", what, p.num));
      for (int ch = 0; ch < 64; ch++) begin
        int n = coinc_rec8(p, ch, 7) & 7;
        for (int e = 0; e < n; e++) begin
          bit [31:0] t = coinc_rec32(p, ch, 20 + 12 * e);
          check(t[30:28] == lists && t[31], $sformatf("%s: point %0d channel %0d TIME %08h, support %0d expected",
                                                      what, p.num, ch, t, lists));
        end
      end
    endfunction

    task t_coinc_edges();
      int shots = 16;
      int rows_a[$] = '{1, 2, 3, 4, 5, 6, 7};
      int rows_b[$] = '{8, 9, 10, 11};
      int rows_c[$] = '{12, 13, 14};
      int rearmed;
      int base;
      max_cycles = 3000000;
      reset();
      coinc_edge_setup(shots);
      coinc_make_template(shots, 40 * 32 + 7);
      post_points(24);

      // one run, then disarm and rearm
      coinc_edge_run(rows_a, shots);
      rearmed = model.points.size();
      coinc_write(coinc_value(1, 1, 2, 0, 1, 1, COINC_EDGE_WINDOW));
      coinc_edge_run(rows_b, shots);
      quiesce(200000);
      check_counters(0);
      check(rearmed == rows_a.size() && model.points.size() == rows_a.size() + rows_b.size(),
            $sformatf("coinc_edges: %0d and %0d points, expected %0d and %0d", rearmed, model.points.size() - rearmed,
                      rows_a.size(), rows_b.size()));
      if (model.points.size() != rows_a.size() + rows_b.size()) return;
      coinc_first_support(model.points[0], "coinc_edges");
      coinc_first_support(model.points[rearmed], "coinc_edges after rearming");
      coinc_rules_all();

      // after a reset, PREV alone with NEED = 1 and DROP, so that channel 63 reads the store row of the point before
      base = sb.points_checked;
      reset();
      coinc_edge_setup(shots);
      coinc_write(coinc_value(1, 1, 1, 0, 1, 0, COINC_EDGE_WINDOW));
      post_points(8);
      coinc_edge_run(rows_c, shots);
      quiesce(200000);
      check_counters(0);
      check(model.points.size() == 3, $sformatf("coinc_edges: %0d points after the reset, expected 3",
                                                model.points.size()));
      if (model.points.size() > 0) coinc_first_support(model.points[0], "coinc_edges after reset", 1);
      coinc_rules_all();
      check(sb.points_checked == base + 3, $sformatf("coinc_edges: %0d points delivered after the reset",
                                                     sb.points_checked - base));

      // a point without fine shots and the zoom point after it
      coinc_zoom_short_pair(shots);
      check(model.seen("coinc_first_point") == 4, $sformatf("coinc_edges: %0d first points, expected 4",
                                                             model.seen("coinc_first_point")));
      check(model.seen("coinc_diag_absent_edge") > 0, "coinc_edges: no DIAG record beside channel 0 or 63");
      foreach (coinc_kinds[i]) if (i > 0) begin
        check(model.seen({"coinc_", coinc_kinds[i], "_at_window"}) > 0,
              $sformatf("coinc_edges: no %s difference of exactly 16 WINDOW", coinc_kinds[i]));
        check(model.seen({"coinc_", coinc_kinds[i], "_window_plus_one"}) > 0,
              $sformatf("coinc_edges: no %s difference of 16 WINDOW + 1", coinc_kinds[i]));
      end
      $display("coinc_edges: PREV at 16 WINDOW %0d, at 16 WINDOW + 1 %0d, DIAG %0d and %0d",
               model.seen("coinc_prev_at_window"), model.seen("coinc_prev_window_plus_one"),
               model.seen("coinc_diag_at_window"), model.seen("coinc_diag_window_plus_one"));
    endtask

    // zoom points, the first without a fine shot, whose next point then has no previous point
    task coinc_zoom_short_pair(int shots);
      longint m0;
      int n0 = model.points.size();
      wait_disarmed_idle();
      coinc_write(coinc_value(1, 0, 3, 0, 1, 1, COINC_EDGE_WINDOW));
      write(REG_FRAME_CFG, frame(8, 4));
      zoom_config(1, 4, 4);
      zoom_gate(24, 2047);
      stream.shot_period = 0;
      post_points(4);
      m0 = stream.sent_markers;
      temp.code = 256 * 3;
      arm();
      sync_shot();
      // four shots of 20 cycles to the coarse marker, then four that end inside the pick
      coinc_template_shots(1, 20, 4);
      coinc_template_shots(1, 0, 4);
      coinc_template_shots(1, 2200, 8);
      coinc_template_shots(1, 2200, 8);
      wait_markers(m0 + 1 + 8 + 4);
      temp.code = 256 * 4;
      wait_markers(m0 + 1 + 16 + 4);
      temp.code = 256 * 5;
      wait_markers(m0 + 1 + 2 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters(0);
      check(model.points.size() == n0 + 3, $sformatf("coinc_edges: %0d zoom points, expected 3",
                                                     model.points.size() - n0));
      if (model.points.size() != n0 + 3) return;
      check(model.points[n0].zoom_short && !model.points[n0+1].zoom_short && !model.points[n0+2].zoom_short,
            "coinc_edges: the zoom points are not short, fine, fine");
      check(!model.points[n0+1].has_prev && model.points[n0+2].has_prev,
            "coinc_edges: previous points of the zoom points");
      check(model.seen("coinc_after_zoom_short") > 0, "coinc_edges: no point after a ZOOM_SHORT point");
      coinc_first_support(model.points[n0+1], "coinc_edges after ZOOM_SHORT");
      coinc_rules_all();
    endtask

    task t_coinc_strong();
      int shots = 16;
      int strong_pass = 0;
      int lone_removed = 0;
      max_cycles = 1500000;
      reset();
      coinc_bring_up(shots, 4);
      post_points(6);
      // STRONG 12 in the first two points, the second with NEED above its two lists, and 0 in the last two
      coinc_write(coinc_value(1, 1, 2, 1, 1, 0, 16, 12));
      arm();
      sync_shot();
      for (int i = 0; i < 4; i++) begin
        coinc_wall_scene(i, 0.0005);
        plant.add_surface(20 + 9 * i, 60.0 + 5.0 * i, 10.0);
        coinc_shots(shots, 40);
      end
      wait_point_mid(0, shots);
      coinc_write(coinc_value(1, 1, 3, 1, 0, 0, 16, 12));
      wait_point_mid(1, shots);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 0, 16, 0));
      wait_markers(1 + 3 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters(0);
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      coinc_rules_all();
      if (model.points.size() != 4) return;
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int ch = 20 + 9 * i;
        lrp_plant scene = coinc_scenes[i];
        foreach (p.cands[ch][k]) begin
          dv_echo e = p.cands[ch][k];
          int s = scene.surface_at(ch, coinc_ns(e), COINC_TOL_NS);
          if (e.dropped || s < 0 || scene.surf_span[ch][s] != 1 || scene.surf_photons[ch][s] < 9.0) continue;
          check(e.sig >= 12 && e.support < 2, $sformatf("coinc_strong: point %0d target sig %0d support %0d", i,
                                                        e.sig, e.support));
          if (i < 2) strong_pass += (e.pass && !e.removed);
          else lone_removed += e.removed;
        end
      end
      check(strong_pass == 2, $sformatf("coinc_strong: the strong target passed in %0d of 2 points", strong_pass));
      // with NEED above the lists enabled only strong candidates pass
      for (int ch = 0; ch < 64; ch++)
      foreach (model.points[1].cands[ch][k]) begin
        dv_echo e = model.points[1].cands[ch][k];
        if (!e.dropped) check(e.pass == (e.sig >= 12) && e.support <= 2, $sformatf(
            "coinc_strong: point 1 channel %0d candidate sig %0d support %0d pass %0d with NEED 3 over two lists", ch,
            e.sig, e.support, e.pass));
      end
      check(model.seen("coinc_strong_pass") > 0 && model.seen("coinc_strong_short") > 0,
            "coinc_strong: no candidate passed by STRONG alone or fell short of it");
      check(lone_removed == 2, $sformatf("coinc_strong: the target was removed in %0d of 2 points with STRONG = 0",
                                         lone_removed));
    endtask

    // COINC_CFG written in the middle of a point, in the marker cycle that starts a point and in the point start
    // cycle, with ENABLE toggled from point to point
    task t_coinc_cfg_change();
      int n = 8;
      int shots = 16;
      bit [31:0] v[$];
      bit [31:0] latched[$];
      int on_plan = 0;
      max_cycles = 2000000;
      reset();
      coinc_bring_up(shots, 3);
      post_points(n + 2);
      for (int i = 0; i < n; i++)
      v.push_back(coinc_value(i % 3 != 2, i % 2, 1 + i % 5, i % 2, (i + 1) % 2, i % 3 == 0, 4 + 5 * i, 30 * (i % 4)));
      coinc_write(v[0]);
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        coinc_wall_scene(i);
        coinc_shots(shots, 40);
      end
      // the closing markers of the timed boundaries wait for their planned cycle
      for (int i = 1; i < n; i++) if (i % 3 != 0) coinc_sent[i*shots-1].marker_at = 64'h7fff_ffff_ffff_ffff;
      latched.push_back(v[0]);
      for (int i = 1; i < n; i++) begin
        if (i % 3 == 0) begin
          wait_point_mid(i - 1, shots);
          coinc_write(v[i]);
          latched.push_back(v[i]);
        end else begin
          // the write's access cycle is the marker cycle e (point i) or the point start cycle e + 1 (point i + 1)
          tb_shot close = coinc_sent[i*shots-1];
          longint e;
          int id;
          apb_done_t d;
          wait_markers(i * shots);
          e = stream.last_marker_cycle + 1332 + 700;
          close.marker_at = e;
          id = apb_at(1, REG_COINC_CFG, v[i], (i % 3 == 1) ? e - 1 : e);
          apb_wait(id, d);
          wait_markers(1 + i * shots);
          check(!d.err, $sformatf("coinc_cfg_change: COINC_CFG %08h refused", v[i]));
          if (stream.last_marker_cycle == e && d.cycle == ((i % 3 == 1) ? e : e + 1)) on_plan++;
          latched.push_back((i % 3 == 1) ? v[i] : v[i-1]);
        end
      end
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters(0);
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      check(on_plan == 5, $sformatf("coinc_cfg_change: %0d of 5 writes in their planned cycle", on_plan));
      coinc_rules_all();
      foreach (model.points[i]) begin
        dv_cfg_t c = model.points[i].cfg;
        bit [31:0] x = latched[i];
        check(c.coinc_en == x[0] && c.coinc_drop == x[1] && c.coinc_need == x[4:2] && c.coinc_space == x[5] &&
              c.coinc_prev == x[6] && c.coinc_diag == x[7] && c.coinc_window == x[17:8] &&
              c.coinc_strong == x[31:18], $sformatf("coinc_cfg_change: point %0d latched another COINC_CFG than %08h",
                                                    i, x));
      end
    endtask

    // CNT_COINC_DROP read while points are written back: the count of every point written back is in
    task coinc_watch_counter(ref bit stop, ref int reads);
      while (!stop) begin
        bit [31:0] d;
        longint unsigned lo = 0;
        int last_done = -1;
        foreach (model.points[i]) if (model.points[i].state == PT_DONE) last_done = i;
        for (int i = 0; i <= last_done; i++) lo += model.points[i].coinc_removed;
        apb.read(REG_CNT_COINC_DROP, d);
        check(d >= lo && d <= model.coinc_drops, $sformatf(
              "CNT_COINC_DROP %0d outside %0d (points written back) to %0d (points closed)", d, lo, model.coinc_drops));
        reads++;
        cycles(500);
      end
    endtask

    task t_coinc_backpressure();
      int n = 6;
      int shots = 16;
      bit stop = 0;
      int reads = 0;
      int dropped;
      int delivered;
      longint m0;
      bit [31:0] bad;
      max_cycles = 3000000;
      reset();
      coinc_bring_up(shots, 4, 32'h0000_2250, 8);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      axi.aw_stall = 40;
      axi.w_stall = 40;
      axi.b_stall = 40;
      axi.b_lat_max = 40;
      axi.freeze_period = 9000;
      axi.freeze_len = 3000;
      fork
        coinc_watch_counter(stop, reads);
      join_none

      // stalls and an empty ring: point 2 finds no descriptor
      post_points(2);
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        coinc_wall_scene(i, 0.002);
        coinc_shots(shots, 40);
      end
      wait_point_mid(3, shots);
      post_points(3);
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(400000);
      check_counters(0);
      check(model.drop_count == 1 && sb.points_checked == n - 1, $sformatf(
            "coinc_backpressure: %0d points delivered and %0d dropped, expected %0d and 1", sb.points_checked,
            model.drop_count, n - 1));

      // an error halt: the point at the failing buffer is abandoned, those while halted are dropped
      dropped = model.drop_count;
      delivered = sb.points_checked;
      post_points(1);
      bad = fw.next_buf;
      post_points(2);
      axi.err_lo.push_back(bad);
      axi.err_hi.push_back(bad + 4095);
      model.err_lo.push_back(bad);
      model.err_hi.push_back(bad + 4095);
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int i = 0; i < 5; i++) begin
        coinc_wall_scene(n + i, 0.002);
        coinc_shots(shots, 40);
      end
      wait_markers(m0 + 1 + 3 * shots + shots / 2);
      axi.err_lo.delete();
      axi.err_hi.delete();
      model.err_lo.delete();
      model.err_hi.delete();
      expect_reg(REG_DMA_STATUS, 1, 1, "while halted");
      write(REG_CTRL, 32'h5);
      wait_markers(m0 + 1 + 4 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(400000);
      stop = 1;
      cycles(600);
      check_counters(0);
      check(model.drop_count == dropped + 1, $sformatf("coinc_backpressure: %0d points dropped while halted, expected 1",
                                                       model.drop_count - dropped));
      check(sb.points_checked == delivered + 3, $sformatf(
            "coinc_backpressure: %0d points delivered after the halt, expected 3", sb.points_checked - delivered));
      coinc_rules_all();
      check(reads > 20, $sformatf("coinc_backpressure: CNT_COINC_DROP read only %0d times", reads));
      check(model.coinc_drops > 0, "coinc_backpressure: nothing removed");
      $display("coinc_backpressure: %0d points delivered, %0d dropped, %0d candidates removed, counter read %0d times",
               sb.points_checked, model.drop_count, model.coinc_drops, reads);
    endtask

    // eight candidates in every channel, points back to back, with and without the filter
    task t_coinc_burst();
      int shots = 8;
      int n = 6;
      longint lat[$];
      int eight = 0;
      max_cycles = 1500000;
      reset();
      coinc_bring_up(shots, 4, 32'h0000_2150);
      axi.b_lat_max = 1;
      stream.shot_period = 0;
      post_points(n + 2);
      coinc_write(coinc_value(0, 1, 3, 1, 1, 1, 4));
      arm();
      sync_shot();
      for (int i = 0; i < n; i++)
      for (int s = 0; s < shots; s++) begin
        w.delete();
        for (int ch = 0; ch < 64; ch++)
        for (int k = 0; k < 8; k++) add_echo(ch, 100 + 100 * k + (ch % 3) * (k % 2), 2 + k + ch % 2);
        add_ref();
        shuffle_words();
        // a long gap before each point, so that every point is swept and written alone
        new_shot(w, (s == 0) ? 30000 : 2);
      end
      for (int i = 1; i < n; i++) begin
        wait_point_mid(i - 1, shots);
        coinc_write(coinc_value(i % 2, 1, 3, 1, 1, 1, 4));
      end
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters();
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      coinc_rules_all();
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        for (int ch = 0; ch < 64; ch++) eight += (p.cands[ch].size() == 8);
        lat.push_back(p.last_rec_cycle - p.close_cycle);
        $display("coinc_burst: point %0d filter %0d, last record %0d cycles after the close", i, p.cfg.coinc_en,
                 lat[i]);
      end
      check(eight == 64 * n, $sformatf("coinc_burst: %0d of %0d channels with eight candidates", eight, 64 * n));
      for (int i = 1; i < lat.size(); i += 2)
      check(lat[i] <= lat[i-1] + 64 + 16, $sformatf(
            "coinc_burst: point %0d with the filter %0d cycles after its close, %0d without", i, lat[i], lat[i-1]));
      check(model.coinc_drops > 0, "coinc_burst: nothing removed");
    endtask

    // echo times against the double-precision model, from the design's own candidates
    task t_coinc_accuracy(string test);
      string dir;
      string path;
      string cands;
      int seed;
      int fd;
      int n = 6;
      int shots = 32;
      max_cycles = 4000000;
      if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
      check($value$plusargs("seed=%d", seed), "no +seed on the command line");
      path = $sformatf("%s/%s.%0d.dump", dir, test, seed);
      cands = $sformatf("%s/%s.%0d.cands", dir, test, seed);
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));
      reset();
      coinc_regs = 1;
      coinc_scenes.delete();
      coinc_sent.delete();
      bring_up(frame(shots, 4, 0, 1), gate_reg(24, 1023));
      write(REG_DET_TAPS0, 32'h0402_0100);
      write(REG_DET_TAPS1, 32'h0000_0102);
      write(REG_DET_CFG, 32'h0000_1240);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 3));
      post_points(n, 1);
      coinc_cands_fd = $fopen(cands, "w");
      check(coinc_cands_fd != 0, $sformatf("cannot open %s", cands));
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        coinc_wall_scene(i, 0.0015);
        coinc_shots(shots, 0);
      end
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(400000);
      $fclose(coinc_cands_fd);
      coinc_cands_fd = 0;
      check_counters(0);
      check(sb.points_checked == n && sb.dumps_checked == n, $sformatf("%0d points and %0d dumps checked, expected %0d",
                                                                       sb.points_checked, sb.dumps_checked, n));
      check(coinc_cands_items >= 64 * n, $sformatf("the candidate monitor wrote %0d items, at least %0d expected",
                                                   coinc_cands_items, 64 * n));
      coinc_rules_all();
      if (model.points.size() != n) return;
      fd = $fopen(path, "w");
      check(fd != 0, $sformatf("cannot open the dump file %s", path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        dv_cfg_t c = p.cfg;
        if (p.state != PT_DONE) continue;
        accuracy_put_point(fd, p, $sformatf(
            "coinc enable %0d action %0d need %0d space %0d prev %0d diag %0d window %0d strong %0d first %0d\n",
            c.coinc_en, c.coinc_drop, c.coinc_need, c.coinc_space, c.coinc_prev, c.coinc_diag, c.coinc_window,
            c.coinc_strong, i == 0));
      end
      $fclose(fd);
      $display("coinc_accuracy: %0d points written to %s, candidates in %s", n, path, cands);
    endtask

    // record latency with the filter on, in normal points and in zoom points
    task t_coinc_latency();
      zoom_plan_t z;
      longint m0;
      int shots = 32;
      longint worst = 0;
      max_cycles = 2500000;
      reset();
      scene_surfaces(4, 4, 4.0, 12.0, 0.004);
      coinc_regs = 1;
      bring_up(frame(32, 4), gate_reg(24, 1023));
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      post_points(6);
      run_points(3, 32, 0);
      quiesce();
      check_counters();
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
      $display("coinc_latency: worst %0d cycles (%0.2f us) from the last marker to the last record beat, limit %0d cycles",
               sb.worst_latency, sb.worst_latency * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES);
      check(sb.worst_latency <= LATENCY_LIMIT_CYCLES, $sformatf("coinc_latency: record latency %0d cycles over 25 us",
                                                                sb.worst_latency));

      // zoom points, from the fire of the last shot
      z = zoom_plan(shots, 0, 0, 0, 8, 4, 24);
      reset();
      zoom_plan_bring_up(z);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 6.0, 0.001);
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      post_points(6);
      zoom_keep_windows = 1;
      z.first = zoom_queued.size();
      m0 = stream.sent_markers;
      arm();
      zoom_sync_shot();
      zoom_plant_shots(3 * shots);
      wait_markers(m0 + 1 + 2 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      zoom_keep_windows = 0;
      check_counters(0);
      check(model.points.size() == 3, $sformatf("%0d zoom points, expected 3", model.points.size()));
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int last = z.first + (i + 1) * shots;
        longint lat;
        if (last >= zoom_queued.size() || zoom_queued[last].marker_at == 0 || p.state != PT_DONE) begin
          fail($sformatf("coinc_latency: no fire cycle or no records for zoom point %0d", i));
          continue;
        end
        lat = p.last_rec_cycle - (zoom_queued[last].marker_at - ZOOM_WINDOW);
        if (lat > worst) worst = lat;
      end
      $display("coinc_latency: zoom points, worst %0d cycles (%0.2f us) from the last fire to the last record beat",
               worst, worst * CLK_NS / 1000.0);
      check(worst > 0 && worst <= LATENCY_LIMIT_CYCLES, $sformatf(
            "coinc_latency: zoom records %0d cycles after the last shot, limit %0d (25 us)", worst,
            LATENCY_LIMIT_CYCLES));
      check(model.coinc_drops > 0, "coinc_latency: nothing removed");
      coinc_rules_all();
    endtask

    // a reset while the filter holds channels of a point, with an access and an event waiting for cycle 0
    task t_coinc_reset();
      bit [31:0] one[$];
      int shots = 16;
      max_cycles = 1500000;
      reset();
      coinc_bring_up(shots, 4);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      post_points(4);
      arm();
      sync_shot();
      for (int i = 0; i < 3; i++) begin
        coinc_wall_scene(i);
        coinc_shots(shots, 40);
      end
      // point 1 is swept from its close: the reset lands in the middle of its sweep
      wait_markers(1 + 2 * shots);
      cycles(3000 + rng.range(1000, 0));
      reset_begin(5);
      stream.clear();
      one.push_back(ev_word(0, 8'h00, 7'd3, 15'd4000));
      new_shot(one, 0, 0);
      apb_first_read();
      reset_end();
      cycles(4);
      check(first_read_done && first_read_data == SPEC_ID && !first_read_err &&
            first_read_cycle == out_of_reset_cycle + 1,
            $sformatf("access set up in cycle 0 after reset: done %0d, access in cycle %0d, data %08h PSLVERR %0d",
                      first_read_done, first_read_cycle - out_of_reset_cycle, first_read_data, first_read_err));
      wait_init();
      wait_stream_idle();
      cycles(20);
      expect_reg(REG_CNT_COINC_DROP, 0, '1, "after reset");
      expect_reg(REG_COINC_CFG, COINC_CFG_RESET_VALUE, '1, "after reset");
      expect_reg(REG_CNT_DISARMED, 1, '1, "after reset");
      check(axi.wdone.size() == 0 && axi.b_outstanding == 0, "axi activity right after reset");
      check(sb.points_checked <= 1, $sformatf("%0d points delivered before the reset", sb.points_checked));

      // and the filter works again, the first point without a previous point
      coinc_scenes.delete();
      coinc_sent.delete();
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(shots, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      post_points(4);
      arm();
      sync_shot();
      for (int i = 0; i < 2; i++) begin
        coinc_wall_scene(i);
        coinc_shots(shots, 40);
      end
      wait_markers(1 + shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.points.size() == 2 && model.points[0].run_first && !model.points[1].run_first,
            "coinc_reset: first-point marks after the reset");
      check(model.coinc_drops > 0, "coinc_reset: nothing removed after the reset");
      coinc_rules_all();
    endtask

    // zoom points to 590 m with the filter on
    task t_coinc_zoom();
      zoom_plan_t z;
      int shots = 32;
      int n = 4;
      max_cycles = 2500000;
      z = zoom_plan(shots, 0, 0, 0, 8, 4, 24);
      reset();
      zoom_plan_bring_up(z);
      coinc_regs = 1;
      coinc_write(coinc_value(1, 0, 2, 1, 1, 1, 16));
      post_points(n + 2);
      arm();
      zoom_sync_shot();
      for (int i = 0; i < n; i++) begin
        plant.clear_scene();
        plant.add_wall(0, 30, 120.0 + 0.05 * i, 0.05, 4.0);
        plant.add_wall(20, 63, 575.0 - 0.05 * i, 0.05, 6.0);
        plant.add_wall(10, 50, 330.0, -0.1, 4.0);
        plant.add_surface((5 + 13 * i) % 64, 450.0, 6.0);
        plant.sun(0.0005);
        coinc_scenes.push_back(plant.copy_scene());
        zoom_plant_shots(shots);
      end
      wait_point_mid(1, shots);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters(0);
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      check(model.coinc_drops > 0, "coinc_zoom: nothing removed");
      check(model.seen("zoom_echo_beyond_1023") > 0, "coinc_zoom: no echo beyond time bin 1,023");
      coinc_rules_all();
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int far = 0;
        for (int ch = 0; ch < 64; ch++) foreach (p.reported[ch][k]) far += (p.reported[ch][k].pos >= 1900);
        check(far >= 30, $sformatf("coinc_zoom: point %0d reports %0d echoes beyond 570 m", i, far));
      end
    endtask
