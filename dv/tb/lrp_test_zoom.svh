    // long-range zoom points

    // the 4.1 us window of a long-range shot
    localparam int ZOOM_WINDOW = 2186;
    localparam real ZOOM_NS_PER_M = 2.0 / 0.299792458;
    localparam int ZOOM_MASKS_AT = POINT_REC_BYTES + DUMP_BYTES;
    localparam int ZOOM_DUMP_LEN = ZOOM_MASKS_AT + MASK_BLOCK_BYTES;

    typedef struct {
      int shots;
      bit mode;
      bit pileup;
      bit dump;
      int coarse;
      int min_count;
      int gate_lo;
      int gate_hi;
      int echoes;
      int taps[8];
      int k;
      int pulse_width;
      int window;
      int ns_floor;
      // log index of the marker before the first shot
      int first;
      // buffer offset from a 4 KB boundary
      int offset;
    } zoom_plan_t;

    // queued shots and accepted marker cycles, in the same order
    tb_shot zoom_queued[$];
    longint zoom_markers[$];
    // ready-low cycles at each marker
    longint zoom_ready_low;
    longint zoom_low_at[$];
    bit zoom_watching = 0;
    // markers 4.1 us after the fire
    bit zoom_keep_windows = 0;
    // cover-glass photons per receive channel
    real zoom_cover_ns = 2.5;
    real zoom_cover_photons[64];

    // events, shots and markers

    function int zoom_tbin(bit [31:0] w);
      return {w[31], w[14:5]};
    endfunction

    // plant shot with a cover-glass return
    function void zoom_cover_shot(bit [7:0] shot_tag, ref bit [31:0] words[$]);
      real fire = plant.jitter_sigma_ns * plant.gauss();
      bit [31:0] ev[$];
      words.delete();
      for (int ch = 0; ch < 66; ch++) begin
        real t[$];
        real last = -1.0e9;
        plant.channel_arrivals(ch, fire, t);
        if (ch < 64) begin
          int n = plant.poisson(zoom_cover_photons[ch]);
          repeat (n) t.push_back(fire + zoom_cover_ns + plant.pulse_sigma_ns * plant.gauss());
          t.sort();
        end
        foreach (t[i]) begin
          real m;
          int ts;
          if (t[i] < last + plant.dead_time_ns) continue;
          last = t[i];
          m = plant.measured_ns(ch, t[i]);
          if (m < 0.0 || m >= 4096.0) continue;
          ts = int'($floor(m / TDC_LSB_NS));
          if (ts > 65535 || plant.dead[ch]) continue;
          ev.push_back(ev_word_long(1'b0, shot_tag, 7'(ch), 16'(ts)));
          if (plant.first_photon) break;
        end
      end
      ev.sort() with ({item[31], item[14:0], item});
      words = ev;
      plant.fold_shot(shot_tag, words);
      plant.shots++;
    endfunction

    function void zoom_queue_shot(bit [31:0] words[$], int gap = 0);
      new_shot(words, gap);
      zoom_queued.push_back(stream.shots[$]);
    endfunction

    function void zoom_plant_shots(int n, int gap = 0);
      bit glass = 0;
      foreach (zoom_cover_photons[ch]) if (zoom_cover_photons[ch] > 0.0) glass = 1;
      for (int i = 0; i < n; i++) begin
        bit [31:0] x[$];
        if (glass) zoom_cover_shot(tag, x);
        else plant.gen_shot(tag, x);
        zoom_queue_shot(x, gap);
      end
    endfunction

    function void zoom_sync_shot();
      bit [31:0] none[$];
      zoom_queue_shot(none, 4);
    endfunction

    // The marker log is taken at the port, so the phases below follow the specification and not the model.
    task zoom_watch();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && !vif.tdc_ready[0]) zoom_ready_low++;
        if (vif.rst_n && vif.mrk_valid && vif.mrk_ready) begin
          zoom_markers.push_back(vif.cycle);
          zoom_low_at.push_back(zoom_ready_low);
        end
        if (zoom_keep_windows && stream.shots.size() > 0 && stream.gap_loaded && stream.gap_left == 0 &&
            stream.shots[0].marker_at == 0)
          stream.shots[0].marker_at = stream.shot_start + ZOOM_WINDOW;
      end
    endtask

    task zoom_start_watch();
      zoom_queued.delete();
      zoom_markers.delete();
      zoom_low_at.delete();
      zoom_ready_low = 0;
      if (!zoom_watching)
        fork
          zoom_watch();
        join_none
      zoom_watching = 1;
    endtask

    // last guard shot, SHOTS + 1 without a guard marker
    function int zoom_guard_shot(zoom_plan_t z);
      longint tc;
      if (z.first + z.shots >= zoom_markers.size()) return -1;
      tc = zoom_markers[z.first+z.coarse];
      for (int m = z.coarse + 1; m <= z.shots; m++) if (zoom_markers[z.first+m] >= tc + PICK_CYCLES) return m;
      return z.shots + 1;
    endfunction

    function int zoom_fine_shots(zoom_plan_t z);
      int m = zoom_guard_shot(z);
      if (m < 0) return -1;
      return (m > z.shots) ? 0 : z.shots - m;
    endfunction

    // guard events in the gate
    function int zoom_guard_events(zoom_plan_t z);
      int m = zoom_guard_shot(z);
      int n = 0;
      if (m < 0) return -1;
      if (m > z.shots) m = z.shots;
      for (int s = z.coarse + 1; s <= m; s++) begin
        tb_shot x = zoom_queued[z.first+s];
        foreach (x.words[i]) begin
          int t = zoom_tbin(x.words[i]);
          if (x.words[i][21:15] < 64 && t <= z.gate_hi && (z.mode || t >= z.gate_lo)) n++;
        end
      end
      return n;
    endfunction

    // coarse saturation per channel
    function bit [63:0] zoom_coarse_sat(zoom_plan_t z);
      int h[64][65];
      bit [63:0] sat = 0;
      foreach (h[ch, k]) h[ch][k] = 0;
      if (z.first + z.coarse >= zoom_queued.size()) return 0;
      for (int s = 1; s <= z.coarse; s++) begin
        tb_shot x = zoom_queued[z.first+s];
        foreach (x.words[i]) begin
          int ch = x.words[i][21:15];
          int t = zoom_tbin(x.words[i]);
          int k;
          if (ch >= 64 || t > z.gate_hi) continue;
          if (t < z.gate_lo) begin
            if (!z.mode) continue;
            k = 0;
          end else k = 1 + t / 32;
          if (h[ch][k] < 1023) h[ch][k]++;
          if (h[ch][k] == 1023) sat[ch] = 1;
        end
      end
      return sat;
    endfunction

    // channels with n or more folded coarse events
    function int zoom_folded(zoom_plan_t z, int n);
      int fold[64];
      int channels = 0;
      foreach (fold[ch]) fold[ch] = 0;
      if (!z.mode || z.first + z.coarse >= zoom_queued.size()) return 0;
      for (int s = 1; s <= z.coarse; s++) begin
        tb_shot x = zoom_queued[z.first+s];
        foreach (x.words[i]) if (x.words[i][21:15] < 64 && zoom_tbin(x.words[i]) < z.gate_lo) fold[x.words[i][21:15]]++;
      end
      foreach (fold[ch]) if (fold[ch] >= n) channels++;
      return channels;
    endfunction

    // registers

    function bit [31:0] zoom_cfg_word(bit enable, int coarse, int min_count);
      return {6'b0, 10'(min_count), 8'(coarse), 7'b0, enable};
    endfunction

    task zoom_write(bit [11:0] a, bit [31:0] d, bit refused, string what);
      apb_done_t r;
      apb.transfer(1, a, d, r);
      check(r.err == refused, $sformatf("%s: write of %08h to 0x%03h ended with PSLVERR %0d, expected %0d", what, d, a,
                                        r.err, refused));
    endtask

    task zoom_read(bit [11:0] a, output bit [31:0] v, output bit err);
      apb_done_t r;
      apb.transfer(0, a, 0, r);
      v = r.rdata;
      err = r.err;
    endtask

    // FRAME_CFG and ZOOM_CFG, ordered so that each write passes the cross check
    task zoom_pair(bit [31:0] frame_cfg, bit [31:0] zoom_cfg);
      bit [31:0] cur;
      bit err;
      zoom_read(REG_ZOOM_CFG, cur, err);
      if (!cur[0] || frame_cfg[8:0] >= 2 * cur[15:8]) begin
        zoom_write(REG_FRAME_CFG, frame_cfg, 0, "zoom configuration");
        zoom_write(REG_ZOOM_CFG, zoom_cfg, 0, "zoom configuration");
      end else begin
        zoom_write(REG_ZOOM_CFG, zoom_cfg, 0, "zoom configuration");
        zoom_write(REG_FRAME_CFG, frame_cfg, 0, "zoom configuration");
      end
    endtask

    task zoom_apply_plan(zoom_plan_t z);
      bit [31:0] taps0 = 0;
      bit [31:0] taps1 = 0;
      for (int k = 0; k < 4; k++) begin
        taps0[8*k+:8] = 8'(z.taps[k]);
        taps1[8*k+:8] = 8'(z.taps[k+4]);
      end
      zoom_pair(frame(z.shots, z.echoes, z.mode, z.dump) | (32'(z.pileup) << 13),
                zoom_cfg_word(1, z.coarse, z.min_count));
      write(REG_FRAME_GATE, gate_reg(z.gate_lo, z.gate_hi));
      write(REG_DET_TAPS0, taps0);
      write(REG_DET_TAPS1, taps1);
      write(REG_DET_CFG, 32'(z.k) | (32'(z.pulse_width) << 8) | (32'(z.window) << 12));
      write(REG_PILEUP_CFG, z.ns_floor);
    endtask

    function zoom_plan_t zoom_plan(int shots, bit mode, bit pileup, bit dump, int coarse, int min_count, int gate_lo,
                                   int gate_hi = 2047);
      zoom_plan_t z;
      z.shots = shots;
      z.mode = mode;
      z.pileup = pileup;
      z.dump = dump;
      z.coarse = coarse;
      z.min_count = min_count;
      z.gate_lo = gate_lo;
      z.gate_hi = gate_hi;
      z.echoes = 4;
      z.taps = '{0, 1, 2, 4, 2, 1, 0, 0};
      z.k = 80;
      z.pulse_width = 2;
      z.window = 2;
      z.ns_floor = 1;
      z.first = -1;
      z.offset = 0;
      return z;
    endfunction

    // bring-up with ENABLE and 200 kHz shots
    task zoom_plan_bring_up(zoom_plan_t z);
      foreach (zoom_cover_photons[ch]) zoom_cover_photons[ch] = 0.0;
      zoom_bring_up();
      zoom_apply_plan(z);
      zoom_start_watch();
    endtask

    // POINT descriptors with room for the mask block
    task zoom_post(int n, bit dump, int offset = 0);
      repeat (n) begin
        int len = dump ? ZOOM_DUMP_LEN : POINT_REC_BYTES;
        bit [31:0] a = fw.alloc(len + offset) + offset;
        for (int i = 0; i < POINT_REC_BYTES; i += 16) mem.write16(a + i, {4{32'hcccc_cccc}}, '1);
        if (dump) for (int i = 0; i < MASK_BLOCK_BYTES; i += 16) mem.write16(a + ZOOM_MASKS_AT + i, {4{32'hcccc_cccc}}, '1);
        fw.post(a, len, {rng.range(32'hfff_ffff, 0), 4'(DESC_TYPE_POINT)});
      end
    endtask

    // one point in a run of its own
    task zoom_point(zoom_plan_t z, output int first, input int gap = 0);
      longint m0 = stream.sent_markers;
      zoom_apply_plan(z);
      zoom_post(1, z.dump, z.offset);
      first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      zoom_plant_shots(z.shots, gap);
      wait_markers(m0 + 2);
      write(REG_CTRL, 0);
      wait_stream_idle();
    endtask

    // scenes

    // Four surfaces per channel, one in each quarter of lo_m to hi_m and at least gap_m apart. With rising set, the
    // photon level grows with range, so that a first-photon detector still sees the far surfaces.
    function void zoom_spread_scene(real lo_m, real hi_m, real gap_m, real photons_lo, real photons_hi,
                                    real ambient, bit rising = 0);
      real quarter = (hi_m - lo_m) / 4.0;
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        real r = -1.0e9;
        for (int s = 0; s < 4; s++) begin
          real x;
          do x = lo_m + quarter * (s + rng.uniform()); while (x < r + gap_m);
          r = x;
          x = rising ? (s + rng.uniform()) / 4.0 : rng.uniform();
          plant.add_surface(ch, r, photons_lo * $pow(photons_hi / photons_lo, x));
        end
        plant.ambient_per_ns[ch] = ambient * (0.5 + rng.uniform());
      end
    endfunction

    // true round trip of a measured time bin
    function real zoom_true_ns(int ch, real tbin);
      real o = plant.measured_ns(ch, 0.0);
      real g = (plant.measured_ns(ch, 1000.0) - o) / 1000.0;
      return (2.0 * tbin - o) / g;
    endfunction

    function real zoom_meas_tbin(int ch, real true_ns);
      return plant.measured_ns(ch, true_ns) / 2.0;
    endfunction

    // records and dump

    function bit zoom_has_echo(dv_point p, int ch, real tbin, real tol);
      int n = mem.read8(p.buf_addr + 64 * ch + 7) & 7;
      for (int e = 0; e < n && e < 4; e++) begin
        real b = real'(rec_i32(p, ch, 20 + 12 * e)) / 512.0;
        if (b >= tbin - tol && b <= tbin + tol) return 1;
      end
      return 0;
    endfunction

    function bit [15:0] zoom_mask(dv_point p, int ch);
      return {mem.read8(p.buf_addr + ZOOM_MASKS_AT + 2 * ch + 1), mem.read8(p.buf_addr + ZOOM_MASKS_AT + 2 * ch)};
    endfunction

    // echoes at or above a time bin
    function int zoom_far_echoes(dv_point p, int tbin);
      int n = 0;
      for (int ch = 0; ch < 64; ch++)
      for (int e = 0; e < (mem.read8(p.buf_addr + 64 * ch + 7) & 7) && e < 4; e++)
      if (rec_i32(p, ch, 20 + 12 * e) >= 512 * tbin) n++;
      return n;
    endfunction

    // records against the marker log
    function void zoom_check_records(zoom_plan_t z, dv_point p, string what);
      int nf = zoom_fine_shots(z);
      int bad = 0;
      check(nf >= 0, $sformatf("%s: the markers of point %0d were not all seen", what, p.num));
      check(p.zoom && p.n_fine == nf, $sformatf("%s: point %0d is %sa zoom point with N_f = %0d in the model, %0d by its markers",
                                                what, p.num, p.zoom ? "" : "not ", p.n_fine, nf));
      check(p.state == PT_DONE, $sformatf("%s: point %0d was not written back", what, p.num));
      if (nf < 0 || p.state != PT_DONE) return;
      for (int ch = 0; ch < 64; ch++) begin
        int fine = rec_u16(p, ch, 14);
        bit [15:0] flags = rec_u16(p, ch, 4);
        int n = mem.read8(p.buf_addr + 64 * ch + 7);
        if (fine != nf || flags[13] != (nf == 0) || (nf == 0 && n != 0)) begin
          bad++;
          if (bad <= 3)
            fail($sformatf("%s: point %0d channel %0d has FINE_SHOTS %0d, ZOOM_SHORT %0d and %0d echoes, the markers give N_f = %0d",
                           what, p.num, ch, fine, flags[13], n, nf));
        end
      end
      check(bad == 0, $sformatf("%s: %0d records of point %0d disagree with N_f = %0d", what, bad, p.num, nf));
    endfunction

    // guard events against the marker log
    task zoom_check_guard(zoom_plan_t plan[$], output bit [31:0] guard, output bit [31:0] out);
      int exp = 0;
      foreach (plan[i]) exp += zoom_guard_events(plan[i]);
      apb.read(REG_CNT_ZOOM_GUARD, guard);
      apb.read(REG_CNT_ZOOM_OUT, out);
      check(guard == exp, $sformatf("CNT_ZOOM_GUARD %0d, the guard shots seen at the port carry %0d receive events",
                                    guard, exp));
      check(exp > 0, "no receive event fell into a guard shot");
    endtask

    // dump file lines of one zoom point
    function void zoom_put_point(int fd, zoom_plan_t z, dv_point p);
      dv_cfg_t c = p.cfg;
      bit [63:0] sat = p.coarse_sat;
      check(sat == zoom_coarse_sat(z), $sformatf("point %0d: coarse saturation %016h in the model, %016h from the events",
                                                 p.num, sat, zoom_coarse_sat(z)));
      $fwrite(fd, "point %0d\n", p.num);
      $fwrite(fd, "cfg shots %0d mode %0d pileup %0d gate_lo %0d gate_hi %0d echoes %0d taps", c.shots, c.mode,
              c.pileup, c.gate_lo, c.gate_hi, c.echoes);
      foreach (c.taps[k]) $fwrite(fd, " %0d", c.taps[k]);
      $fwrite(fd, " k %0d pulse_width %0d window %0d ns_floor %0d local %0d\n", c.k, c.pulse_width, c.window,
              c.ns_floor, p.local_thr);
      $fwrite(fd, "zoom coarse_shots %0d min_count %0d fine_shots %0d coarse_sat %016h\n", z.coarse, z.min_count,
              zoom_fine_shots(z), sat);
      $fwrite(fd, "mask");
      for (int ch = 0; ch < 64; ch++) $fwrite(fd, " %04h", zoom_mask(p, ch));
      $fwrite(fd, "\n");
      for (int ch = 0; ch < 66; ch++) begin
        $fwrite(fd, "hist %0d", ch);
        for (int b = 0; b < 1024; b++) $fwrite(fd, " %08h", mem.read32(p.buf_addr + 4096 + 4096 * ch + 4 * b));
        $fwrite(fd, "\n");
      end
      for (int ch = 0; ch < 64; ch++) begin
        $fwrite(fd, "rec %0d %0d %0d %0d", ch, rec_u16(p, ch, 4), mem.read8(p.buf_addr + 64 * ch + 7) & 7,
                rec_u16(p, ch, 10));
        for (int e = 0; e < 4; e++)
        $fwrite(fd, " %0d %0d %0d", mem.read32(p.buf_addr + 64 * ch + 20 + 12 * e), rec_u16(p, ch, 24 + 12 * e),
                rec_u16(p, ch, 26 + 12 * e));
        $fwrite(fd, " %0d\n", rec_u16(p, ch, 14));
      end
      $fwrite(fd, "end\n");
    endfunction

    // model point in close order
    function dv_point zoom_model_point(int index);
      if (index >= model.points.size()) return null;
      return model.points[index];
    endfunction

    function void zoom_check_cfg(zoom_plan_t z, dv_point p, string what);
      check(p.cfg.shots == z.shots && p.cfg.mode == z.mode && p.cfg.pileup == z.pileup && p.cfg.dump == z.dump &&
            p.cfg.gate_lo == z.gate_lo && p.cfg.gate_hi == z.gate_hi && p.cfg.ns_floor == z.ns_floor,
            $sformatf("%s: point %0d latched another configuration than the one written (gate %0d to %0d)", what,
                      p.num, p.cfg.gate_lo, p.cfg.gate_hi));
    endfunction

    task zoom_files(string test, output string dump_path, output string lanes_path);
      string dir;
      int seed;
      if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
      check($value$plusargs("seed=%d", seed), "no +seed on the command line");
      dump_path = $sformatf("%s/%s.%0d.dump", dir, test, seed);
      lanes_path = $sformatf("%s/%s.%0d.lanes", dir, test, seed);
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));
    endtask

    task zoom_write_dump(string path, zoom_plan_t plan[$], string test);
      int fd = $fopen(path, "w");
      int written = 0;
      check(fd != 0, $sformatf("cannot open the dump file %s", path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        if (p == null || p.state != PT_DONE || !p.cfg.dump) continue;
        zoom_put_point(fd, plan[i], p);
        written++;
      end
      $fclose(fd);
      check(written == plan.size(), $sformatf("%s: %0d of %0d points written to %s", test, written, plan.size(), path));
      $display("%s: %0d zoom points written to %s", test, written, path);
    endtask

    // tests

    task t_zoom_long_range(string test);
      zoom_plan_t plan[$];
      string dump_path;
      string lanes_path;
      bit [31:0] guard;
      bit [31:0] out;
      int far_me = 0;
      int far_fp = 0;
      int end_me = 0;
      int end_fp = 0;
      real ambient[5] = '{0.0005, 0.002, 0.0003, 0.0002, 0.0005};
      zoom_plan_t z;
      int first;
      max_cycles = 3000000;
      zoom_files(test, dump_path, lanes_path);

      // two MULTI_EVENT points, one with its buffer 64 bytes below a 4 KB boundary, and three FIRST_PHOTON points
      z = zoom_plan(32, 0, 0, 1, 8, 4, 24);
      z.taps = '{0, 0, 0, 1, 0, 0, 0, 0};
      plan.push_back(z);
      z = zoom_plan(64, 0, 0, 1, 12, 3, 0);
      z.offset = 4032;
      z.window = 3;
      z.pulse_width = 3;
      plan.push_back(z);
      z = zoom_plan(64, 1, 1, 1, 16, 2, 24);
      z.k = 112;
      plan.push_back(z);
      z = zoom_plan(48, 1, 0, 1, 8, 2, 24, 1900);
      z.taps = '{0, 0, 3, 5, 3, 0, 0, 0};
      plan.push_back(z);
      z = zoom_plan(128, 1, 1, 1, 32, 2, 64);
      z.taps = '{1, 2, 3, 4, 4, 3, 2, 1};
      z.ns_floor = 4;
      z.k = 112;
      plan.push_back(z);

      reset();
      zoom_plan_bring_up(plan[0]);
      foreach (plan[i]) begin
        if (plan[i].mode) zoom_spread_scene(20.0, 590.0, 12.0, 0.05, 3.0, ambient[i], 1);
        else zoom_spread_scene(20.0, 590.0, 12.0, 0.5, 4.0, ambient[i]);
        plant.first_photon = plan[i].mode;
        zoom_point(plan[i], first);
        plan[i].first = first;
      end
      quiesce(400000);
      check_counters(0);
      check(sb.points_checked == plan.size() && sb.dumps_checked == plan.size(),
            $sformatf("%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked,
                      plan.size()));
      zoom_check_guard(plan, guard, out);
      check(out > 0, "no fine event was counted out");

      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        int nf = zoom_fine_shots(plan[i]);
        if (p == null) continue;
        zoom_check_cfg(plan[i], p, test);
        zoom_check_records(plan[i], p, test);
        check(nf == plan[i].shots - plan[i].coarse - 1, $sformatf(
              "%s: point %0d has N_f = %0d, expected one guard shot at 200 kHz", test, p.num, nf));
        if (plan[i].mode) begin
          far_fp += zoom_far_echoes(p, 1024);
          end_fp += zoom_far_echoes(p, 1834);
        end else begin
          far_me += zoom_far_echoes(p, 1024);
          end_me += zoom_far_echoes(p, 1834);
        end
      end
      $display("%s: echoes beyond 307 m: %0d MULTI_EVENT, %0d FIRST_PHOTON; beyond 550 m: %0d and %0d", test, far_me,
               far_fp, end_me, end_fp);
      check(far_me >= 160 && far_fp >= 160 && end_me >= 8 && end_fp >= 8, $sformatf(
            "%s: too few echoes beyond 307 m (%0d MULTI_EVENT, %0d FIRST_PHOTON) or beyond 550 m (%0d and %0d)", test,
            far_me, far_fp, end_me, end_fp));
      zoom_write_dump(dump_path, plan, test);
    endtask

    task t_zoom_close_surfaces();
      zoom_plan_t plan[$];
      real tbin[2][64][2];
      int found[2] = '{0, 0};
      int apart[6] = '{0, 0, 0, 0, 0, 0};
      int own_page = 0;
      int first;
      max_cycles = 900000;
      plan.push_back(zoom_plan(48, 0, 0, 1, 16, 1, 24));
      plan.push_back(zoom_plan(64, 1, 1, 1, 24, 1, 24));
      reset();
      zoom_plan_bring_up(plan[0]);

      // the weaker surface 1 to 5 coarse bins ahead of the stronger one, both at the middle of a coarse bin
      foreach (plan[i]) begin
        plant.clear_scene();
        for (int ch = 0; ch < 64; ch++) begin
          int d = 1 + (ch + i) % 5;
          int k = rng.range(57, 1);
          real faint = plan[i].mode ? 0.5 : 0.7;
          real bright = plan[i].mode ? 3.0 : 4.0;
          tbin[i][ch][0] = 32.0 * k + 16.0;
          tbin[i][ch][1] = 32.0 * (k + d) + 16.0;
          plant.add_surface(ch, zoom_true_ns(ch, tbin[i][ch][0]) / ZOOM_NS_PER_M, faint);
          plant.add_surface(ch, zoom_true_ns(ch, tbin[i][ch][1]) / ZOOM_NS_PER_M, bright);
          plant.ambient_per_ns[ch] = 0.0001;
        end
        plant.first_photon = plan[i].mode;
        zoom_point(plan[i], first);
        plan[i].first = first;
      end
      quiesce(400000);
      check_counters(0);
      check(sb.points_checked == plan.size(), $sformatf("%0d points delivered, expected %0d", sb.points_checked,
                                                        plan.size()));

      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        if (p == null) continue;
        zoom_check_records(plan[i], p, "zoom_close_surfaces");
        // The pages of both surfaces are always placed. In FIRST_PHOTON mode the fold bin leaves only the upper block
        // of a lone page for the background, which may hold the stronger echo, so a few weaker echoes may stay below
        // the threshold there.
        for (int ch = 0; ch < 64; ch++) begin
          bit [15:0] m = zoom_mask(p, ch);
          bit a = zoom_has_echo(p, ch, tbin[i][ch][0], 2.0);
          bit b = zoom_has_echo(p, ch, tbin[i][ch][1], 2.0);
          int d = int'(tbin[i][ch][1] - tbin[i][ch][0]) / 32;
          bit pages = m[int'(tbin[i][ch][0]) / 128] && m[int'(tbin[i][ch][1]) / 128];
          int ka = int'(tbin[i][ch][0]) / 32;
          int kb = int'(tbin[i][ch][1]) / 32;
          // the weaker surface needs a page of its own, which the pages of the stronger one do not give
          if (ka / 4 != kb / 4 && !(kb % 4 == 0 && ka / 4 == kb / 4 - 1)) own_page++;
          if (a && b) begin
            found[i]++;
            apart[d]++;
          end
          if (!pages || !b || (!a && !plan[i].mode))
            fail($sformatf("zoom_close_surfaces: point %0d channel %0d, surfaces at time bins %0.0f and %0.0f (%0d coarse bins apart, mask %04h): weaker %s, stronger %s",
                           p.num, ch, tbin[i][ch][0], tbin[i][ch][1], d, m, a ? "reported" : "missing",
                           b ? "reported" : "missing"));
        end
      end
      $display("zoom_close_surfaces: both surfaces reported in %0d MULTI_EVENT and %0d FIRST_PHOTON channels; pairs 1 to 5 coarse bins apart: %0d %0d %0d %0d %0d; %0d weaker surfaces on a page of their own",
               found[0], found[1], apart[1], apart[2], apart[3], apart[4], apart[5], own_page);
      check(found[1] >= 60, $sformatf("zoom_close_surfaces: both surfaces reported in only %0d FIRST_PHOTON channels",
                                      found[1]));
      check(own_page >= 32, $sformatf("zoom_close_surfaces: only %0d weaker surfaces needed a page of their own",
                                      own_page));
      for (int d = 1; d <= 5; d++)
      check(apart[d] >= 20, $sformatf("zoom_close_surfaces: only %0d channels with both surfaces %0d coarse bins apart",
                                      apart[d], d));
    endtask

    task t_zoom_enable_rule();
      bit [31:0] v;
      bit [31:0] st;
      bit err;
      zoom_plan_t z;
      int first_zoom;
      dv_point p;
      max_cycles = 1200000;
      reset();
      zoom_start_watch();
      scene_surfaces(1, 2, 3.0, 10.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));

      // while disarmed and idle ENABLE changes both ways
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 6, 3), 0, "ENABLE set while disarmed");
      zoom_read(REG_ZOOM_CFG, v, err);
      check(!err && v == zoom_cfg_word(1, 6, 3), $sformatf("ZOOM_CFG reads %08h after ENABLE was set", v));
      zoom_write(REG_FRAME_CFG, frame(10, 4), 1, "SHOTS below 2 COARSE_SHOTS with ENABLE set");
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 3, 3), 1, "COARSE_SHOTS of 3");
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 9, 3), 1, "COARSE_SHOTS above SHOTS / 2");
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(0, 8, 4), 0, "ENABLE cleared while disarmed");
      zoom_read(REG_ZOOM_CFG, v, err);
      check(!err && v == zoom_cfg_word(0, 8, 4), $sformatf("ZOOM_CFG reads %08h after ENABLE was cleared", v));

      // refused while armed in SYNC, and a write that keeps ENABLE goes through
      post_points(4);
      write(REG_CTRL, 1);
      cycles(8);
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 4, 2), 1, "ENABLE set while armed in SYNC");
      zoom_read(REG_ZOOM_CFG, v, err);
      check(v == zoom_cfg_word(0, 8, 4), $sformatf("ZOOM_CFG reads %08h after a refused write, expected %08h", v,
                                                   zoom_cfg_word(0, 8, 4)));
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(0, 6, 5), 0, "COARSE_SHOTS while armed, ENABLE kept");

      // a point without zoom, some of its events with flag1 set
      zoom_sync_shot();
      for (int s = 0; s < 16; s++) begin
        bit [31:0] x[$];
        plant.gen_shot(tag, x);
        foreach (x[i]) if (x[i][21:15] % 8 == 3) x[i][31] = 1;
        zoom_queue_shot(x, 300);
      end
      wait_markers(1 + 5);
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 6, 5), 1, "ENABLE set while a point runs");
      write(REG_CTRL, 0);
      cycles(4);
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 6, 5), 1, "ENABLE set after ARM was cleared, a point open");
      wait_stream_idle();

      // ingress idle, a context still in use
      do apb.read(REG_STATUS, st); while (st[0]);
      check(st[11:8] != 0, $sformatf("STATUS %08h: no context in use right after the close", st));
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 6, 5), 1, "ENABLE set with a context in use");
      apb.read(REG_STATUS, st);
      check(st[11:8] != 0, $sformatf("STATUS %08h: the context was released before the write was checked", st));
      zoom_read(REG_ZOOM_CFG, v, err);
      check(v == zoom_cfg_word(0, 6, 5), $sformatf("ZOOM_CFG reads %08h, expected %08h", v, zoom_cfg_word(0, 6, 5)));
      quiesce();

      // switch to zoom when disarmed and idle, rearm and range to 590 m
      apb.read(REG_STATUS, st);
      check(st[0] == 0 && st[11:8] == 0, $sformatf("STATUS %08h when idle", st));
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(1, 6, 5), 0, "ENABLE set when disarmed and idle");
      z = zoom_plan(16, 0, 0, 0, 4, 3, 24);
      zoom_apply_plan(z);
      plant.long_range = 1;
      zoom_regs = 1;
      shot_rate(200.0);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 4.0, 0.0005);
      // a surface at 3.0 us, which a block that read bit 31 as flag1 would put at 143 m
      for (int ch = 0; ch < 64; ch += 4) begin
        plant.surf_ns[ch][0] = 60.0 * ZOOM_NS_PER_M;
        plant.surf_ns[ch][2] = 3000.0;
        plant.surf_ns[ch][3] = 560.0 * ZOOM_NS_PER_M;
      end
      post_points(3);
      first_zoom = model.points.size();
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      zoom_plant_shots(2 * z.shots);
      wait_markers(stream.sent_markers + z.shots / 2);
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(0, 4, 3), 1, "ENABLE cleared while zoom points run");
      wait_markers(1 + 16 + 1 + z.shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      zoom_read(REG_ZOOM_CFG, v, err);
      check(v[0], $sformatf("ZOOM_CFG %08h lost ENABLE after a refused write", v));

      // and back to points without zoom, flag1 again without effect
      zoom_write(REG_ZOOM_CFG, zoom_cfg_word(0, 4, 3), 0, "ENABLE cleared when disarmed and idle");
      plant.long_range = 0;
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      stream.shot_period = 1332;
      scene_surfaces(1, 2, 3.0, 10.0);
      post_points(1);
      arm();
      zoom_sync_shot();
      for (int s = 0; s < 16; s++) begin
        bit [31:0] x[$];
        plant.gen_shot(tag, x);
        foreach (x[i]) if (x[i][21:15] % 8 == 3) x[i][31] = 1;
        zoom_queue_shot(x, 300);
      end
      wait_markers(stream.sent_markers + 2);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      check(model.points.size() == 4, $sformatf("model closed %0d points, expected 4", model.points.size()));
      if (model.points.size() != 4) return;

      // the zoom points range beyond 307 m and see the surface at 3.0 us where it is
      for (int i = 0; i < 2; i++) begin
        zoom_plan_t zi = z;
        int at_3us = 0;
        int ghosts = 0;
        p = model.points[first_zoom+i];
        zi.first = z.first + i * z.shots;
        zoom_check_records(zi, p, "zoom_enable_rule");
        for (int ch = 0; ch < 64; ch += 4) begin
          real b = zoom_meas_tbin(ch, 3000.0);
          if (zoom_has_echo(p, ch, b, 2.0)) at_3us++;
          if (zoom_has_echo(p, ch, b - 1024.0, 4.0)) ghosts++;
        end
        check(at_3us >= 15 && ghosts == 0, $sformatf(
              "zoom_enable_rule: zoom point %0d has the surface at 3.0 us in %0d of 16 channels and %0d ghosts at 143 m",
              p.num, at_3us, ghosts));
        check(zoom_far_echoes(p, 1024) >= 64, $sformatf("zoom_enable_rule: zoom point %0d has %0d echoes beyond 307 m",
                                                        p.num, zoom_far_echoes(p, 1024)));
      end
      foreach (model.points[i]) begin
        int fine = rec_u16(model.points[i], 0, 14);
        check((i == 1 || i == 2) == (fine != 0), $sformatf("zoom_enable_rule: point %0d has FINE_SHOTS %0d", i, fine));
      end
      $display("zoom_enable_rule: ENABLE refused in SYNC, in RUN, after the disarm and with a context in use; zoom points %0d and %0d ranged",
               first_zoom, first_zoom + 1);
    endtask

    task t_zoom_range_ends();
      zoom_plan_t plan[$];
      real tb[2][64][3];
      int reported[2] = '{0, 0};
      int planted[2] = '{0, 0};
      int edge_pages = 0;
      int first;
      max_cycles = 1000000;
      plan.push_back(zoom_plan(32, 0, 0, 1, 8, 3, 0));
      plan.push_back(zoom_plan(128, 1, 1, 1, 32, 2, 0));
      reset();
      zoom_plan_bring_up(plan[0]);

      // surfaces at coarse bins 0 and 63, at time bins 0 and 2047, and on the edges of pages 13 to 15
      foreach (plan[i]) begin
        plant.clear_scene();
        for (int ch = 0; ch < 64; ch++) begin
          real photons[3] = '{3.0, 3.0, 3.0};
          if (plan[i].mode) photons = '{0.3, 1.0, 2.0};
          case (ch % 4)
            0: begin
              real first = 4.0 + rng.range(24, 0);
              tb[i][ch] = '{first, 32.0 * 63 + 2 + rng.range(27, 0), 32.0 * 57 + 16};
            end
            1: tb[i][ch] = '{0.5, 32.0 * 60 + 16, 2047.4};
            2: tb[i][ch] = '{32.0 * 3 + 16, 32.0 * 59 + 16, 32.0 * 63 + 16};
            default: tb[i][ch] = '{16.0, 32.0 * 56 + 16, 32.0 * 62 + 16};
          endcase
          for (int s = 0; s < 3; s++) begin
            real t = zoom_true_ns(ch, tb[i][ch][s]);
            if (t < 0.0) t = 0.0;
            plant.add_surface(ch, t / ZOOM_NS_PER_M, photons[s]);
          end
          plant.ambient_per_ns[ch] = plan[i].mode ? 0.0001 : 0.0003;
        end
        plant.first_photon = plan[i].mode;
        zoom_point(plan[i], first);
        plan[i].first = first;
      end
      quiesce(400000);
      check_counters(0);
      check(sb.points_checked == plan.size() && sb.dumps_checked == plan.size(),
            $sformatf("%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked,
                      plan.size()));

      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        if (p == null) continue;
        zoom_check_records(plan[i], p, "zoom_range_ends");
        for (int ch = 0; ch < 64; ch++) begin
          bit [15:0] m = zoom_mask(p, ch);
          for (int s = 0; s < 3; s++) begin
            real b = tb[i][ch][s];
            int page = int'($floor(b)) / 128;
            bit ok = zoom_has_echo(p, ch, b, 2.5) && m[page];
            planted[i]++;
            if (ok) reported[i]++;
            else if (!plan[i].mode)
              fail($sformatf("zoom_range_ends: point %0d channel %0d surface at time bin %0.1f: %s, mask %04h", p.num,
                             ch, b, zoom_has_echo(p, ch, b, 2.5) ? "reported" : "missing", m));
          end
          if (m[0] && m[15]) edge_pages++;
        end
      end
      $display("zoom_range_ends: surfaces reported %0d of %0d (MULTI_EVENT) and %0d of %0d (FIRST_PHOTON), %0d masks with pages 0 and 15",
               reported[0], planted[0], reported[1], planted[1], edge_pages);
      check(reported[0] == planted[0], "zoom_range_ends: a MULTI_EVENT surface at a range end was not reported");
      check(reported[1] >= planted[1] * 3 / 4, $sformatf(
            "zoom_range_ends: only %0d of %0d FIRST_PHOTON surfaces reported", reported[1], planted[1]));
      check(edge_pages >= 32, $sformatf("zoom_range_ends: only %0d masks hold both pages 0 and 15", edge_pages));
    endtask

    // bright sun, a strong cover-glass return and a far surface, and in every fourth channel an echo on a page edge
    int zoom_edge_page[64];

    function void zoom_fp_scene(real ambient, real glass);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        real r = 20.0;
        zoom_edge_page[ch] = -1;
        zoom_cover_photons[ch] = glass * (0.8 + 0.4 * rng.uniform());
        if (ch % 4 == 0) begin
          zoom_edge_page[ch] = rng.range(7, 2);
          plant.add_surface(ch, zoom_true_ns(ch, 128.0 * zoom_edge_page[ch]) / ZOOM_NS_PER_M, 1.0);
        end
        while (plant.n_surf[ch] < 3) begin
          r = r + 20.0 + 140.0 * rng.uniform();
          plant.add_surface(ch, r, 0.05 + 0.25 * rng.uniform());
        end
        r = 500.0 + 50.0 * rng.uniform();
        plant.add_surface(ch, r, 1.5 + 1.5 * rng.uniform());
        plant.ambient_per_ns[ch] = ambient;
      end
    endfunction

    task t_zoom_first_photon(string test);
      zoom_plan_t plan[$];
      int edge_page[4][64];
      real far_tbin[4][64];
      real ambient[4] = '{0.0002, 0.0008, 0.002, 0.004};
      real glass[4] = '{0.4, 0.6, 0.5, 0.7};
      string dump_path;
      string lanes_path;
      bit [31:0] guard;
      bit [31:0] out;
      int edges_ok = 0;
      int edges = 0;
      int far_ok = 0;
      int far_n = 0;
      int floor_hits = 0;
      zoom_plan_t z;
      int first;
      max_cycles = 4000000;
      zoom_files(test, dump_path, lanes_path);
      // a single detection under the dim sky of the first point would fill a fourth echo slot
      z = zoom_plan(128, 1, 1, 1, 32, 2, 24);
      z.ns_floor = 2;
      z.echoes = 3;
      plan.push_back(z);
      z = zoom_plan(96, 1, 1, 1, 16, 2, 24);
      z.ns_floor = 4;
      plan.push_back(z);
      z = zoom_plan(64, 1, 1, 1, 8, 2, 8);
      plan.push_back(z);
      z = zoom_plan(128, 1, 1, 1, 24, 3, 24);
      z.ns_floor = 8;
      z.taps = '{0, 0, 3, 5, 3, 0, 0, 0};
      plan.push_back(z);
      foreach (plan[i]) plan[i].k = 128;

      reset();
      plant.first_photon = 1;
      zoom_plan_bring_up(plan[0]);
      lane_bins_channels = 0;
      lane_bins_fd = $fopen(lanes_path, "w");
      check(lane_bins_fd != 0, $sformatf("cannot open the lane file %s", lanes_path));
      foreach (plan[i]) begin
        zoom_fp_scene(ambient[i], glass[i]);
        edge_page[i] = zoom_edge_page;
        for (int ch = 0; ch < 64; ch++) far_tbin[i][ch] = zoom_meas_tbin(ch, plant.surf_ns[ch][3]);
        zoom_point(plan[i], first);
        plan[i].first = first;
      end
      quiesce(400000);
      if (lane_bins_fd != 0) $fclose(lane_bins_fd);
      lane_bins_fd = 0;
      check_counters(0);
      check(sb.points_checked == plan.size() && sb.dumps_checked == plan.size(),
            $sformatf("%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked,
                      plan.size()));
      check(lane_bins_channels == 64 * plan.size(), $sformatf(
            "the lane monitor wrote %0d channels, expected %0d (lrp_pileup_mon.sv must be built in)",
            lane_bins_channels, 64 * plan.size()));
      zoom_check_guard(plan, guard, out);

      foreach (plan[i]) begin
        dv_point p = zoom_model_point(i);
        if (p == null) continue;
        zoom_check_cfg(plan[i], p, test);
        zoom_check_records(plan[i], p, test);
        check(zoom_folded(plan[i], plan[i].coarse / 8) >= 56, $sformatf(
              "%s: point %0d, the cover glass reached the coarse fold bin of only %0d channels", test, p.num,
              zoom_folded(plan[i], plan[i].coarse / 8)));
        for (int ch = 0; ch < 64; ch++) begin
          bit [15:0] m = zoom_mask(p, ch);
          bit [15:0] flags = rec_u16(p, ch, 4);
          if (flags[11]) floor_hits++;
          if (i != 0) continue;
          // an echo across two consecutive pages keeps both, and its first bin on the upper page is no fold bin
          if (edge_page[i][ch] >= 0) begin
            int q = edge_page[i][ch];
            edges++;
            if (m[q-1] && m[q] && zoom_has_echo(p, ch, 128.0 * q, 2.0)) edges_ok++;
            else
              $display("%s: point %0d channel %0d echo at the edge of pages %0d and %0d: mask %04h, %s", test, p.num,
                       ch, q - 1, q, m, zoom_has_echo(p, ch, 128.0 * q, 2.0) ? "reported" : "missing");
          end else begin
            far_n++;
            if (zoom_has_echo(p, ch, far_tbin[i][ch], 2.0) && m[int'($floor(far_tbin[i][ch])) / 128]) far_ok++;
          end
        end
      end
      $display("%s: page-edge echoes %0d of %0d, far surfaces beyond 500 m behind the cover glass %0d of %0d, FLOOR_HIT in %0d records",
               test, edges_ok, edges, far_ok, far_n, floor_hits);
      check(edges_ok >= edges - 2 && edges == 16, $sformatf("%s: only %0d of %0d echoes on a page edge kept both pages",
                                                             test, edges_ok, edges));
      check(far_ok >= far_n * 85 / 100, $sformatf("%s: only %0d of %0d far surfaces reported behind the cover glass",
                                                  test, far_ok, far_n));
      check(floor_hits > 0, $sformatf("%s: the bright sun took no channel to the floor", test));
      zoom_write_dump(dump_path, plan, test);
    endtask

    task t_zoom_short();
      zoom_plan_t plan[$];
      zoom_plan_t z;
      bit [31:0] guard;
      bit [31:0] out;
      bit [31:0] overrun;
      longint held;
      // fine shots of the four points, with the pick running at the close, the guard marker closing, one and three
      int want[4] = '{0, 0, 1, 3};
      max_cycles = 600000;
      z = zoom_plan(8, 0, 0, 1, 4, 3, 24);
      reset();
      zoom_plan_bring_up(z);
      stream.shot_period = 0;
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 4.0, 0.0005);
      zoom_post(4, 1);
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      // Short shots throughout, the four after the coarse marker of the first point with ambient light alone, so that
      // its last shot waits for the pick. Then a late closing marker, a late seventh marker, and shots of 4.1 us.
      zoom_plant_shots(4, 20);
      plant.clear_scene();
      foreach (plant.ambient_per_ns[ch]) plant.ambient_per_ns[ch] = 0.0005;
      zoom_plant_shots(4, 0);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 4.0, 0.0005);
      zoom_plant_shots(7, 20);
      zoom_plant_shots(1, 1400);
      zoom_plant_shots(6, 20);
      zoom_plant_shots(1, 1400);
      zoom_plant_shots(1, 20);
      zoom_plant_shots(8, 2200);
      wait_markers(1 + 3 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters(0);
      check(sb.points_checked == 4 && sb.dumps_checked == 4, $sformatf("%0d points and %0d dumps checked, expected 4",
                                                                       sb.points_checked, sb.dumps_checked));
      for (int i = 0; i < 4; i++) begin
        zoom_plan_t zi = z;
        zi.first = z.first + 8 * i;
        plan.push_back(zi);
      end
      zoom_check_guard(plan, guard, out);
      apb.read(REG_CNT_OVERRUN, overrun);
      check(overrun > 0, "zoom_short: no overrun counted");
      // ready low through most of the last shot of the first point, which waits for the pick to end
      held = (z.first + 8 < zoom_low_at.size()) ? zoom_low_at[z.first+8] - zoom_low_at[z.first+7] : 0;
      check(held >= 100, $sformatf("zoom_short: ready low for %0d cycles in the last shot of the first point", held));
      check(model.points.size() == 4, $sformatf("model closed %0d points, expected 4", model.points.size()));
      if (model.points.size() != 4) return;
      foreach (plan[i]) begin
        dv_point p = model.points[i];
        int nf = zoom_fine_shots(plan[i]);
        int masks = 0;
        int counts = 0;
        check(nf == want[i], $sformatf("zoom_short: point %0d has N_f = %0d by its markers, the test needs %0d", i, nf,
                                       want[i]));
        zoom_check_records(plan[i], p, "zoom_short");
        if (p.state != PT_DONE) continue;
        for (int ch = 0; ch < 64; ch++) begin
          if (zoom_mask(p, ch) != 0) masks++;
          for (int b = 0; b < 1024; b++) if (mem.read32(p.buf_addr + 4096 + 4096 * ch + 4 * b) != 0) counts++;
        end
        if (nf == 0)
          check(masks == 0 && counts == 0, $sformatf(
                "zoom_short: ZOOM_SHORT point %0d dumped %0d nonzero masks and %0d nonzero receive bins", i, masks, counts));
        else check(masks > 0, $sformatf("zoom_short: point %0d with N_f = %0d dumped no page mask", i, nf));
      end
      $display("zoom_short: N_f of the four points %0d %0d %0d %0d, CNT_ZOOM_GUARD %0d, CNT_OVERRUN %0d, ready low for %0d cycles in the last shot of the first point",
               zoom_fine_shots(plan[0]), zoom_fine_shots(plan[1]), zoom_fine_shots(plan[2]), zoom_fine_shots(plan[3]),
               guard, overrun, held);
    endtask

    task t_zoom_reset();
      zoom_plan_t z;
      apb_req_t r;
      apb_done_t d;
      bit [31:0] one[$];
      bit [31:0] none[$];
      longint tc;
      longint low_at;
      longint c0;
      int points0;
      max_cycles = 900000;
      z = zoom_plan(16, 0, 0, 0, 4, 3, 24);
      reset();
      zoom_plan_bring_up(z);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 4.0, 0.0005);
      zoom_post(4, 0);
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      zoom_plant_shots(2 * z.shots);

      // the block resets two cycles after the pin falls, between the coarse marker of point 1 and the pick's end
      wait_markers(1 + z.shots + z.coarse);
      tc = stream.last_marker_cycle;
      cycles(rng.range(420, 20));
      points0 = sb.points_checked;
      stream.clear();
      stream.shot_period = 0;
      stream.share_pct = 100;
      rst_count = 7;
      // a marker with an event of the next shot and an APB read of ZOOM_CFG from the block's cycle 0
      one.push_back(ev_word_long(1'b0, 8'h00, 7'd3, 16'd40000));
      new_shot(none, 2);
      new_shot(one, 0, 0);
      while (vif.rst_n) @(posedge vif.clk);
      low_at = vif.cycle;
      while (!vif.rst_n) @(posedge vif.clk);
      c0 = vif.cycle;
      r.id = apb.next_id++;
      r.write = 0;
      r.addr = REG_ZOOM_CFG;
      r.data = 0;
      r.at_cycle = c0 + 2;
      apb.q.push_back(r);
      while (!apb.results.exists(r.id)) @(posedge vif.clk);
      d = apb.results[r.id];
      apb.results.delete(r.id);
      $display("zoom_reset: coarse marker in cycle %0d, pin low from %0d, block in reset from %0d; %0d points written before",
               tc, low_at, low_at + 2, points0);
      check(low_at + 2 > tc && low_at + 2 <= tc + 520, $sformatf(
            "zoom_reset: the block reset in cycle %0d, not within the pick that began after cycle %0d", low_at + 2, tc));
      check(d.cycle == c0 + 3 && !d.err && d.rdata == zoom_cfg_word(0, 8, 4), $sformatf(
            "zoom_reset: ZOOM_CFG read with setup in cycle 0: %08h PSLVERR %0d completed %0d cycles after the pin rose, expected %08h",
            d.rdata, d.err, d.cycle - c0, zoom_cfg_word(0, 8, 4)));

      // reset values, and the transfers of cycle 0 taken once the initial clear has ended
      wait_init();
      wait_stream_idle();
      cycles(20);
      for (int i = 0; i < 15; i++) begin
        int exp = (i == model.CNT_DISARMED || i == model.CNT_MARKER_DISARMED) ? 1 : 0;
        expect_reg(12'(REG_CNT_ACCEPTED + 4 * i), exp, '1, "after a reset in the pick");
      end
      expect_reg(REG_ZOOM_CFG, zoom_cfg_word(0, 8, 4), '1, "after a reset in the pick");
      expect_reg(REG_FRAME_GATE, 32'h03ff_0000, '1, "after a reset in the pick");
      expect_reg(REG_STATUS, 32'h0000_3004, 32'h0000_3f7f, "after a reset in the pick");
      expect_reg(REG_DESC_TAIL, 0);
      expect_reg(REG_INT_STATUS, 0);

      // the block ranges in zoom points again
      stream.share_pct = 50;
      zoom_plan_bring_up(z);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 4.0, 0.0005);
      post_points(3);
      points0 = sb.points_checked;
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      zoom_plant_shots(2 * z.shots);
      wait_markers(stream.sent_markers + z.shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      check(sb.points_checked == points0 + 2, $sformatf("zoom_reset: %0d points delivered after the reset, expected 2",
                                                        sb.points_checked - points0));
      check(model.points.size() == 2, $sformatf("zoom_reset: model closed %0d points after the reset", model.points.size()));
      for (int i = 0; i < model.points.size() && i < 2; i++) begin
        zoom_plan_t zi = z;
        zi.first = z.first + i * z.shots;
        zoom_check_records(zi, model.points[i], "zoom_reset");
        check(zoom_fine_shots(zi) == z.shots - z.coarse - 1, $sformatf("zoom_reset: point %0d has N_f = %0d", i,
                                                                      zoom_fine_shots(zi)));
      end
    endtask

    task t_zoom_throughput();
      int n = 5328;
      int shots = 32;
      zoom_plan_t plan[$];
      zoom_plan_t z;
      bit [31:0] c[15];
      bit [31:0] guard;
      bit [31:0] out;
      longint counted;
      real pct;
      max_cycles = 600000;
      z = zoom_plan(shots, 0, 0, 0, 8, 4, 0);
      reset();
      zoom_plan_bring_up(z);
      post_points(4);
      stream.idle_pct = 0;
      stream.shot_period = 0;
      stream.sparse_lanes = 0;
      stream.share_pct = 100;
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      // four events per cycle spread over all 66 channels and the whole 16-bit timestamp
      for (int s = 0; s < 3 * shots; s++) begin
        bit [31:0] x[$];
        for (int i = 0; i < n; i++) begin
          bit [6:0] ch = 7'(rng.range(65, 0));
          x.push_back(ev_word_long(1'b0, tag, ch, 16'(rng.range(65535, 0))));
        end
        zoom_queue_shot(x, 0);
        if (s == 2 * shots + 2) begin
          wait_markers(1 + 2 * shots + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      pct = 100.0 * real'(stream.ready_cycles) / real'(stream.busy_cycles);
      $display("zoom_throughput: ready on %0d of %0d busy cycles (%0.3f%%), %0d events sent", stream.ready_cycles,
               stream.busy_cycles, pct, stream.sent_events);
      check(pct >= 99.5, $sformatf("zoom_throughput: ready high on %0.3f%% of cycles, below 99.5%%", pct));
      quiesce(150000);
      check_counters(0);
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
      for (int i = 0; i < 3; i++) begin
        zoom_plan_t zi = z;
        zi.first = z.first + i * shots;
        plan.push_back(zi);
        check(zoom_fine_shots(zi) > 0, $sformatf("zoom_throughput: point %0d had no fine shot", i));
        if (i < model.points.size()) zoom_check_records(zi, model.points[i], "zoom_throughput");
      end
      zoom_check_guard(plan, guard, out);

      // every event sent is accumulated or counted once
      for (int i = 0; i < 15; i++) apb.read(12'(REG_CNT_ACCEPTED + 4 * i), c[i]);
      counted = longint'(c[0]) + c[1] + c[2] + c[3] + c[4] + c[5] + c[13] + c[14];
      $display("zoom_throughput: accepted %0d, gated %0d, disarmed %0d, guard %0d, out %0d, saturated %0d", c[0], c[4],
               c[5], c[13], c[14], c[6]);
      check(counted == stream.sent_events, $sformatf(
            "zoom_throughput: %0d events sent, %0d accumulated or counted", stream.sent_events, counted));
      check(out > 0, "zoom_throughput: no fine event was counted out");
    endtask

    task t_zoom_latency();
      zoom_plan_t z;
      int shots = 32;
      longint worst = 0;
      longint worst_window = 1 << 30;
      max_cycles = 1200000;
      z = zoom_plan(shots, 0, 0, 0, 8, 4, 24);
      reset();
      zoom_plan_bring_up(z);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 6.0, 0.001);
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      post_points(6);
      zoom_keep_windows = 1;
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      zoom_plant_shots(4 * shots);
      wait_markers(1 + 3 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      zoom_keep_windows = 0;
      check_counters(0);
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));

      // from the fire of each point's last shot to the last record beat in memory
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        zoom_plan_t zi = z;
        int last = z.first + (i + 1) * shots;
        longint fire;
        longint lat;
        int echoes = 0;
        zi.first = z.first + i * shots;
        zoom_check_records(zi, p, "zoom_latency");
        if (last >= zoom_markers.size() || zoom_queued[last].marker_at == 0 || p.state != PT_DONE) begin
          fail($sformatf("zoom_latency: no fire cycle or no records for point %0d", i));
          continue;
        end
        fire = zoom_queued[last].marker_at - ZOOM_WINDOW;
        lat = p.last_rec_cycle - fire;
        if (lat > worst) worst = lat;
        if (zoom_markers[last] - fire < worst_window) worst_window = zoom_markers[last] - fire;
        for (int ch = 0; ch < 64; ch++) echoes += mem.read8(p.buf_addr + 64 * ch + 7) & 7;
        $display("zoom_latency: point %0d, last shot fired in cycle %0d, closed %0d cycles later, last record %0d cycles (%0.2f us) after the fire, %0d echoes",
                 i, fire, zoom_markers[last] - fire, lat, lat * CLK_NS / 1000.0, echoes);
        check(echoes >= 224, $sformatf("zoom_latency: point %0d has only %0d echoes", i, echoes));
      end
      check(worst_window >= ZOOM_WINDOW, $sformatf("zoom_latency: a closing marker came %0d cycles after its fire",
                                                   worst_window));
      check(worst > 0 && worst <= LATENCY_LIMIT_CYCLES, $sformatf(
            "zoom_latency: records %0d cycles (%0.2f us) after the last shot, limit %0d (25 us)", worst,
            worst * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES));
    endtask

    // calibration over temperature in zoom points

    localparam int ZOOM_CAL_TEMPS = 50;
    localparam int ZOOM_CAL_SURFACES = 4;
    localparam real ZOOM_CAL_NEAR_M = 20.0;
    localparam real ZOOM_CAL_FAR_M = 590.0;
    localparam real ZOOM_CAL_GAP_M = 20.0;

    task t_zoom_cal();
      zoom_plan_t z;
      int codes[ZOOM_CAL_TEMPS];
      real truth[ZOOM_CAL_TEMPS][64][ZOOM_CAL_SURFACES];
      real x0 = (cal_accuracy_temp_c(0) - 25.0) / 100.0;
      real x1 = (cal_accuracy_temp_c(CAL_ACCURACY_TOP_CODE) - 25.0) / 100.0;
      int base;
      longint m0;
      real sum[64];
      int count[64];
      real mean[64];
      int far_echoes = 0;
      int long_echoes = 0;
      int weak_echoes = 0;
      int drift_points = 0;
      int seen = 0;
      int worst = 0;
      int min_nf = 1 << 30;
      real all_sum = 0.0;
      int all_n = 0;
      max_cycles = 20000000;
      reset();

      // factory run at every breakpoint in points without zoom, as for the other calibration tests
      plant.smooth_drift(x0, x1, CAL_SWEEP_OFFSET_PP_NS, CAL_SWEEP_GAIN_PP, CAL_SWEEP_REF_PP_NS);
      for (int ch = 0; ch < 64; ch++) cal_accuracy_photons[ch] = 2.5 + 1.5 * rng.uniform();
      cal_accuracy_factory("zoom_cal", CAL_SWEEP_FACTORY_CTRL);

      // zoom points with the detection settings of the factory runs, which are the reset values
      z = zoom_plan(CAL_ACCURACY_SHOTS, 0, 0, 0, 8, 4, 24);
      z.taps = '{0, 0, 0, 1, 0, 0, 0, 0};
      zoom_start_watch();
      zoom_config(1, z.coarse, z.min_count);
      zoom_apply_plan(z);
      write(REG_CAL_CTRL, CAL_SWEEP_RUN_CTRL);
      foreach (zoom_cover_photons[ch]) zoom_cover_photons[ch] = 0.0;
      foreach (codes[j]) codes[j] = rng.range(CAL_ACCURACY_TOP_CODE, 0);
      post_points(ZOOM_CAL_TEMPS);
      base = model.next_num;
      cal_accuracy_set_temp(codes[0]);
      // Shots follow each other back to back to keep the run short, so the pick spans several guard shots.
      stream.shot_period = 0;
      stream.idle_pct = 0;
      cycles(20);
      m0 = stream.sent_markers;
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      for (int j = 0; j < ZOOM_CAL_TEMPS; j++) begin
        real span = ZOOM_CAL_FAR_M - ZOOM_CAL_NEAR_M - (ZOOM_CAL_SURFACES - 1) * ZOOM_CAL_GAP_M;
        plant.temp_c = cal_accuracy_temp_c(codes[j]);
        plant.clear_scene();
        for (int ch = 0; ch < 64; ch++) begin
          real r[$];
          repeat (ZOOM_CAL_SURFACES) r.push_back(span * rng.uniform());
          r.sort();
          foreach (r[s]) begin
            truth[j][ch][s] = (ZOOM_CAL_NEAR_M + r[s] + s * ZOOM_CAL_GAP_M) * ZOOM_NS_PER_M;
            plant.add_surface(ch, truth[j][ch][s] / ZOOM_NS_PER_M, cal_accuracy_photons[ch]);
          end
          plant.ambient_per_ns[ch] = 0.0005;
        end
        zoom_plant_shots(CAL_ACCURACY_SHOTS);
      end
      for (int j = 1; j < ZOOM_CAL_TEMPS; j++) begin
        wait_markers(m0 + 1 + (j - 1) * CAL_ACCURACY_SHOTS + CAL_ACCURACY_SHOTS / 2);
        temp.code = codes[j];
      end
      wait_markers(m0 + 1 + (ZOOM_CAL_TEMPS - 1) * CAL_ACCURACY_SHOTS + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      check(sb.points_checked == 16 * CAL_ACCURACY_FACTORY_POINTS + ZOOM_CAL_TEMPS, $sformatf(
            "%0d points delivered, expected %0d", sb.points_checked, 16 * CAL_ACCURACY_FACTORY_POINTS + ZOOM_CAL_TEMPS));

      // bias of every echo with SIGNAL >= 200 against the nearest surface
      foreach (sum[ch]) begin
        sum[ch] = 0.0;
        count[ch] = 0;
      end
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        zoom_plan_t zi = z;
        int j = p.num - base;
        int nf;
        if (j < 0 || j >= ZOOM_CAL_TEMPS) continue;
        seen++;
        zi.first = z.first + j * CAL_ACCURACY_SHOTS;
        nf = zoom_fine_shots(zi);
        if (nf < min_nf) min_nf = nf;
        zoom_check_records(zi, p, "zoom_cal");
        check(p.temp == codes[j] && !p.temp_clamped && !p.ref_lost && p.cfg.track && p.cfg.track_shift == 4 &&
              p.cfg.track_margin == 16'h0100, $sformatf(
              "zoom_cal: point %0d has code %0d (clamped %0d, reference lost %0d, TRACK %0d/%0d/%0d), the plant ran at %0d",
              p.num, p.temp, p.temp_clamped, p.ref_lost, p.cfg.track, p.cfg.track_shift, p.cfg.track_margin, codes[j]));
        if (p.drift) drift_points++;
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
            for (int s = 1; s < ZOOM_CAL_SURFACES; s++) begin
              real b = ps - 1000.0 * truth[j][ch][s];
              if (b * b < bias * bias) bias = b;
            end
            if (bias > 2000.0 || bias < -2000.0) far_echoes++;
            if (ps > 2048000.0) long_echoes++;
            sum[ch] += bias;
            count[ch]++;
            all_sum += bias;
            all_n++;
          end
        end
      end
      check(seen == ZOOM_CAL_TEMPS, $sformatf("zoom_cal: %0d ranging points in the model", seen));
      check(min_nf > 0, "zoom_cal: a ranging point had no fine shot");
      check(far_echoes == 0, $sformatf("zoom_cal: %0d echoes of SIGNAL >= %0d lie over 2 ns from every surface",
                                       far_echoes, CAL_ACCURACY_MIN_SIGNAL));
      check(drift_points == 0, $sformatf("zoom_cal: %0d points with DRIFT", drift_points));
      for (int ch = 0; ch < 64; ch++) begin
        mean[ch] = (count[ch] > 0) ? sum[ch] / count[ch] : 0.0;
        if (mean[ch] * mean[ch] > mean[worst] * mean[worst]) worst = ch;
        if ($test$plusargs("dbg_cal"))
          $display("zoom_cal: channel %2d mean bias %7.2f ps over %0d echoes", ch, mean[ch], count[ch]);
      end
      $display("zoom_cal: %0d ranging points at random codes, N_f at least %0d, %0d echoes with SIGNAL >= %0d (%0d beyond 307 m), %0d weaker left out",
               ZOOM_CAL_TEMPS, min_nf, all_n, CAL_ACCURACY_MIN_SIGNAL, long_echoes, weak_echoes);
      $display("zoom_cal: all echoes mean %0.2f ps; worst channel %0d, mean bias %0.2f ps over %0d echoes, limit +-%0.0f ps",
               all_sum / ((all_n > 0) ? all_n : 1), worst, mean[worst], count[worst], CAL_ACCURACY_LIMIT_PS);
      check(long_echoes >= all_n / 4, $sformatf("zoom_cal: only %0d of %0d echoes beyond 307 m", long_echoes, all_n));
      for (int ch = 0; ch < 64; ch++) begin
        check(count[ch] >= ZOOM_CAL_TEMPS * ZOOM_CAL_SURFACES / 2, $sformatf(
              "zoom_cal: channel %0d has only %0d echoes with SIGNAL >= %0d", ch, count[ch], CAL_ACCURACY_MIN_SIGNAL));
        check(mean[ch] <= CAL_ACCURACY_LIMIT_PS && mean[ch] >= -CAL_ACCURACY_LIMIT_PS, $sformatf(
              "zoom_cal: channel %0d mean bias %0.2f ps over %0d echoes, outside +-%0.0f ps", ch, mean[ch], count[ch],
              CAL_ACCURACY_LIMIT_PS));
      end
    endtask
