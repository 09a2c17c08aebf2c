    // Cartesian transform

    localparam int XYZ_REC = LONG_RECORD_BYTES;
    localparam int XYZ_R = LONG_POINT_REC_BYTES;
    localparam int XYZ_DUMP_LEN = XYZ_R + DUMP_BYTES;
    localparam int XYZ_ZOOM_DUMP_LEN = XYZ_DUMP_LEN + MASK_BLOCK_BYTES;
    localparam bit [31:0] XYZ_FILL = 32'hcccc_cccc;

    // scan angle at every accepted marker, by cycle
    bit [15:0] xyz_angle_at[longint];
    // accepted marker cycles in order, for points without zoom
    longint xyz_markers[$];
    // last beat of every record burst, by address
    longint xyz_wlast_at[bit [31:0]];
    bit [31:0] xyz_aw_q[$];
    bit xyz_watching = 0;
    lrp_xyz_model_pkg::lrp_angle_table xyz_table;
    // closing shot of every point of xyz_mixed
    tb_shot xyz_closing[$];

    task xyz_watch();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.mrk_valid && vif.mrk_ready) begin
          xyz_angle_at[vif.cycle] = vif.scan_angle;
          xyz_markers.push_back(vif.cycle);
        end
        // write data follows the order of the write addresses
        if (!vif.rst_n) xyz_aw_q.delete();
        else begin
          if (vif.awvalid && vif.awready) xyz_aw_q.push_back(vif.awaddr);
          if (vif.wvalid && vif.wready && vif.wlast && xyz_aw_q.size() > 0)
            xyz_wlast_at[xyz_aw_q.pop_front()] = vif.cycle;
        end
      end
    endtask

    task xyz_start_watch();
      xyz_angle_at.delete();
      xyz_markers.delete();
      xyz_wlast_at.delete();
      if (!xyz_watching)
        fork
          xyz_watch();
        join_none
      xyz_watching = 1;
    endtask

    // the scan angle of a point, written from the specification apart from the model
    function bit [15:0] xyz_alpha(bit [15:0] a_start, bit [15:0] a_close);
      bit [15:0] diff;
      diff = a_close - a_start;
      return a_start + 16'($signed(diff) >>> 1);
    endfunction

    function bit [15:0] xyz_angle(longint cycle);
      if (!xyz_angle_at.exists(cycle)) begin
        fail($sformatf("no scan angle logged for the marker of cycle %0d", cycle));
        return 0;
      end
      return xyz_angle_at[cycle];
    endfunction

    // firmware

    task xyz_enable(bit on);
      write(REG_XYZ_CFG, 32'(on));
      check(model.regs[REG_XYZ_CFG] == 32'(on), $sformatf("XYZ_CFG %0d refused", on));
    endtask

    // an ANGLE descriptor, waited for until its table is ready to swap in
    task xyz_load(lrp_xyz_model_pkg::lrp_angle_table t);
      xyz_table = t;
      load_angle(t);
    endtask

    // elevations in all four quadrants, offsets that put the azimuth on and near its quadrant edges
    function lrp_xyz_model_pkg::lrp_angle_table xyz_spread_table();
      lrp_xyz_model_pkg::lrp_angle_table t;
      bit [15:0] edges[8] = '{16'h0000, 16'h2000, 16'h1fff, 16'h4000, 16'h8000, 16'hc000, 16'hdfff, 16'he000};
      t = new();
      for (int c = 0; c < 64; c++) begin
        t.eps[c] = 16'(c * 1024 + rng.range(1023, 0));
        t.delta[c] = (c % 4 == 0) ? edges[(c / 4) % 8] : 16'(rng.u32());
      end
      t.eps[5] = 16'h4000;
      t.eps[6] = 16'hc000;
      return t;
    endfunction

    // POINT descriptors of n bytes at an offset from a 4 KB boundary, filled so that stale bytes show, and with
    // a filled guard of 4 KB behind the buffer
    task xyz_post(int n, int len, int offset = 0);
      repeat (n) begin
        bit [31:0] a;
        a = fw.alloc(len + offset + 4096) + offset;
        for (int i = 0; i < XYZ_R; i += 16) mem.write16(a + i, {4{XYZ_FILL}}, '1);
        for (int i = 0; i < 4096; i += 16) mem.write16(a + len + i, {4{XYZ_FILL}}, '1);
        if (len >= XYZ_ZOOM_DUMP_LEN)
          for (int i = 0; i < MASK_BLOCK_BYTES; i += 16) mem.write16(a + XYZ_DUMP_LEN + i, {4{XYZ_FILL}}, '1);
        fw.post(a, len, {rng.range(32'hfff_ffff, 0), 4'(DESC_TYPE_POINT)});
      end
    endtask

    // nothing written behind the buffer
    function void xyz_check_guard(dv_point p, int len, string what);
      int bad = 0;
      for (int i = 0; i < 4096; i += 4) if (mem.read32(p.buf_addr + len + i) != XYZ_FILL) bad++;
      check(bad == 0, $sformatf("%s: point %0d wrote %0d words behind its buffer of %0d bytes", what, p.num, bad,
                                len));
    endfunction

    // records

    function bit [31:0] xyz_word(dv_point p, int ch, int at, bit long_rec = 1);
      return mem.read32(p.buf_addr + (long_rec ? XYZ_REC : RECORD_BYTES) * ch + at);
    endfunction

    function int xyz_count(dv_point p, int ch, bit long_rec = 1);
      bit [31:0] w;
      w = xyz_word(p, ch, 4, long_rec);
      return w[26:24];
    endfunction

    // A long record against the transform of its own ranges: coordinates and SCAN in the slots of the echoes,
    // zero in the others. A null table asks for NO_ANGLE. Returns the number of coordinates checked.
    function int xyz_check_record(dv_point p, int ch, lrp_xyz_model_pkg::lrp_angle_table t, bit [15:0] alpha, int swaps, string what);
      bit [31:0] head;
      bit [15:0] flags;
      int n;
      int bad = 0;
      int checked = 0;
      head = xyz_word(p, ch, 4);
      flags = head[15:0];
      n = head[26:24];
      if (head[23:16] != ch || xyz_word(p, ch, 0) != p.num) bad++;
      if (flags[15] != (t == null)) bad++;
      for (int i = 0; i < 4; i++) begin
        bit [31:0] got[4];
        bit [31:0] exp[4];
        for (int k = 0; k < 4; k++) got[k] = xyz_word(p, ch, 64 + 16 * i + 4 * k);
        foreach (exp[k]) exp[k] = 0;
        if (i < n) begin
          if (t == null) exp[3] = {7'b0, 1'b1, 8'b0, alpha};
          else begin
            int x;
            int y;
            int z;
            longint range16;
            range16 = $signed(xyz_word(p, ch, 16 + 12 * i));
            lrp_xyz_model_pkg::xyz_transform(range16, t.eps[ch], t.delta[ch], alpha, x, y, z);
            exp[0] = x;
            exp[1] = y;
            exp[2] = z;
            exp[3] = {8'b0, 8'(swaps), alpha};
            checked++;
          end
        end
        if (got[0] != exp[0] || got[1] != exp[1] || got[2] != exp[2] || got[3] != exp[3]) begin
          bad++;
          if (bad <= 2)
            fail($sformatf("%s: point %0d channel %0d slot %0d of %0d: X Y Z SCAN %08h %08h %08h %08h, expected %08h %08h %08h %08h",
                           what, p.num, ch, i, n, got[0], got[1], got[2], got[3], exp[0], exp[1], exp[2], exp[3]));
        end
      end
      check(bad == 0, $sformatf("%s: point %0d channel %0d: long record wrong (flags %04h, %0d echoes)", what, p.num,
                                ch, flags, n));
      return checked;
    endfunction

    // every record of a point, returning the coordinates checked
    function int xyz_check_point(dv_point p, lrp_xyz_model_pkg::lrp_angle_table t, bit [15:0] alpha, int swaps, string what);
      int checked = 0;
      check(p.state == PT_DONE, $sformatf("%s: point %0d was not written back", what, p.num));
      if (p.state != PT_DONE) return 0;
      for (int ch = 0; ch < 64; ch++) checked += xyz_check_record(p, ch, t, alpha, swaps, what);
      return checked;
    endfunction

    // a point of 64-byte records: each at w0 + 64 c, without NO_ANGLE, and the space of long records behind
    // them untouched
    function void xyz_check_short_layout(dv_point p, string what);
      int bad = 0;
      for (int ch = 0; ch < 64; ch++) begin
        bit [31:0] head;
        head = xyz_word(p, ch, 4, 0);
        if (xyz_word(p, ch, 0, 0) != p.num || head[23:16] != ch || head[15]) bad++;
      end
      for (int i = POINT_REC_BYTES; i < XYZ_R; i += 4) if (mem.read32(p.buf_addr + i) != XYZ_FILL) bad++;
      check(bad == 0, $sformatf("%s: point %0d with XYZ_CFG.ENABLE clear: %0d records or words out of place", what,
                                p.num, bad));
    endfunction

    // the last record beat of a point, as seen at the ports
    function longint xyz_last_beat(dv_point p, bit long_rec = 1);
      longint last = -1;
      int stride = long_rec ? XYZ_REC : RECORD_BYTES;
      for (int ch = 0; ch < 64; ch++)
      for (int half = 0; half < stride / RECORD_BYTES; half++) begin
        bit [31:0] a;
        a = p.buf_addr + stride * ch + RECORD_BYTES * half;
        if (!xyz_wlast_at.exists(a)) begin
          fail($sformatf("point %0d: no record burst seen at 0x%08h", p.num, a));
          continue;
        end
        if (xyz_wlast_at[a] > last) last = xyz_wlast_at[a];
      end
      return last;
    endfunction

    function int xyz_echoes(dv_point p);
      int n = 0;
      for (int ch = 0; ch < 64; ch++) n += xyz_count(p, ch);
      return n;
    endfunction

    // bring-up with the scanner turning, a table loaded and the transform on
    task xyz_bring_up(real step, bit [15:0] start);
      plant.start_scanner(vif);
      plant.scanner.set_angle(start);
      plant.scanner.set_step(step);
      xyz_start_watch();
      xyz_load(xyz_spread_table());
      xyz_enable(1);
    endtask

    // zoom points

    task t_xyz_zoom();
      zoom_plan_t z;
      bit [31:0] none[$];
      int shots = 24;
      int npoints = 4;
      // guard shot by point: the first fine-less shot after the coarse marker, the fourth, none (ZOOM_SHORT) and
      // the first again
      int guard[4];
      int checked = 0;
      int moved = 0;
      max_cycles = 1600000;
      z = zoom_plan(shots, 0, 0, 0, 8, 4, 24);
      guard = '{z.coarse + 1, z.coarse + 4, shots + 1, z.coarse + 1};
      reset();
      zoom_plan_bring_up(z);
      stream.shot_period = 0;
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 6.0, 0.001);
      // through zero in the first points, and backwards from the fine shots of the last one
      xyz_bring_up(0.03, 16'(65536 - 4000));
      xyz_post(npoints + 1, XYZ_R);
      z.first = zoom_queued.size();
      arm();
      zoom_sync_shot();
      for (int i = 0; i < npoints; i++) begin
        zoom_plant_shots(z.coarse, 2300);
        case (i)
          // three empty shots within PICK_CYCLES of the coarse marker
          1: begin
            for (int s = 0; s < 3; s++) zoom_queue_shot(none, 250);
            zoom_plant_shots(shots - z.coarse - 3, 2300);
          end
          // the point closes before the pick ends
          2: for (int s = z.coarse; s < shots; s++) zoom_queue_shot(none, 4);
          default: zoom_plant_shots(shots - z.coarse, 2300);
        endcase
      end
      wait_markers(1 + (npoints - 1) * shots + z.coarse + 4);
      plant.scanner.reverse_at(vif.cycle);
      wait_markers(1 + (npoints - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters(0);
      check(sb.points_checked == npoints, $sformatf("%0d points delivered, expected %0d", sb.points_checked, npoints));
      check(model.points.size() == npoints, $sformatf("model closed %0d points", model.points.size()));
      if (model.points.size() != npoints) return;

      // the scan angle from the guard marker and the closing marker, both as logged at the port
      for (int i = 0; i < npoints; i++) begin
        zoom_plan_t zi = z;
        dv_point p = model.points[i];
        int m;
        int nf;
        bit [15:0] a_start;
        bit [15:0] a_close;
        bit [15:0] alpha;
        bit [15:0] from_start;
        zi.first = z.first + i * shots;
        m = zoom_guard_shot(zi);
        nf = zoom_fine_shots(zi);
        if (m < 0) begin
          fail($sformatf("xyz_zoom: the markers of point %0d were not all seen", i));
          continue;
        end
        a_close = xyz_angle(zoom_markers[zi.first+shots]);
        a_start = (m > shots) ? a_close : xyz_angle(zoom_markers[zi.first+m]);
        alpha = xyz_alpha(a_start, a_close);
        from_start = xyz_alpha(xyz_angle(zoom_markers[zi.first]), a_close);
        $display("xyz_zoom: point %0d guard shot %0d, N_f %0d, a_start %04h a_close %04h alpha %04h, from the point start %04h",
                 i, m, nf, a_start, a_close, alpha, from_start);
        check(m == guard[i], $sformatf("xyz_zoom: point %0d has its guard marker after shot %0d, the test needs %0d", i,
                                       m, guard[i]));
        check(p.n_fine == nf && p.zoom_short == (nf == 0), $sformatf(
              "xyz_zoom: point %0d has N_f = %0d in the model, %0d by its markers", i, p.n_fine, nf));
        if (nf > 0 && alpha != from_start) moved++;
        checked += xyz_check_point(p, xyz_table, alpha, 1, "xyz_zoom");
        for (int ch = 0; ch < 64 && p.state == PT_DONE; ch++) begin
          bit [31:0] head;
          bit [31:0] fine;
          head = xyz_word(p, ch, 4);
          fine = xyz_word(p, ch, 12);
          check(fine[31:16] == nf && head[13] == (nf == 0) && (nf > 0 || head[26:24] == 0), $sformatf(
                "xyz_zoom: point %0d channel %0d: FINE_SHOTS %0d, ZOOM_SHORT %0d, %0d echoes with N_f = %0d", i, ch,
                fine[31:16], head[13], head[26:24], nf));
        end
      end
      $display("xyz_zoom: %0d coordinates checked, %0d points whose scan angle differs from one taken at the start",
               checked, moved);
      check(moved == npoints - 1, $sformatf("xyz_zoom: the scan angle moved between start and guard marker in %0d of %0d points",
                                            moved, npoints - 1));
      check(checked >= 400, $sformatf("xyz_zoom: only %0d echoes transformed", checked));
      check(plant.scanner.wraps > 0, "xyz_zoom: the scan angle never wrapped through zero");
    endtask

    // coincidence filter

    // DROP removes candidates before the cut, so kept echoes move to lower slots and take their coordinates along
    task t_xyz_coinc();
      int n = 6;
      int shots = 16;
      int checked = 0;
      int shifted = 0;
      int removed = 0;
      max_cycles = 2000000;
      reset();
      coinc_bring_up(shots, 4, 32'h0000_2210);
      xyz_bring_up(0.05, 16'(rng.u32()));
      xyz_post(n + 2, XYZ_R);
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
      check(xyz_markers.size() >= 1 + n * shots, $sformatf("xyz_coinc: %0d markers logged", xyz_markers.size()));
      if (xyz_markers.size() < 1 + n * shots || model.points.size() != n) return;
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        bit [15:0] alpha;
        alpha = xyz_alpha(xyz_angle(xyz_markers[i*shots]), xyz_angle(xyz_markers[(i+1)*shots]));
        checked += xyz_check_point(p, xyz_table, alpha, 1, "xyz_coinc");
        for (int ch = 0; ch < 64; ch++) begin
          bit [31:0] head;
          int first_removed = -1;
          int last_kept = -1;
          head = xyz_word(p, ch, 4);
          for (int k = 0; k < head[26:24]; k++) begin
            bit [31:0] t;
            t = xyz_word(p, ch, 20 + 12 * k);
            check(t[31], $sformatf("xyz_coinc: point %0d channel %0d echo %0d without the pass bit", i, ch, k));
          end
          foreach (p.cands[ch][k]) begin
            if (p.cands[ch][k].removed) begin
              removed++;
              if (first_removed < 0) first_removed = p.cands[ch][k].pos;
            end
          end
          foreach (p.reported[ch][k]) if (p.reported[ch][k].pos > last_kept) last_kept = p.reported[ch][k].pos;
          if (head[14] != (first_removed >= 0))
            fail($sformatf("xyz_coinc: point %0d channel %0d: COINC_DROP %0d, the model removed %0s", i, ch,
                           head[14], first_removed >= 0 ? "a candidate" : "none"));
          // a kept echo behind a removed one sits in a lower slot than without the filter
          if (first_removed >= 0 && last_kept > first_removed) shifted++;
        end
      end
      $display("xyz_coinc: %0d coordinates checked, %0d candidates removed, %0d channels with a kept echo behind a removed one",
               checked, removed, shifted);
      check(removed >= 50, $sformatf("xyz_coinc: only %0d candidates removed", removed));
      check(shifted >= 10, $sformatf("xyz_coinc: only %0d channels kept an echo behind a removed one", shifted));
      check(checked >= 250, $sformatf("xyz_coinc: only %0d echoes transformed", checked));
    endtask

    // DUMP mode

    task xyz_check_desc(int idx, int code, string what);
      bit [31:0] w3;
      w3 = mem.read32(fw.ring_base + 16 * idx + 12);
      check(w3[0] && w3[3:1] == code, $sformatf("%s: descriptor %0d status %08h, expected code %0d", what, idx, w3,
                                                code));
    endtask

    // a dropped point writes nothing into its buffer
    function void xyz_check_untouched(int idx, string what);
      bit [31:0] a;
      int bad = 0;
      a = mem.read32(fw.ring_base + 16 * idx);
      for (int i = 0; i < XYZ_R; i += 4) if (mem.read32(a + i) != XYZ_FILL) bad++;
      check(bad == 0, $sformatf("%s: %0d words written into the buffer of descriptor %0d, which was SHORT", what, bad,
                                idx));
    endfunction

    function void xyz_check_masks(dv_point p, string what);
      int bad = 0;
      for (int i = 0; i < MASK_BLOCK_BYTES; i++)
      if (mem.read8(p.buf_addr + XYZ_DUMP_LEN + i) != model.mask_byte(p, i)) bad++;
      check(bad == 0, $sformatf("%s: point %0d: %0d bytes of the mask block at w0 + %0d differ", what, p.num, bad,
                                XYZ_DUMP_LEN));
    endfunction

    task t_xyz_dump();
      int lens[3] = '{XYZ_DUMP_LEN, XYZ_DUMP_LEN - 16, XYZ_DUMP_LEN + 4096};
      int zlens[3] = '{XYZ_ZOOM_DUMP_LEN, XYZ_ZOOM_DUMP_LEN - 1, XYZ_ZOOM_DUMP_LEN};
      int offsets[3] = '{0, 0, 64};
      int zoffsets[3] = '{4032, 0, 192};
      int idx0;
      int base;
      int points0;
      int dumps0;
      longint m0;
      int shots = 16;
      zoom_plan_t z;
      max_cycles = 3000000;
      reset();
      scene_surfaces(1, 3, 3.0, 12.0);
      bring_up(frame(shots, 4, 0, 1), gate_reg(24, 1023), 16);
      xyz_bring_up(0.02, 16'(rng.u32()));

      // exactly long enough, one 16 bytes short of R + 270336 with R = 8192, and a split block at w0[7:6] = 1
      idx0 = fw.head;
      for (int i = 0; i < 3; i++) xyz_post(1, lens[i], offsets[i]);
      run_points(3, shots, 40);
      quiesce(400000);
      check_counters();
      check(model.drop_count == 1, $sformatf("xyz_dump: %0d points dropped, expected 1", model.drop_count));
      check(sb.points_checked == 2 && sb.dumps_checked == 2, $sformatf(
            "xyz_dump: %0d points and %0d dumps checked, expected 2", sb.points_checked, sb.dumps_checked));
      for (int i = 0; i < 3; i++) xyz_check_desc(idx0 + i, (i == 1) ? 2 : 0, "xyz_dump");
      xyz_check_untouched(idx0 + 1, "xyz_dump");
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        if (i == 1) continue;
        xyz_check_guard(p, lens[i], "xyz_dump");
        void'(xyz_check_point(p, xyz_table, xyz_alpha(xyz_angle(xyz_markers[i*shots]),
                                                      xyz_angle(xyz_markers[(i+1)*shots])), 1, "xyz_dump"));
      end

      // zoom points: the mask block at w0 + 278528, split at a 4 KB boundary in the first point, and one byte short
      // of R + 270464
      write(REG_FRAME_CFG, frame(shots, 4, 0, 1));
      z = zoom_plan(shots, 0, 0, 1, 4, 3, 24);
      zoom_config(1, 4, 3);
      zoom_apply_plan(z);
      zoom_start_watch();
      xyz_start_watch();
      shot_rate(200.0);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 6.0, 0.001);
      base = model.points.size();
      points0 = sb.points_checked;
      dumps0 = sb.dumps_checked;
      idx0 = fw.head;
      for (int i = 0; i < 3; i++) xyz_post(1, zlens[i], zoffsets[i]);
      z.first = zoom_queued.size();
      m0 = stream.sent_markers;
      arm();
      zoom_sync_shot();
      zoom_plant_shots(3 * shots);
      wait_markers(m0 + 1 + 2 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(600000);
      check_counters(0);
      check(model.drop_count == 2, $sformatf("xyz_dump: %0d points dropped in all, expected 2", model.drop_count));
      check(sb.points_checked == points0 + 2 && sb.dumps_checked == dumps0 + 2, $sformatf(
            "xyz_dump: %0d zoom points and %0d dumps checked, expected 2", sb.points_checked - points0,
            sb.dumps_checked - dumps0));
      check(model.points.size() == base + 3, $sformatf("xyz_dump: model closed %0d zoom points, expected 3",
                                                       model.points.size() - base));
      for (int i = 0; i < 3; i++) xyz_check_desc(idx0 + i, (i == 1) ? 2 : 0, "xyz_dump zoom");
      xyz_check_untouched(idx0 + 1, "xyz_dump zoom");
      for (int i = 0; i < 3 && base + i < model.points.size(); i++) begin
        dv_point p = model.points[base+i];
        zoom_plan_t zi = z;
        bit [15:0] alpha;
        int m;
        if (i == 1) continue;
        zi.first = z.first + i * shots;
        m = zoom_guard_shot(zi);
        if (m < 0 || m > shots) begin
          fail($sformatf("xyz_dump: zoom point %0d has no guard marker", i));
          continue;
        end
        alpha = xyz_alpha(xyz_angle(zoom_markers[zi.first+m]), xyz_angle(zoom_markers[zi.first+shots]));
        xyz_check_guard(p, zlens[i], "xyz_dump zoom");
        xyz_check_masks(p, "xyz_dump zoom");
        void'(xyz_check_point(p, xyz_table, alpha, 1, "xyz_dump zoom"));
      end
      $display("xyz_dump: %0d dumps checked behind long records, %0d points dropped as SHORT", sb.dumps_checked,
               model.drop_count);
    endtask

    // XYZ_CFG.ENABLE from point to point

    // ENABLE toggled in the middle of a point, in the marker cycle that starts a point and in the point start
    // cycle, each write changing the value. The first points run with no table. The ANGLE descriptor follows
    // the POINT descriptor of point 4 in the ring, so the table swaps in at a point boundary near point 5.
    task t_xyz_mixed();
      int n = 10;
      int shots = 16;
      int load_after = 4;
      bit on[10] = '{1, 0, 1, 1, 0, 1, 1, 0, 1, 1};
      bit latched[$];
      int on_plan = 0;
      int no_angle = 0;
      int with_table = 0;
      bit seen_table = 0;
      lrp_xyz_model_pkg::lrp_angle_table t;
      max_cycles = 2500000;
      reset();
      scene_surfaces(2, 4, 3.0, 25.0);
      bring_up(frame(shots, 4), gate_reg(24, 1023));
      plant.start_scanner(vif);
      plant.scanner.set_angle(16'(rng.u32()));
      plant.scanner.set_step(-0.04);
      xyz_start_watch();
      t = xyz_spread_table();
      xyz_table = t;
      xyz_post(load_after + 1, XYZ_R);
      xyz_enable(on[0]);
      arm();
      sync_shot();
      xyz_closing.delete();
      for (int i = 0; i < n; i++) begin
        plant_shots(shots, 40);
        xyz_closing.push_back(stream.shots[$]);
      end
      // the closing markers of the timed boundaries wait for their planned cycle
      for (int i = 1; i < n; i++) if (i % 3 != 0) xyz_closing[i-1].marker_at = 64'h7fff_ffff_ffff_ffff;
      latched.push_back(on[0]);
      for (int i = 1; i < n; i++) begin
        if (i == load_after + 1) begin
          fw.post_angle(t);
          xyz_post(n - load_after + 1, XYZ_R);
        end
        if (i % 3 == 0) begin
          wait_point_mid(i - 1, shots);
          xyz_enable(on[i]);
          latched.push_back(on[i]);
        end else begin
          // the write's access cycle is the marker cycle e (point i) or the point start cycle e + 1 (point i + 1)
          tb_shot close = xyz_closing[i-1];
          longint e;
          int id;
          apb_done_t d;
          wait_markers(i * shots);
          e = stream.last_marker_cycle + 1332 + 700;
          close.marker_at = e;
          id = apb_at(1, REG_XYZ_CFG, 32'(on[i]), (i % 3 == 1) ? e - 1 : e);
          apb_wait(id, d);
          wait_markers(1 + i * shots);
          check(!d.err, $sformatf("xyz_mixed: XYZ_CFG write of %0d refused", on[i]));
          if (stream.last_marker_cycle == e && d.cycle == ((i % 3 == 1) ? e : e + 1)) on_plan++;
          latched.push_back((i % 3 == 1) ? on[i] : on[i-1]);
        end
      end
      wait_markers(1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(400000);
      check_counters(0);
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      check(on_plan == 6, $sformatf("xyz_mixed: %0d of 6 writes in their planned cycle", on_plan));
      check(model.points.size() == n && xyz_markers.size() >= 1 + n * shots, "xyz_mixed: points or markers missing");
      if (model.points.size() != n || xyz_markers.size() < 1 + n * shots) return;

      // the layout shows which value each point latched
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        bit [15:0] alpha;
        bit [31:0] head;
        alpha = xyz_alpha(xyz_angle(xyz_markers[i*shots]), xyz_angle(xyz_markers[(i+1)*shots]));
        check(p.cfg.xyz == latched[i], $sformatf("xyz_mixed: point %0d latched ENABLE %0d in the model, %0d by the plan",
                                                 i, p.cfg.xyz, latched[i]));
        if (!latched[i]) begin
          xyz_check_short_layout(p, "xyz_mixed");
          continue;
        end
        // NO_ANGLE until the table swaps in, and never again
        head = xyz_word(p, 0, 4);
        if (head[15]) begin
          check(!seen_table, $sformatf("xyz_mixed: point %0d has NO_ANGLE after a point with the table", i));
          void'(xyz_check_point(p, null, alpha, 0, "xyz_mixed"));
          no_angle++;
        end else begin
          check(i >= load_after, $sformatf("xyz_mixed: point %0d has coordinates before its table was read", i));
          void'(xyz_check_point(p, t, alpha, 1, "xyz_mixed"));
          seen_table = 1;
          with_table++;
        end
      end
      $display("xyz_mixed: ENABLE latched by the points %p, %0d points with NO_ANGLE, %0d with the table", latched,
               no_angle, with_table);
      check(no_angle >= 2 && with_table >= 2, $sformatf("xyz_mixed: %0d points with NO_ANGLE and %0d with the table",
                                                        no_angle, with_table));
    endtask

    // throughput and latency

    task t_xyz_throughput();
      int n = 5328;
      real pct;
      max_cycles = 600000;
      reset();
      bring_up(frame(32, 4), gate_reg(0, 1023));
      xyz_bring_up(0.01, 16'(rng.u32()));
      xyz_post(4, XYZ_R);
      stream.idle_pct = 0;
      stream.shot_period = 0;
      stream.sparse_lanes = 0;
      stream.share_pct = 100;
      arm();
      sync_shot();
      for (int s = 0; s < 3 * 32; s++) begin
        bit [31:0] x[$];
        for (int i = 0; i < n; i++) begin
          bit [6:0] ch = 7'(rng.range(65, 0));
          x.push_back(ev_word(0, tag, ch, 15'(rng.u32())));
        end
        new_shot(x, 0);
        if (s == 2 * 32 + 2) begin
          wait_markers(1 + 2 * 32 + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      pct = 100.0 * real'(stream.ready_cycles) / real'(stream.busy_cycles);
      $display("xyz_throughput: ready on %0d of %0d busy cycles (%0.3f%%), %0d events sent", stream.ready_cycles,
               stream.busy_cycles, pct, stream.sent_events);
      check(pct >= 99.5, $sformatf("xyz_throughput: ready high on %0.3f%% of cycles, below 99.5%%", pct));
      quiesce(150000);
      check_counters();
      check(model.cnt[model.CNT_ACCEPTED] == stream.sent_events - model.cnt[model.CNT_DISARMED] -
            model.cnt[model.CNT_GATED], "xyz_throughput: events sent but neither accumulated nor counted");
      check(sb.points_checked == 3 && sb.records_checked == 3 * 64, $sformatf(
            "xyz_throughput: %0d points and %0d records delivered, expected 3 and 192", sb.points_checked,
            sb.records_checked));
      foreach (model.points[i]) begin
        bit [15:0] alpha;
        alpha = xyz_alpha(xyz_angle(xyz_markers[i*32]), xyz_angle(xyz_markers[(i+1)*32]));
        void'(xyz_check_point(model.points[i], xyz_table, alpha, 1, "xyz_throughput"));
      end
    endtask

    task t_xyz_latency();
      zoom_plan_t z;
      int shots = 32;
      longint worst = 0;
      longint worst_window = 1 << 30;
      longint m0;
      int points0;
      max_cycles = 2400000;

      // points without zoom, from the closing marker
      reset();
      scene_surfaces(4, 4, 4.0, 12.0, 0.004);
      bring_up(frame(shots, 4), gate_reg(24, 1023));
      xyz_bring_up(0.02, 16'(rng.u32()));
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      xyz_post(6, XYZ_R);
      run_points(4, shots, 0);
      quiesce();
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        longint close;
        longint lat;
        int echoes;
        if (p.state != PT_DONE || (i + 1) * shots >= xyz_markers.size()) continue;
        close = xyz_markers[(i+1)*shots];
        lat = xyz_last_beat(p) - close;
        echoes = xyz_echoes(p);
        if (lat > worst) worst = lat;
        $display("xyz_latency: point %0d, last record beat %0d cycles (%0.2f us) after the closing marker, %0d echoes",
                 i, lat, lat * CLK_NS / 1000.0, echoes);
        check(echoes >= 224, $sformatf("xyz_latency: point %0d has only %0d echoes", i, echoes));
      end
      check(worst > 0 && worst <= LATENCY_LIMIT_CYCLES, $sformatf(
            "xyz_latency: records %0d cycles (%0.2f us) after the last shot, limit %0d (25 us)", worst,
            worst * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES));

      // zoom points, from the fire of the last shot
      worst = 0;
      z = zoom_plan(shots, 0, 0, 0, 8, 4, 24);
      reset();
      points0 = sb.points_checked;
      zoom_plan_bring_up(z);
      zoom_spread_scene(20.0, 590.0, 15.0, 2.0, 6.0, 0.001);
      xyz_start_watch();
      xyz_load(xyz_spread_table());
      xyz_enable(1);
      xyz_post(6, XYZ_R);
      zoom_keep_windows = 1;
      z.first = zoom_queued.size();
      m0 = stream.sent_markers;
      arm();
      zoom_sync_shot();
      zoom_plant_shots(4 * shots);
      wait_markers(m0 + 1 + 3 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      zoom_keep_windows = 0;
      check_counters(0);
      check(sb.points_checked == points0 + 4, $sformatf("%0d zoom points delivered, expected 4",
                                                        sb.points_checked - points0));
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        int last = z.first + (i + 1) * shots;
        longint fire;
        longint lat;
        int echoes;
        if (last >= zoom_markers.size() || zoom_queued[last].marker_at == 0 || p.state != PT_DONE) begin
          fail($sformatf("xyz_latency: no fire cycle or no records for zoom point %0d", i));
          continue;
        end
        fire = zoom_queued[last].marker_at - ZOOM_WINDOW;
        lat = xyz_last_beat(p) - fire;
        echoes = xyz_echoes(p);
        if (lat > worst) worst = lat;
        if (zoom_markers[last] - fire < worst_window) worst_window = zoom_markers[last] - fire;
        $display("xyz_latency: zoom point %0d, last record beat %0d cycles (%0.2f us) after the fire of its last shot, %0d echoes",
                 i, lat, lat * CLK_NS / 1000.0, echoes);
        check(echoes >= 224, $sformatf("xyz_latency: zoom point %0d has only %0d echoes", i, echoes));
      end
      check(worst_window >= ZOOM_WINDOW, $sformatf("xyz_latency: a closing marker came %0d cycles after its fire",
                                                   worst_window));
      check(worst > 0 && worst <= LATENCY_LIMIT_CYCLES, $sformatf(
            "xyz_latency: zoom records %0d cycles (%0.2f us) after the last shot, limit %0d (25 us)", worst,
            worst * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES));
    endtask
