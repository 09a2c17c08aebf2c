    function void coarse_hist(output int h[64], input int coarse_bins[], input int counts[]);
      foreach (h[k]) h[k] = 0;
      foreach (coarse_bins[i]) h[coarse_bins[i]] = counts[i];
    endfunction

    function void pick_case(string name, int coarse_bins[], int counts[], int h_f, bit mode, int n_c, int min_count,
                            bit [15:0] expected);
      int h[64];
      bit [15:0] got;
      coarse_hist(h, coarse_bins, counts);
      got = model.pick_mask(h, h_f, mode, n_c, min_count);
      check(got == expected, $sformatf("model pick, %s: mask %04h, expected %04h", name, got, expected));
    endfunction

    function void fine_case(bit [15:0] mask, bit mode, int gate_lo, int t, int expected);
      int got = model.fine_bin(mask, mode, gate_lo, t);
      string what = $sformatf("time bin %0d (mask %04h, mode %0d, GATE_LO %0d)", t, mask, mode, gate_lo);
      check(got == expected, $sformatf("model: fine bin of %s %0d, expected %0d", what, got, expected));
    endfunction

    function void pick_cases();
      // two surfaces, the second on the first coarse bin of its page
      pick_case("lower edge page", '{10, 40}, '{20, 9}, 0, 0, 8, 4, 16'h0604);
      // a plateau keeps its right bin, the range ends have one neighbour, MIN_COUNT drops bin 20
      pick_case("plateau and range ends", '{0, 1, 5, 6, 20, 63}, '{6, 2, 7, 7, 3, 5}, 0, 0, 8, 4, 16'h8003);
      pick_case("MIN_COUNT lowered", '{0, 1, 5, 6, 20, 63}, '{6, 2, 7, 7, 3, 5}, 0, 0, 8, 3, 16'h8033);
      // four two-page candidates fill the mask, ties go to the earlier bin, the rest are skipped
      pick_case("eight pages", '{4, 12, 20, 28, 36, 44, 52, 60, 62}, '{50, 50, 60, 40, 50, 30, 70, 20, 10}, 0, 0, 8,
                4, 16'h303f);
      // eight candidates on five pages, the ninth is not kept although its page would fit
      pick_case("ninth candidate", '{3, 5, 7, 9, 11, 13, 15, 17, 41}, '{20, 19, 18, 17, 16, 15, 14, 13, 5}, 0, 0, 8,
                4, 16'h001f);
      // a candidate on selected pages adds nothing, and one after a skip still fits
      pick_case("skip and fit", '{7, 16, 24, 33, 40, 5, 46, 58}, '{30, 28, 27, 26, 25, 20, 18, 12}, 0, 0, 8, 4,
                16'h097e);
      // Coates order is 36, 28, 4, 20 (equal products, earlier bin first) and 12 is skipped, by count 28 is
      pick_case("FIRST_PHOTON rank", '{4, 12, 20, 28, 36}, '{20, 12, 10, 8, 9}, 0, 1, 64, 4, 16'h03f3);
      pick_case("MULTI_EVENT rank", '{4, 12, 20, 28, 36}, '{20, 12, 10, 8, 9}, 0, 0, 64, 4, 16'h033f);
      // equal products 8 x 56 and 7 x 64: bin 4 is placed and bin 12 skipped
      pick_case("FIRST_PHOTON tie", '{4, 12, 20, 28, 36}, '{8, 7, 20, 10, 9}, 0, 1, 64, 4, 16'h03f3);
      // the fold bin is no neighbour of coarse bin 0 and enters S, so bin 60 has D = 0 (it would need pages 14, 15)
      pick_case("fold bin and D", '{0, 30, 50, 60}, '{1, 3, 2, 1}, 4, 1, 10, 1, 16'h1081);
      pick_case("no D in MULTI_EVENT", '{0, 30, 50, 60}, '{1, 3, 2, 1}, 0, 0, 10, 1, 16'hd081);
      pick_case("no candidate", '{20, 21}, '{3, 3}, 0, 0, 8, 4, 16'h0000);
    endfunction

    // pages 2, 3, 7, 9 and 10 form the runs {2, 3}, {7} and {9, 10} in segments 0 to 4
    function void page_cases();
      bit [15:0] m = 16'h068c;
      fine_case(m, 0, 0, 261, 5);
      fine_case(m, 0, 0, 384, 128);
      fine_case(m, 0, 0, 1023, 383);
      fine_case(m, 0, 0, 1344, 576);
      fine_case(m, 0, 0, 1407, 639);
      fine_case(m, 0, 0, 650, -1);
      fine_case(m, 1, 0, 650, 256);
      fine_case(m, 0, 0, 1024, -1);
      fine_case(m, 1, 0, 1024, 384);
      fine_case(m, 1, 0, 1408, -1);
      fine_case(m, 1, 0, 100, 0);
      fine_case(m, 1, 0, 255, 0);
      fine_case(m, 1, 270, 265, 0);
      fine_case(m, 1, 270, 300, 44);
      // below the gate on a page that continues a run, the fold bin is in the run's first segment
      fine_case(m, 1, 450, 400, 0);
      fine_case(m, 1, 1300, 1290, 384);
      fine_case(m, 0, 0, 1290, 522);
      fine_case(16'h0000, 1, 0, 300, -1);
    endfunction

    // runs searched apart and fold bins blanked, on a point built by hand
    task run_cases(bit mode);
      dv_point p = new(7);
      lrp_table zero = new();
      int ch = 12;
      foreach (zero.w[i]) zero.w[i] = 0;
      p.cfg = model.decode_cfg();
      p.cfg.mode = mode;
      p.cfg.pileup = 0;
      p.cfg.gate_lo = 0;
      p.cfg.gate_hi = 2047;
      p.cfg.zoom = 1;
      p.zoom = 1;
      p.n_fine = 10;
      p.mask[ch] = 16'h068c;
      p.tbl = zero;
      p.h[ch][255] = 10;
      p.h[ch][256] = 20;
      check(model.time_bin(p, ch, 128) == 384 && model.time_bin(p, ch, 300) == 940 &&
            model.time_bin(p, ch, 639) == 1407 && model.time_bin(p, ch, 640) == -1,
            "model: time bins of the buffer bins");
      model.channel(p, ch);
      check(model.fold_of[0] && !model.fold_of[128] && model.fold_of[256] && model.fold_of[384] &&
            !model.fold_of[512] && model.run_of[639] == 2 && model.run_of[640] == -1,
            "model: runs and fold bins of pages 2, 3, 7, 9, 10");
      check(model.vbin[0] == !mode && model.vbin[128] && model.vbin[256] == !mode && !model.vbin[640],
            $sformatf("model: valid bins, mode %0d", mode));
      if (!mode) begin
        check(p.echoes[ch].size() == 2, $sformatf("model: %0d echoes across two runs, expected 2",
                                                  p.echoes[ch].size()));
        if (p.echoes[ch].size() == 2)
          check(p.echoes[ch][0].pos == 511 && p.echoes[ch][0].bin == 255 && p.echoes[ch][0].time16 == 511 * 512 &&
                p.echoes[ch][1].pos == 896 && p.echoes[ch][1].bin == 256 && p.echoes[ch][1].time16 == 896 * 512,
                "model: echoes at the end of one run and the start of the next");
      end else begin
        check(p.echoes[ch].size() == 1, $sformatf("model: %0d echoes beside a fold bin, expected 1",
                                                  p.echoes[ch].size()));
        if (p.echoes[ch].size() == 1)
          check(p.echoes[ch][0].pos == 511 && p.echoes[ch][0].time16 == 511 * 512, "model: echo beside a fold bin");
      end
      check(p.rec[ch][14] == 10 && p.rec[ch][15] == 0 && p.rec[ch][5] == 0, "model: FINE_SHOTS and flags");
    endtask

    function void zoom_refs(int tag);
      for (int i = 0; i < 3; i++) begin
        model.on_event(ev_word_long(0, 8'(tag), 7'd64, {11'd10, 5'd16}));
        model.on_event(ev_word_long(0, 8'(tag), 7'd65, {11'd10, 5'd16}));
      end
    endfunction

    // events of one shot in cycle c and its marker in cycle m
    function void zoom_shot(int tag, longint c, longint m, int kind);
      model.now = c;
      zoom_refs(tag);
      case (kind)
        // coarse shot with surfaces at 1300 and 2040, a far reference event and one below the gate
        0: begin
          repeat (3) model.on_event(ev_word_long(0, 8'(tag), 7'd3, {11'd1300, 5'd8}));
          repeat (2) model.on_event(ev_word_long(0, 8'(tag), 7'd7, {11'd2040, 5'd0}));
          model.on_event(ev_word_long(0, 8'(tag), 7'd9, {11'd900, 5'd4}));
          model.on_event(ev_word_long(0, 8'(tag), 7'd3, {11'd10, 5'd4}));
          model.on_event(ev_word_long(0, 8'(tag), 7'd64, {11'd1100, 5'd4}));
        end
        // guard shot
        1: repeat (2) model.on_event(ev_word_long(0, 8'(tag), 7'd3, {11'd1300, 5'd8}));
        // fine shot
        2: begin
          repeat (5) model.on_event(ev_word_long(0, 8'(tag), 7'd3, {11'd1300, 5'd8}));
          repeat (3) model.on_event(ev_word_long(0, 8'(tag), 7'd3, {11'd1301, 5'd16}));
          model.on_event(ev_word_long(0, 8'(tag), 7'd3, {11'd1500, 5'd0}));
          repeat (4) model.on_event(ev_word_long(0, 8'(tag), 7'd7, {11'd2040, 5'd0}));
          model.on_event(ev_word_long(0, 8'(tag), 7'd9, {11'd20, 5'd0}));
        end
        default: ;
      endcase
      model.now = m;
      model.on_marker(8'(tag));
    endfunction

    task point_cases();
      dv_point p;
      longint t_c;
      int tag;
      longint c;
      model.reset();
      for (int i = 0; i < 3; i++) begin
        int len = (i == 0) ? 4096 : (i == 1) ? 274432 : 274560;
        mem.write32(32'h1000 + 16 * i, 32'h0010_0000 + 32'h0010_0000 * i);
        mem.write32(32'h1004 + 16 * i, len);
        mem.write32(32'h1008 + 16 * i, 1);
      end
      for (int i = 0; i < TABLE_WORDS; i++) mem.write32(32'h2000 + 4 * i, 0);
      model.now = 1;
      void'(model.apb_write(REG_DMA_BASE, 32'h1000));
      void'(model.apb_write(REG_DMA_SIZE, 16));
      void'(model.apb_write(REG_DESC_HEAD, 3));
      model.table_bufs.push_back(32'h2000);
      model.table_load_done(32'h2000);
      check(!model.apb_write(REG_FRAME_CFG, frame(12, 4)), "model: FRAME_CFG refused");
      check(!model.apb_write(REG_FRAME_GATE, gate_reg(24, 2047)), "model: FRAME_GATE refused");
      check(model.apb_write(REG_ZOOM_CFG, 32'h0003_0701), "model: COARSE_SHOTS 7 above SHOTS / 2 accepted");
      check(!model.apb_write(REG_ZOOM_CFG, 32'h0003_0601), "model: ZOOM_CFG refused");
      check(model.apb_write(REG_FRAME_CFG, frame(11, 4)), "model: SHOTS below 2 COARSE_SHOTS accepted");
      check(!model.apb_write(REG_FRAME_CFG, frame(12, 4)), "model: FRAME_CFG refused");
      check(!model.apb_write(REG_ZOOM_CFG, 32'h0003_0401), "model: ZOOM_CFG refused");
      void'(model.apb_write(REG_CTRL, 1));
      model.apply_arm();
      check(model.apb_write(REG_ZOOM_CFG, 32'h0003_0400), "model: ENABLE cleared while armed");
      check(!model.apb_write(REG_ZOOM_CFG, 32'h0003_0401), "model: ZOOM_CFG without a change of ENABLE refused");

      // point 0 has four coarse shots, guard shots until 1,024 cycles after the coarse marker and six fine shots
      model.now = 100;
      model.on_marker(8'd1);
      c = 100;
      for (int s = 1; s <= 4; s++) begin
        zoom_shot(1 + s, c + 10, c + 500, 0);
        c += 500;
      end
      t_c = c;
      p = model.cur;
      check(p != null && p.zoom && p.picked, "model: no pick at the coarse marker");
      if (p == null) return;
      check(p.mask[3] == 16'h0600 && p.mask[7] == 16'h8000 && p.mask[9] == 16'h00c0 && p.mask[0] == 0,
            $sformatf("model: masks %04h %04h %04h, expected 0600 8000 00c0", p.mask[3], p.mask[7], p.mask[9]));
      check(p.coarse_h[3][41] == 12 && p.coarse_h[7][64] == 8 && p.h[3][41] == 0, "model: coarse histogram");
      // events of the coarse marker's cycle are guard events
      model.now = t_c;
      model.on_event(ev_word_long(0, 8'd6, 7'd3, {11'd1300, 5'd8}));
      zoom_shot(6, t_c + 100, t_c + 500, 1);
      zoom_shot(7, t_c + 510, t_c + PICK_CYCLES, 1);
      check(p.phase == model.PHASE_FINE && p.guard_shot == 6,
            "model: the marker at t_c + PICK_CYCLES is not the guard marker");
      c = t_c + PICK_CYCLES;
      for (int s = 7; s <= 12; s++) begin
        // the events of the previous marker's cycle belong to this shot
        if (s == 11) void'(model.apb_write(REG_FRAME_CFG, frame(12, 4, 0, 1)));
        zoom_shot(1 + s, c, c + 500, 2);
        c += 500;
      end
      check(model.points.size() == 1 && model.points[0] == p, "model: point 0 did not close");
      check(p.n_fine == 6 && !p.zoom_short, $sformatf("model: N_f %0d, expected 6", p.n_fine));
      check(model.cnt[model.CNT_ZOOM_GUARD] == 5, $sformatf("model: CNT_ZOOM_GUARD %0d, expected 5",
                                                           model.cnt[model.CNT_ZOOM_GUARD]));
      check(model.cnt[model.CNT_ZOOM_OUT] == 6, $sformatf("model: CNT_ZOOM_OUT %0d, expected 6",
                                                         model.cnt[model.CNT_ZOOM_OUT]));
      check(model.cnt[model.CNT_GATED] == 14, $sformatf("model: CNT_GATED %0d, expected 14",
                                                        model.cnt[model.CNT_GATED]));
      check(p.h[3][148] == 30 && p.h[3][149] == 18 && p.h[7][120] == 24, "model: fine bins");
      check(p.acc_events[3] == 71 && p.acc_events[7] == 32 && p.acc_events[9] == 4,
            $sformatf("model: health counts %0d %0d %0d, expected 71 32 4", p.acc_events[3], p.acc_events[7],
                      p.acc_events[9]));
      // T and M come from the coarse histogram, 12 in one coarse bin on channel 3 and 4 on channel 9
      check(p.stuck[3] && !p.stuck[9] && p.stuck[0], "model: stuck check from the coarse histogram");
      check(p.echoes[3].size() == 1 && p.echoes[3][0].pos == 1300 && p.echoes[3][0].bin == 148,
            "model: echo of channel 3 at time bin 1300");
      if (p.echoes[3].size() == 1) begin
        int exp_t = 16 * (30 * (1300 * 32 + 8) + 18 * (1301 * 32 + 16)) / 48;
        check(p.echoes[3][0].time16 == exp_t && p.echoes[3][0].sig == 48 &&
              p.echoes[3][0].range16 == exp_t - 16 * (10 * 32 + 16),
              $sformatf("model: echo time16 %0d sig %0d range %0d, expected %0d 48 %0d", p.echoes[3][0].time16,
                        p.echoes[3][0].sig, p.echoes[3][0].range16, exp_t, exp_t - 16 * (10 * 32 + 16)));
      end
      check(p.echoes[7].size() == 1 && p.echoes[7][0].time16 == 2040 * 512, "model: echo of channel 7 at 2040");
      check(p.echoes[9].size() == 0, "model: echo in a channel without fine events");
      check(p.rec[3][14] == 6 && p.rec[3][15] == 0 && p.rec[3][5] == 0 && p.rec[3][7] == 1,
            "model: record of a zoom point");
      check(model.claim_q.size() == 1 && model.claim_q[0] == p, "model: point 0 not claimed");

      // Point 1 (DUMP) starts at the close of point 0. Its markers after the coarse one come too soon for a guard
      // marker, and ARM rises again in the cycle of the closing marker, before the pick can have ended.
      check(model.cur != null && model.cur.cfg.dump && model.cur.zoom, "model: point 1 did not start");
      for (int s = 1; s <= 4; s++) begin
        model.now = c + 10;
        zoom_refs(13 + s);
        if (s == 2) repeat (1030) model.on_event(ev_word_long(0, 8'(13 + s), 7'd20, {11'd50, 5'd1}));
        repeat (3) model.on_event(ev_word_long(0, 8'(13 + s), 7'd3, {11'd1300, 5'd8}));
        model.now = c + 500;
        model.on_marker(8'(13 + s));
        c += 500;
      end
      t_c = c;
      p = model.cur;
      for (int s = 5; s <= 12; s++) begin
        model.now = c + 10;
        zoom_refs(13 + s);
        if (s == 12) begin
          void'(model.apb_write(REG_CTRL, 0));
          model.apply_arm();
          model.now = c + 49;
          void'(model.apb_write(REG_CTRL, 1));
          model.apply_arm();
        end
        model.now = c + 50;
        model.on_marker(8'(13 + s));
        c += 50;
      end
      check(model.points.size() == 2 && model.points[1] == p && p.zoom_short && p.n_fine == 0 && p.cfg.dump,
            "model: point 1 is no ZOOM_SHORT DUMP point");
      check(model.cur == null && model.armed && model.seen("zoom_close_to_sync") == 1,
            "model: a close during the pick with ARM just set must leave ingress in SYNC");
      check(p.state == PT_DROPPED && model.wb_q.size() == 2 && model.wb_q[1].w[3][3:1] == DESC_SHORT,
            "model: a DUMP zoom point needs 274,560 bytes");
      check(p.coarse_sat[20] && p.rec[20][4] == 8'h30 && p.rec[20][5] == 8'h20 && p.rec[3][5] == 8'h20 &&
            p.rec[3][7] == 0 && p.rec[3][14] == 0 && p.echoes[3].size() == 0,
            $sformatf("model: ZOOM_SHORT records, flags %02h%02h and %02h%02h", p.rec[20][5], p.rec[20][4],
                      p.rec[3][5], p.rec[3][4]));
      check(model.cnt[model.CNT_SATURATED] == 7, "model: saturated coarse hits");
      check(model.mask_byte(p, 6) == 0 && model.mask_byte(p, 7) == 0 && p.mask[3] == 16'h0600,
            "model: a ZOOM_SHORT point writes empty masks");

      // point 2 (DUMP) starts at the next marker, with one guard shot and seven fine shots
      model.now = c + 30;
      model.on_event(ev_word_long(0, 8'd26, 7'd3, {11'd1300, 5'd8}));
      model.now = c + 100;
      model.on_marker(8'd26);
      p = model.cur;
      check(p != null && model.cnt[model.CNT_MARKER_DISARMED] == 2 && model.cnt[model.CNT_DISARMED] == 1,
            "model: sync after the close to SYNC");
      c += 100;
      for (int s = 1; s <= 12; s++) begin
        if (s == 12) begin
          void'(model.apb_write(REG_CTRL, 0));
          model.apply_arm();
        end
        zoom_shot(26 + s, c + 10, c + 2000, (s <= 4) ? 0 : 2);
        c += 2000;
      end
      check(model.points.size() == 3 && model.points[2] == p && p.n_fine == 7 && p.guard_shot == 5 &&
            model.cur == null, "model: point 2");
      check(model.point_bytes(p) == 274560 && p.state == PT_CLAIMED && p.buf_addr == 32'h0030_0000,
            "model: point 2 not claimed with the third descriptor");
      check(model.mask_byte(p, 6) == 8'h00 && model.mask_byte(p, 7) == 8'h06 && model.mask_byte(p, 15) == 8'h80,
            "model: mask block bytes");
      check(p.rec[3][14] == 7 && p.rec[3][7] == 1, "model: record of point 2");
      check(model.unmodeled == "", {"model: ", model.unmodeled});
    endtask

    // a surface at 550 m lands near time bin 1,835 in the long-range plant
    function void plant_long_range_case();
      bit [31:0] words[$];
      int n = 0;
      int bad = 0;
      plant.clear_scene();
      plant.long_range = 1;
      plant.add_surface(5, 550.0, 20.0);
      plant.gen_shot(8'd1, words);
      foreach (words[i]) begin
        int t = {words[i][31], words[i][14:5]};
        if (words[i][21:15] != 5) continue;
        n++;
        if (t < 1825 || t > 1845 || words[i][30]) bad++;
      end
      check(n > 0 && bad == 0, $sformatf("plant: %0d events of the surface at 550 m, %0d off time bin 1,835", n, bad));
      plant.long_range = 0;
      plant.clear_scene();
    endfunction

    task model_selftest_zoom();
      plant_long_range_case();
      pick_cases();
      page_cases();
      model.reset();
      void'(model.apb_write(REG_FRAME_CFG, frame(32, 4)));
      run_cases(0);
      run_cases(1);
      point_cases();
    endtask
