package lrp_env_pkg;
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;
  import lrp_plant_pkg::*;
  import lrp_model_pkg::*;
  import lrp_bfm_pkg::*;
  import lrp_xyz_model_pkg::*;
  import lrp_upset_pkg::*;

  // firmware

  class firmware;
    apb_master apb;
    tb_memory mem;
    bit [31:0] ring_base = 32'h0001_0000;
    int ring_size = 64;
    int head = 0;
    bit [31:0] next_buf = 32'h0100_0000;
    lrp_rng rng;

    function new(apb_master apb, tb_memory mem);
      this.apb = apb;
      this.mem = mem;
      rng = new("firmware");
    endfunction

    function bit [31:0] alloc(int bytes);
      bit [31:0] a = next_buf;
      next_buf += (bytes + 32'hfff) & ~32'hfff;
      next_buf += 32'h1000;
      return a;
    endfunction

    task setup_ring(int size = 64);
      ring_size = size;
      head = 0;
      apb.write(REG_DMA_BASE, ring_base);
      apb.write(REG_DMA_SIZE, size);
      apb.write(REG_DESC_HEAD, 0);
    endtask

    // free slots as the hardware tail says
    task wait_room();
      bit [31:0] tail;
      forever begin
        apb.read(REG_DESC_TAIL, tail);
        if ((head + 1) % ring_size != tail) break;
        repeat (200) @(posedge apb.vif.clk);
      end
    endtask

    task post(bit [31:0] addr, bit [31:0] len, bit [31:0] type_word);
      bit [31:0] d = ring_base + 16 * head;
      wait_room();
      mem.write32(d, addr);
      mem.write32(d + 4, len);
      mem.write32(d + 8, type_word);
      mem.write32(d + 12, 32'hdead_0000 | head);
      head = (head + 1) % ring_size;
      apb.write(REG_DESC_HEAD, head);
    endtask

    // The buffer has room for long records, so the point may have XYZ_CFG.ENABLE set or clear. With short_len the
    // length is that of 64-byte records, which a point with long records finds SHORT.
    task post_point(bit dump = 0, bit zoom = 0, bit short_len = 0);
      int records = short_len ? POINT_REC_BYTES : LONG_POINT_REC_BYTES;
      int len = records + (dump ? DUMP_BYTES + (zoom ? MASK_BLOCK_BYTES : 0) : 0);
      bit [31:0] a = alloc(len);
      // fill the buffer so stale bytes are visible
      for (int i = 0; i < records; i += 16) mem.write16(a + i, {4{32'hcccc_cccc}}, '1);
      if (dump && zoom)
        for (int i = 0; i < MASK_BLOCK_BYTES; i += 16) begin
          mem.write16(a + POINT_REC_BYTES + DUMP_BYTES + i, {4{32'hcccc_cccc}}, '1);
          mem.write16(a + LONG_POINT_REC_BYTES + DUMP_BYTES + i, {4{32'hcccc_cccc}}, '1);
        end
      post(a, len, {rng.range(32'hfff_ffff, 0), 4'(DESC_TYPE_POINT)} & 32'h0fff_fff1 | 1);
    endtask

    // a descriptor written to memory without moving DESC_HEAD
    function void put(bit [31:0] addr, bit [31:0] len, bit [31:0] type_word);
      bit [31:0] d = ring_base + 16 * head;
      mem.write32(d, addr);
      mem.write32(d + 4, len);
      mem.write32(d + 8, type_word);
      mem.write32(d + 12, 32'hdead_0000 | head);
      head = (head + 1) % ring_size;
    endfunction

    // ANGLE descriptors: the image of t at a new buffer, with w1 = len and w0 moved by offset bytes for the
    // SHORT and MISALIGNED cases (a misaligned image is never read, so its words are written at the aligned
    // address below). post_angle moves DESC_HEAD, put_angle only writes the descriptor. last_angle holds w0.
    bit [31:0] last_angle;

    function void angle_image(lrp_angle_table t, int offset);
      bit [31:0] a;
      a = alloc(ANGLE_IMAGE_BYTES + 64);
      last_angle = a + offset;
      for (int c = 0; c < ANGLE_ROWS; c++) mem.write32((a + offset + 4 * c) & ~32'h3, t.word(c));
    endfunction

    function bit [31:0] angle_type();
      return {rng.range(32'hfff_ffff, 0), 4'(DESC_TYPE_ANGLE)};
    endfunction

    task post_angle(lrp_angle_table t, int len = ANGLE_IMAGE_BYTES, int offset = 0);
      angle_image(t, offset);
      post(last_angle, len, angle_type());
    endtask

    function void put_angle(lrp_angle_table t, int len = ANGLE_IMAGE_BYTES, int offset = 0);
      angle_image(t, offset);
      put(last_angle, len, angle_type());
    endfunction

    task post_table(lrp_table t);
      bit [31:0] a = alloc(TBL_IMAGE_BYTES);
      for (int i = 0; i < TABLE_WORDS; i++) mem.write32(a + 4 * i, t.w[i]);
      post(a, TBL_IMAGE_BYTES, {28'h0, 4'(DESC_TYPE_TABLE)});
    endtask

    // table from the plant drift: offsets and gain deviations per breakpoint
    function lrp_table make_table(lrp_plant plant, int t_base, int t_shift, int walk_scale = 8);
      lrp_table t = new();
      real keep = plant.temp_c;
      for (int k = 0; k < 16; k++) begin
        int code = t_base + k * (1 << t_shift);
        plant.temp_c = real'(code) / 4095.0 * 165.0 - 40.0;
        for (int ch = 0; ch < 66; ch++) begin
          real off16 = (plant.measured_ns(ch, 0.0) - plant.measured_ns(64, 0.0)) / 0.0625 * 16.0;
          real g = (plant.measured_ns(ch, 1000.0) - plant.measured_ns(ch, 0.0)) / 1000.0;
          int gd = int'((1.0 / g - 1.0) * 524288.0);
          if (ch >= 64) off16 = (plant.measured_ns(ch, plant.ref_ns)) / 0.0625 * 16.0;
          if (off16 > 32767.0) off16 = 32767.0;
          if (off16 < -32768.0) off16 = -32768.0;
          if (gd > 32767) gd = 32767;
          if (gd < -32768) gd = -32768;
          t.set_row(ch, k, int'(off16), gd);
        end
      end
      plant.temp_c = keep;
      for (int j = 0; j < 32; j++) t.set_walk(j, walk_scale * (31 - j) + rng.range(3, 0));
      return t;
    endfunction

    function lrp_table random_table();
      lrp_table t = new();
      foreach (t.w[i]) t.w[i] = rng.u32();
      // keep gains within a few percent so ranges stay sane
      for (int i = 0; i < 1056; i++) t.w[i][31:16] = 16'($signed(rng.range(8000, 0)) - 4000);
      return t;
    endfunction
  endclass

  // scoreboard

  class scoreboard;
    lrp_model model;
    tb_memory mem;
    int unsigned points_checked = 0;
    int unsigned records_checked = 0;
    int unsigned writebacks = 0;
    int unsigned dumps_checked = 0;
    int unsigned empty_checked = 0;
    int unsigned masks_checked = 0;
    int unsigned long_records_checked = 0;
    int unsigned xyz_echoes_checked = 0;
    int unsigned angle_points = 0;
    int unsigned no_angle_points = 0;
    // images left out as cancelled before any swap while a point's image was sought
    int unsigned cancelled_skips = 0;
    int unsigned ecc_records = 0;
    longint worst_latency = 0;
    longint worst_wb_latency = 0;
    bit print_records = 0;

    function new(lrp_model model, tb_memory mem);
      this.model = model;
      this.mem = mem;
    endfunction

    function bit in_ring(bit [31:0] a);
      bit [31:0] base = model.regs[REG_DMA_BASE];
      int size = model.regs[REG_DMA_SIZE][15:0];
      return a >= base && a < base + 16 * size;
    endfunction

    function dv_point owner(bit [31:0] a, bit errored);
      dv_point q[$];
      q = errored ? model.err_points : model.claim_q;
      foreach (q[i]) begin
        int len = model.point_bytes(q[i]);
        if (a >= q[i].buf_addr && a < q[i].buf_addr + len) return q[i];
      end
      return null;
    endfunction

    function bit [31:0] rec_addr(dv_point p, int ch);
      return p.buf_addr + model.rec_bytes(p) * ch;
    endfunction

    // the record of a channel as expected, bytes 64 to 127 only for a long record
    function void expected_rec(dv_point p, int ch, output byte unsigned e[128]);
      byte unsigned half[64];
      foreach (e[i]) e[i] = 0;
      for (int i = 0; i < 64; i++) e[i] = p.rec[ch][i];
      if (!p.cfg.xyz) return;
      e[5][7] = (p.angle_index == -1);
      model.long_half(p, ch, model.angle_table(p.angle_index), p.angle_swaps, half);
      for (int i = 0; i < 64; i++) e[64+i] = half[i];
    endfunction

    function string rec_diff(dv_point p, int ch, bit [31:0] a);
      byte unsigned exp[128];
      byte unsigned got[128];
      string s;
      int first = -1;
      int n = model.rec_bytes(p);
      expected_rec(p, ch, exp);
      foreach (got[i]) got[i] = 0;
      for (int i = 0; i < n; i++) begin
        got[i] = mem.read8(a + i);
        if (got[i] != exp[i] && first < 0) first = i;
      end
      if (first < 0) return "";
      s = $sformatf("point %0d channel %0d record differs from byte %0d\n", p.num, ch, first);
      s = {s, "  field      expected   seen\n"};
      s = {s, $sformatf("  point      %8h   %8h\n", le(exp, 0, 4), le(got, 0, 4))};
      s = {s, $sformatf("  flags      %8h   %8h\n", le(exp, 4, 2), le(got, 4, 2))};
      s = {s, $sformatf("  chan/n     %8h   %8h\n", le(exp, 6, 2), le(got, 6, 2))};
      s = {s, $sformatf("  temp       %8h   %8h\n", le(exp, 8, 2), le(got, 8, 2))};
      s = {s, $sformatf("  bg         %8h   %8h\n", le(exp, 10, 2), le(got, 10, 2))};
      s = {s, $sformatf("  ref m/d    %8h   %8h\n", le(exp, 12, 4), le(got, 12, 4))};
      for (int e = 0; e < 4; e++) begin
        s = {s, $sformatf("  e%0d range   %8h   %8h\n", e, le(exp, 16+12*e, 4), le(got, 16+12*e, 4))};
        s = {s, $sformatf("  e%0d time    %8h   %8h\n", e, le(exp, 20+12*e, 4), le(got, 20+12*e, 4))};
        s = {s, $sformatf("  e%0d sig/wid %8h   %8h\n", e, le(exp, 24+12*e, 4), le(got, 24+12*e, 4))};
      end
      if (p.cfg.xyz) begin
        s = {s, $sformatf("  angle image %0d (-1 NO_ANGLE), SWAPS %0d, alpha %04h\n", p.angle_index, p.angle_swaps,
                          p.alpha)};
        for (int e = 0; e < 4; e++) begin
          s = {s, $sformatf("  e%0d x       %8h   %8h\n", e, le(exp, 64+16*e, 4), le(got, 64+16*e, 4))};
          s = {s, $sformatf("  e%0d y       %8h   %8h\n", e, le(exp, 68+16*e, 4), le(got, 68+16*e, 4))};
          s = {s, $sformatf("  e%0d z       %8h   %8h\n", e, le(exp, 72+16*e, 4), le(got, 72+16*e, 4))};
          s = {s, $sformatf("  e%0d scan    %8h   %8h\n", e, le(exp, 76+16*e, 4), le(got, 76+16*e, 4))};
        end
      end
      foreach (p.cands[ch][i])
      s = {s, $sformatf("  model candidate bin %0d rank %0d f %0d s0 %0d s1x2 %0d dropped %0d range %0d support %0d pass %0d removed %0d\n",
                        p.cands[ch][i].pos, p.cands[ch][i].rank, p.cands[ch][i].f, p.cands[ch][i].s0,
                        p.cands[ch][i].s1x2, p.cands[ch][i].dropped, p.cands[ch][i].range16,
                        p.cands[ch][i].support, p.cands[ch][i].pass, p.cands[ch][i].removed)};
      s = {s, $sformatf("  model bsum %0d t_ref %0d ref %0d/%0d have %0d%0d", p.bsum[ch], p.t_ref,
                        p.ref_time[0], p.ref_time[1], p.have_ref[0], p.have_ref[1])};
      return s;
    endfunction

    function longint le(byte unsigned b[128], int at, int n);
      longint v = 0;
      for (int i = n - 1; i >= 0; i--) v = (v << 8) | b[at+i];
      return v;
    endfunction

    function void time_detail(dv_point p);
      for (int ch = 0; ch < 64; ch++) begin
        int k = 0;
        foreach (p.reported[ch][i]) begin
          bit [31:0] got;
          dv_echo e = p.reported[ch][i];
          string win = "";
          got = mem.read32(rec_addr(p, ch) + 20 + 12 * k);
          if (got[20:0] != e.time16) begin
            for (int b = e.bin - 3; b <= e.bin + 3; b++)
            if (b >= 0 && b < 1024) win = {win, $sformatf(" %0d:%0d/%0d", b, p.h[ch][b], p.r[ch][b])};
            $display("time: point %0d ch %0d echo %0d bin %0d expected %0d seen %0d bsum %0d window%s",
                     p.num, ch, k, e.pos, e.time16, got, p.bsum[ch], win);
          end
          k++;
        end
      end
    endfunction

    // a channel with no count inside the gate has nothing to report, whatever the model says
    function void check_empty(dv_point p);
      for (int ch = 0; ch < 64; ch++) begin
        bit empty = 1;
        bit [15:0] flags;
        for (int b = 0; b < 1024; b++) begin
          int t = model.time_bin(p, ch, b);
          if (t >= p.cfg.gate_lo && t <= p.cfg.gate_hi && p.h[ch][b] != 0) empty = 0;
        end
        if (!empty) continue;
        flags = {mem.read8(rec_addr(p, ch) + 5), mem.read8(rec_addr(p, ch) + 4)};
        check(!flags[6] && mem.read8(rec_addr(p, ch) + 7) == 0,
              $sformatf("point %0d empty channel %0d: flags %04h, %0d echoes", p.num, ch, flags,
                        mem.read8(rec_addr(p, ch) + 7)));
        empty_checked++;
      end
    endfunction

    // Finds the angle image of a point with long records. NO_ANGLE must be in every record or in none, and only
    // while no image can be active. Every filled slot must carry one SWAPS. A SWAPS already seen names the same
    // image, and a new one names a later image, no further ahead than the number of images loaded since, whose
    // coordinates match every echo. Images that the point cannot have used by the timing are left out.
    function void angle_check(dv_point p);
      int lowest;
      int highest;
      bit no_angle;
      bit have_swaps = 0;
      bit [7:0] swaps = 0;
      int ahead;
      int from;
      int to;
      int found = -1;
      int skipped = 0;
      model.angle_bounds(p, lowest, highest);
      no_angle = mem.read8(rec_addr(p, 0) + 5) >> 7;
      for (int ch = 0; ch < 64; ch++) begin
        int n;
        bit [31:0] scan;
        n = mem.read8(rec_addr(p, ch) + 7);
        check((mem.read8(rec_addr(p, ch) + 5) >> 7) == no_angle,
              $sformatf("point %0d: NO_ANGLE %0d in channel %0d but %0d in channel 0", p.num,
                        mem.read8(rec_addr(p, ch) + 5) >> 7, ch, no_angle));
        for (int i = 0; i < n && i < 4; i++) begin
          scan = mem.read32(rec_addr(p, ch) + 76 + 16 * i);
          if (!have_swaps) swaps = scan[23:16];
          check(scan[23:16] == swaps, $sformatf("point %0d channel %0d slot %0d: SWAPS %0d, %0d in an earlier slot",
                                                p.num, ch, i, scan[23:16], swaps));
          have_swaps = 1;
        end
      end
      if (no_angle) begin
        check(lowest < 0 && model.angle_known < 0,
              $sformatf("point %0d: NO_ANGLE, but image %0d was in use or ready before it (closed in cycle %0d)",
                        p.num, (model.angle_known > lowest) ? model.angle_known : lowest, p.close_cycle));
        p.angle_index = -1;
        p.angle_swaps = 0;
        no_angle_points++;
        return;
      end
      if (highest < 0) begin
        fail($sformatf("point %0d: no NO_ANGLE, but no angle image was read before its first record (cycle %0d)",
                       p.num, p.first_rec_cycle));
        p.angle_index = -1;
        return;
      end
      if (!have_swaps) begin
        // no echo in the point, so only the end of NO_ANGLE is known
        p.angle_index = (model.angle_known >= 0) ? model.angle_known : -2;
        p.angle_swaps = model.angle_known_swaps[7:0];
        if (model.angle_floor < 0) model.angle_floor = 0;
        if (model.angle_floor < lowest) model.angle_floor = lowest;
        return;
      end
      ahead = (int'(swaps) - int'(model.angle_known_swaps[7:0]) + 256) % 256;
      if (ahead == 0) begin
        from = model.angle_known;
        to = model.angle_known;
        check(model.angle_known >= 0, $sformatf("point %0d: SWAPS 0 with a valid angle table", p.num));
      end else begin
        from = model.angle_known + ahead;
        to = highest;
      end
      if (from < lowest) from = lowest;
      if (from < model.angle_floor) from = model.angle_floor;
      for (int j = from; j <= to && j >= 0 && found < 0; j++) begin
        bit same = 1;
        if (j != model.angle_known && model.angle_cancelled(j, p)) begin
          skipped++;
          cancelled_skips++;
          continue;
        end
        p.angle_index = j;
        p.angle_swaps = swaps;
        for (int ch = 0; ch < 64 && same; ch++) begin
          byte unsigned exp[128];
          expected_rec(p, ch, exp);
          for (int i = 64; i < 128; i++) if (mem.read8(rec_addr(p, ch) + i) != exp[i]) same = 0;
        end
        if (same) found = j;
      end
      if (found < 0) begin
        fail($sformatf({"point %0d: SWAPS %0d matches no angle image from %0d to %0d (images %0d, last seen %0d ",
                        "with SWAPS %0d, first that must be in use %0d, last read before the records %0d, %0d ",
                        "left out as cancelled before a swap)"},
                       p.num, swaps, from, to, model.angle_images.size(), model.angle_known,
                       model.angle_known_swaps, lowest, highest, skipped));
        // the records are compared against the nearest image allowed, for the message
        if (from > to) from = to;
        p.angle_index = (from >= 0 && from < model.angle_images.size()) ? from : -1;
        p.angle_swaps = swaps;
        return;
      end
      p.angle_index = found;
      model.angle_known = found;
      model.angle_known_swaps += ahead;
      if (model.angle_floor < found) model.angle_floor = found;
      angle_points++;
    endfunction

    // The point an uncorrectable read belongs to: a histogram read to the latest point started on its buffer
    // (buffers alternate from point 0 on buffer 0), a table read to the latest point started (only snapshot reads
    // may read the table while a test counts on this), a coefficient read to the latest point closed before it
    // (its range calculations end before the next point closes), a dump buffer read to the point whose sweep
    // wrote it.
    function dv_point ecc_owner(upset_read_t r);
      for (int i = model.points.size(); i >= 0; i--) begin
        dv_point q = (i == model.points.size()) ? model.cur : model.points[i];
        if (q == null) continue;
        case (r.cls)
          ECC_HIST: if (q.start_cycle <= r.cycle && q.num % 2 == (r.inst / 4) % 2) return q;
          ECC_TABLE: if (q.start_cycle <= r.cycle) return q;
          ECC_COEF: if (q != model.cur && q.close_cycle <= r.cycle) return q;
          default: if (q != model.cur && q.close_cycle <= r.write_cycle) return q;
        endcase
      end
      return null;
    endfunction

    // Records that uncorrectable reads flag (spec/ecc.rst, Records), and the dump words they set bit 31 of. Receive
    // channel c is held in bank c mod 8 at slot c / 8 (spec/hist.rst).
    function void ecc_marks(dv_point p, output bit [65:0] hist, output bit [63:0] cal, output int dump_ue);
      hist = 0;
      cal = 0;
      dump_ue = 0;
      foreach (upset.ue_reads[i]) begin
        upset_read_t r = upset.ue_reads[i];
        int bank = r.inst / 8;
        if (ecc_owner(r) != p) continue;
        case (r.cls)
          ECC_HIST:
          if (bank < 8) hist[bank+8*((4*r.word+r.inst%4)/1024)] = 1;
          else begin
            hist[63:0] = '1;
            hist[56+bank] = 1;
          end
          ECC_TABLE:
          if (r.word < 1024) cal[r.word/16] = 1;
          else cal = '1;
          ECC_COEF: cal[r.word] = 1;
          default: dump_ue++;
        endcase
      end
    endfunction

    function void check_point(dv_point p, longint wb_cycle);
      bit [65:0] hist_ecc;
      bit [63:0] cal_ecc;
      int dump_ue;
      int dump_flagged = 0;
      int bad = 0;
      int writes = p.cfg.xyz ? 2 : 1;
      check(!p.tbl_unknown, $sformatf("point %0d delivered although no table was loaded", p.num));
      if (p.cfg.xyz) angle_check(p);
      check_empty(p);
      ecc_marks(p, hist_ecc, cal_ecc, dump_ue);
      for (int ch = 0; ch < 64; ch++) begin
        string d;
        if (hist_ecc[ch] || cal_ecc[ch]) begin
          byte unsigned n = mem.read8(rec_addr(p, ch) + 7);
          check(n[4:3] == {cal_ecc[ch], hist_ecc[ch]}, $sformatf(
                "point %0d channel %0d: HIST_ECC %0d and CAL_ECC %0d, expected %0d and %0d", p.num, ch, n[3], n[4],
                hist_ecc[ch], cal_ecc[ch]));
          ecc_records++;
          continue;
        end
        d = rec_diff(p, ch, rec_addr(p, ch));
        check(p.rec_writes[ch] == writes, $sformatf("point %0d channel %0d record written in %0d bursts",
                                                    p.num, ch, p.rec_writes[ch]));
        if (p.cfg.xyz)
          check(p.rec_halves[ch][0] == 1 && p.rec_halves[ch][1] == 1,
                $sformatf("point %0d channel %0d: halves of the long record written %0d and %0d times", p.num,
                          ch, p.rec_halves[ch][0], p.rec_halves[ch][1]));
        records_checked++;
        if (p.cfg.xyz) long_records_checked++;
        if (d != "") begin
          bad++;
          if (bad <= 3) fail(d);
        end else tb_checks++;
      end
      if (p.cfg.xyz)
        for (int ch = 0; ch < 64; ch++) xyz_echoes_checked += mem.read8(rec_addr(p, ch) + 7);
      if (bad > 0) begin
        int nf[9];
        string names[9] = '{"header", "flags", "echo count", "bg", "range", "time", "signal", "width",
                            "coordinates"};
        string msg = $sformatf("point %0d: %0d of 64 records differ; fields:", p.num, bad);
        foreach (nf[i]) nf[i] = 0;
        for (int ch = 0; ch < 64; ch++) begin
          bit [31:0] a;
          byte unsigned exp[128];
          a = rec_addr(p, ch);
          expected_rec(p, ch, exp);
          for (int i = 0; i < model.rec_bytes(p); i++) begin
            int f;
            if (mem.read8(a + i) == exp[i]) continue;
            if (i >= 64) f = 8;
            else if (i < 4 || i == 6 || (i >= 8 && i < 10) || i >= 12 && i < 16) f = 0;
            else if (i < 6) f = 1;
            else if (i == 7) f = 2;
            else if (i < 12) f = 3;
            else case ((i - 16) % 12)
              0, 1, 2, 3: f = 4;
              4, 5, 6, 7: f = 5;
              8, 9: f = 6;
              default: f = 7;
            endcase
            nf[f]++;
          end
        end
        foreach (nf[i]) if (nf[i] > 0) msg = {msg, $sformatf(" %s %0d bytes", names[i], nf[i])};
        if ($test$plusargs("dbg_time")) time_detail(p);
        fail(msg);
      end
      if (p.cfg.dump) begin
        int dbad = 0;
        for (int ch = 0; ch < 66; ch++)
        for (int b = 0; b < 1024; b++) begin
          bit [31:0] got = mem.read32(p.buf_addr + model.rec_area(p) + 4096 * ch + 4 * b);
          bit [31:0] exp = model.dump_word(p, ch, b);
          if (hist_ecc[ch]) continue;
          if (got != exp && got[31] && dump_flagged < dump_ue) begin
            dump_flagged++;
            continue;
          end
          if (got != exp) begin
            dbad++;
            if (dbad <= 5)
              fail($sformatf("point %0d dump channel %0d bin %0d: expected %08h seen %08h", p.num,
                             ch, b, exp, got));
          end
        end
        check(dbad == 0, $sformatf("point %0d dump: %0d words differ", p.num, dbad));
        if (hist_ecc == 0)
          check(dump_flagged == dump_ue, $sformatf("point %0d dump: %0d words with bit 31, expected %0d", p.num,
                                                   dump_flagged, dump_ue));
        if (p.zoom) check_mask_block(p);
        dumps_checked++;
      end
      if (p.last_rec_cycle - p.close_cycle > worst_latency)
        worst_latency = p.last_rec_cycle - p.close_cycle;
      if (wb_cycle - p.close_cycle > worst_wb_latency) worst_wb_latency = wb_cycle - p.close_cycle;
      p.state = PT_DONE;
      points_checked++;
    endfunction

    // page masks of a zoom DUMP point after its histograms
    function void check_mask_block(dv_point p);
      int mbad = 0;
      for (int i = 0; i < MASK_BLOCK_BYTES; i++) begin
        byte unsigned got = mem.read8(p.buf_addr + model.rec_area(p) + DUMP_BYTES + i);
        byte unsigned exp = model.mask_byte(p, i);
        if (got != exp) begin
          mbad++;
          if (mbad <= 4)
            fail($sformatf("point %0d mask block byte %0d (channel %0d): expected %02h seen %02h", p.num, i,
                           i / 2, exp, got));
        end
      end
      check(mbad == 0, $sformatf("point %0d mask block: %0d bytes differ", p.num, mbad));
      check(p.dump_writes > 0, $sformatf("point %0d: no dump burst seen", p.num));
      masks_checked++;
    endfunction

    // the mask block is the first dump burst of a zoom point, split at a 4 KB boundary
    function void check_first_dump(dv_point p, axi_wburst_t d);
      bit [31:0] at = p.buf_addr + model.rec_area(p) + DUMP_BYTES;
      int beats = (p.buf_addr[11:6] == 63) ? 4 : 8;
      check(d.addr == at && d.len == beats,
            $sformatf("point %0d: first dump burst at 0x%08h of %0d beats, expected %0d at 0x%08h", p.num, d.addr,
                      d.len, beats, at));
    endfunction

    function void on_write(axi_wburst_t d);
      if (in_ring(d.addr)) begin
        dv_wb e;
        check(d.len == 1, $sformatf("descriptor write-back at 0x%08h of %0d beats", d.addr, d.len));
        if (model.wb_q.size() == 0) begin
          fail($sformatf("unexpected descriptor write-back at 0x%08h: %032h", d.addr, d.data[0]));
          return;
        end
        e = model.wb_q.pop_front();
        writebacks++;
        if (e.is_angle) model.angle_written_back(e.addr, d.aw_cycle);
        check(d.addr == e.addr, $sformatf("write-back at 0x%08h, expected descriptor 0x%08h",
                                          d.addr, e.addr));
        for (int k = 0; k < 3; k++)
        check(d.data[0][32*k+:32] == e.w[k], $sformatf("write-back 0x%08h word %0d: %08h, expected %08h",
                                                     d.addr, k, d.data[0][32*k+:32], e.w[k]));
        if (e.check_point_field)
          check(d.data[0][127:96] == e.w[3], $sformatf("write-back 0x%08h status %08h, expected %08h",
                                                     d.addr, d.data[0][127:96], e.w[3]));
        else
          check(d.data[0][111:96] == e.w[3][15:0], $sformatf(
                "write-back 0x%08h status %08h, expected low half %04h", d.addr, d.data[0][127:96],
                e.w[3][15:0]));
        model.int_must[IRQ_DESC_DONE] = 1;
        model.wb_b_pending++;
        if (e.pt != null && e.pt.state == PT_CLAIMED) begin
          check(model.claim_q.size() > 0 && model.claim_q[0] == e.pt,
                $sformatf("point %0d written back out of order", e.pt.num));
          if (model.claim_q.size() > 0 && model.claim_q[0] == e.pt) void'(model.claim_q.pop_front());
          check_point(e.pt, d.last_cycle);
        end
        return;
      end
      begin
        dv_point p = owner(d.addr, d.resp != 0);
        int off;
        if (p == null) begin
          fail($sformatf("write of %0d beats to 0x%08h owned by no claimed point", d.len, d.addr));
          return;
        end
        off = d.addr - p.buf_addr;
        check(d.aw_cycle > p.close_cycle, $sformatf("point %0d written at cycle %0d before its close %0d",
                                                    p.num, d.aw_cycle, p.close_cycle));
        if (off < model.rec_area(p)) begin
          int ch = off / model.rec_bytes(p);
          check(off % 64 == 0 && d.len == 4, $sformatf("record write at offset %0d of %0d beats", off,
                                                       d.len));
          for (int c = ch + 1; c < 64; c++)
          check(p.rec_writes[c] == 0, $sformatf("point %0d record %0d written after record %0d",
                                                p.num, ch, c));
          p.rec_writes[ch]++;
          if (p.cfg.xyz) p.rec_halves[ch][(off / 64) % 2]++;
          if (p.first_rec_cycle < 0 || d.aw_cycle < p.first_rec_cycle) p.first_rec_cycle = d.aw_cycle;
          p.last_rec_cycle = d.last_cycle;
        end else begin
          check(p.cfg.dump, $sformatf("point %0d: dump write at offset %0d without DUMP", p.num, off));
          if (p.zoom && p.dump_writes == 0) check_first_dump(p, d);
          p.dump_writes++;
        end
      end
    endfunction
  endclass

  // environment and tests

  class lrp_env;
    virtual lrp_tb_if vif;
    tb_memory mem;
    lrp_model model;
    lrp_plant plant;
    stream_driver stream;
    temp_sensor temp;
    apb_master apb;
    axi_slave axi;
    firmware fw;
    scoreboard sb;
    code_driver code;
    // the front end asks the code port for the delay of every planted shot and fires it with the answer
    bit coded = 0;
    // percentage of coded shots whose request waits for the shot's slot
    int unsigned late_pct = 0;
    longint max_cycles = 400000;
    bit stop_loop = 0;
    bit [7:0] tag = 8'h10;
    int unsigned table_loads = 0;
    int unsigned table_starts = 0;
    bit [31:0] last_apb_rdata;
    // check_counters reads CNT_ZOOM_GUARD and CNT_ZOOM_OUT too, set by zoom_config, and CNT_COINC_DROP, set by the
    // tests of the coincidence filter
    bit zoom_regs = 0;
    bit coinc_regs = 0;

    // scene parameters drawn by the test, and requests held for their slot
    string test_name;
    lrp_rng rng;
    lrp_rng late_rng;

    function new(virtual lrp_tb_if vif, string test_name);
      this.vif = vif;
      this.test_name = test_name;
      rng = new(test_name);
      late_rng = new("code_late");
      mem = new();
      model = new(mem);
      plant = new();
      stream = new(vif);
      temp = new(vif);
      apb = new(vif);
      axi = new(vif, mem);
      fw = new(apb, mem);
      sb = new(model, mem);
      code = new(vif, model);
      stream.plant = plant;
    endfunction

    // A process that a test forks, or a loop whose passes follow the design's timing, draws from a generator of
    // its own, so that neither the order of the processes nor the timing moves the test's other draws.
    function lrp_rng process_rng(string what);
      lrp_rng r = new({test_name, ".", what});
      return r;
    endfunction

    function bit [31:0] code_cfg();
      return model.regs[REG_CODE_CFG];
    endfunction

    // cycle loop

    // cycles left with the reset pin low
    int unsigned rst_count = 0;
    // first cycle out of reset (cycle 0) of the latest reset
    longint out_of_reset_cycle = -1;

    // Inputs are driven at time 0 and then at every falling edge, and sampled
    // at the rising edge. The pin follows rst_count, so a reset asked for at
    // time 0 holds it low from cycle 0. The BFMs follow the block's reset.
    task run_loop();
      bit live;
      bit was_in_reset = 1;
      forever begin
        vif.rst_pin_n <= (rst_count == 0);
        if (rst_count > 0) rst_count--;
        live = (vif.rst_n === 1'b1);
        stream.drive(live);
        code.drive(live);
        apb.drive(live);
        axi.drive(live);
        temp.drive();

        @(posedge vif.clk);
        model.now = vif.cycle;
        // a request of this cycle sees CODE_CFG before the writes of this cycle
        code.sample();
        if (!vif.rst_n) model.reset();
        if (vif.rst_n) begin
          if (was_in_reset) out_of_reset_cycle = vif.cycle;
          model.apply_flush();
          if (model.fact_pending && model.fact_end_at >= 0 && vif.cycle >= model.fact_end_at) model.factory_done();
          // register writes of this cycle count for a point starting now, ARM only from the next
          apb.sample();
          monitor_apb();
          // the code of the marker's cycle is what a point starting there latches, and so is the scan angle
          model.on_temp(vif.temp_code);
          model.on_scan(vif.scan_angle);
          monitor_ports();
          model.apply_arm();
          stream.sample();
          axi.sample();
          monitor_axi();
        end else begin
          stream.sample();
          apb.sample();
          axi.sample();
        end
        was_in_reset = !vif.rst_n;
        // a factory run is seen to end by its interrupt, which its test enables
        if (model.fact_pending && vif.irq && vif.rst_n) model.factory_done();
        @(negedge vif.clk);
      end
    endtask

    task watchdog();
      while (vif.cycle < max_cycles) @(posedge vif.clk);
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
    endtask

    longint low_start = -1;
    longint last_wb_b_cycle = -1;

    function void monitor_ports();
      bit rdy = vif.tdc_ready[0];
      if ($test$plusargs("dbg_ready")) begin
        if (!rdy && low_start < 0) low_start = vif.cycle;
        if (rdy && low_start >= 0) begin
          if (vif.cycle - low_start > 20)
            $display("ready low for %0d cycles from cycle %0d, markers sent %0d, model points %0d",
                     vif.cycle - low_start, low_start, stream.sent_markers, model.points.size());
          low_start = -1;
        end
      end
      if (vif.mrk_valid && vif.mrk_ready) model.on_marker(vif.mrk_tag);
      for (int l = 0; l < 4; l++) if (vif.tdc_valid[l] && rdy) model.on_event(vif.tdc_data[l]);
    endfunction

    function bit is_dynamic(bit [11:0] a);
      return a == REG_STATUS || a == REG_TEMP_STATUS || a == REG_CAL_STATUS || a == REG_DESC_TAIL ||
          a == REG_DROP_COUNT || a == REG_DMA_STATUS || a == REG_DMA_ERR_ADDR ||
          a == REG_INT_STATUS || a == REG_HEALTH_STATUS || a == REG_HEALTH_CHAN ||
          a == REG_TBL_DATA || (a >= REG_CNT_ACCEPTED && a <= REG_CNT_ZOOM_OUT) ||
          a == REG_CAL_FAIL0 || a == REG_CAL_FAIL1 || a == REG_CAL_FAIL2 || a == REG_CAL_CTRL ||
          a == REG_STUCK_MAP0 || a == REG_STUCK_MAP1 || a == REG_CNT_COINC_DROP || a == REG_CNT_LOCAL_REJECT;
    endfunction

    function void monitor_apb();
      while (apb.completed.size() > 0) begin
        apb_done_t d = apb.completed.pop_front();
        if ($test$plusargs("dbg_apb"))
          $display("apb cycle %0d %s 0x%03h %08h err %0d markers %0d", d.cycle, d.write ? "write" : "read",
                   d.addr, d.write ? d.wdata : d.rdata, d.err, stream.sent_markers);
        if (d.write) begin
          bit exp;
          // a ring register write refused while a descriptor may be read ahead changes nothing
          if (d.err && model.locked_by_read_ahead(d.addr, d.cycle - 1)) exp = 1;
          else exp = model.apb_write(d.addr, d.wdata);
          check(d.err == exp, $sformatf("apb write 0x%03h = %08h: PSLVERR %0d, expected %0d", d.addr,
                                        d.wdata, d.err, exp));
        end else begin
          bit [31:0] v;
          bit known;
          bit exp = model.apb_read(d.addr, v, known);
          check(d.err == exp, $sformatf("apb read 0x%03h: PSLVERR %0d, expected %0d", d.addr, d.err,
                                        exp));
          if (!exp && known && !is_dynamic(d.addr))
            check(d.rdata == v, $sformatf("apb read 0x%03h: %08h, expected %08h", d.addr, d.rdata, v));
          if (!exp && d.addr >= REG_ECC_STATUS && d.addr <= REG_ECC_INJECT) begin
            string why;
            why = upset.read_error(d.addr, d.rdata, d.cycle);
            check(why == "", $sformatf("read in cycle %0d: %s", d.cycle, why));
          end
          if (d.addr == REG_ANGLE_STATUS && !known) begin
            string why;
            why = model.angle_status_error(d.rdata);
            check(why == "", $sformatf("ANGLE_STATUS read in cycle %0d: %08h, %s", d.cycle, d.rdata, why));
          end
          // the current code is exact in every cycle, the code of the last start only away from a start
          if (d.addr == REG_TEMP_STATUS)
            check(d.rdata[11:0] == v[11:0], $sformatf("TEMP_STATUS read in cycle %0d: code %03h, expected %03h",
                                                      d.cycle - 1, d.rdata[11:0], v[11:0]));
        end
      end
    endfunction

    function void monitor_axi();
      while (axi.rstart.size() > 0) begin
        axi_rburst_t s = axi.rstart.pop_front();
        if ($test$plusargs("dbg_apb") && s.len == 1)
          $display("descriptor read 0x%08h at cycle %0d", s.addr, vif.cycle);
      end
      while (axi.rdone.size() > 0) begin
        axi_rburst_t s = axi.rdone.pop_front();
        if (s.len == 1) model.desc_read_done(s.last_cycle);
        model.angle_read(s.addr, s.len, s.resp);
        // the load starts once its descriptor is read, although the image may wait for snapshots
        foreach (model.table_descs[i])
        if (s.len == 1 && s.addr == model.table_descs[i]) begin
          model.table_load_begin(model.table_desc_bufs[i]);
          table_starts++;
          if ($test$plusargs("dbg_apb"))
            $display("table load of 0x%08h begins at cycle %0d", model.table_desc_bufs[i], vif.cycle);
          model.table_descs.delete(i);
          model.table_desc_bufs.delete(i);
          break;
        end
        foreach (model.table_bufs[i]) begin
          bit [31:0] t = model.table_bufs[i];
          if (s.addr <= t + TBL_IMAGE_BYTES - 16 && s.addr + 16 * s.len > t + TBL_IMAGE_BYTES - 16) begin
            model.table_load_done(t);
            table_loads++;
            if ($test$plusargs("dbg_apb")) $display("table load of 0x%08h ends at cycle %0d", t, vif.cycle);
            model.table_bufs.delete(i);
            break;
          end
        end
      end
      while (axi.bdone.size() > 0) begin
        axi_b_t b = axi.bdone.pop_front();
        if (sb.in_ring(b.addr)) begin
          model.wb_answered(b.due);
          last_wb_b_cycle = b.due;
        end
      end
      while (axi.wdone.size() > 0) begin
        if ($test$plusargs("dbg_apb") && axi.wdone[0].len == 1)
          $display("write-back 0x%08h at cycle %0d", axi.wdone[0].addr, vif.cycle);
        sb.on_write(axi.wdone.pop_front());
      end
    endfunction

    // utilities

    task cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    // pin low for len cycles from the next falling edge, back once the block is in reset
    task reset_begin(int len = 20);
      rst_count = len;
      while (vif.rst_n) @(posedge vif.clk);
    endtask

    // after reset_begin, back at the end of cycle 1
    task reset_end();
      while (rst_count > 0 || !vif.rst_n) @(posedge vif.clk);
      @(posedge vif.clk);
    endtask

    task reset(int len = 20);
      reset_begin(len);
      reset_end();
    endtask

    task wait_init();
      bit [31:0] s;
      int n = 0;
      do begin
        apb.read(REG_STATUS, s);
        n++;
        if (!s[2]) cycles(100);
      end while (!s[2] && n < 60);
      check(s[2], "STATUS.INIT_DONE never set");
    endtask

    task write(bit [11:0] a, bit [31:0] d);
      apb.write(a, d);
    endtask

    task read(bit [11:0] a, output bit [31:0] d);
      apb.read(a, d);
    endtask

    task expect_reg(bit [11:0] a, bit [31:0] exp, bit [31:0] mask = '1, string what = "");
      bit [31:0] d;
      apb.read(a, d);
      check((d & mask) == (exp & mask), $sformatf("register 0x%03h %s: %08h, expected %08h (mask %08h)",
                                                  a, what, d, exp, mask));
    endtask

    function void new_shot(bit [31:0] words[$], int gap = 0, bit marker = 1);
      tb_shot s = new();
      s.words = words;
      s.tag = tag;
      s.gap_before = gap;
      s.send_marker = marker;
      tag++;
      stream.shots.push_back(s);
    endfunction

    function void plant_shots(int n, int gap = 0);
      for (int i = 0; i < n; i++) begin
        bit [31:0] w[$];
        if (coded) begin
          new_coded_shot(gap);
          continue;
        end
        plant.gen_shot(tag, w);
        new_shot(w, gap);
      end
    endfunction

    // a shot drawn at its slot, its delay asked of the code port now
    function void new_coded_shot(int gap = 0);
      coded_shot s;
      bit hold = late_pct > 0 && late_rng.range(99, 0) < late_pct;
      s = new();
      s.tag = tag;
      s.gap_before = gap;
      s.ask = code.ask(tag, hold);
      tag++;
      stream.shots.push_back(s);
    endfunction

    function void sync_shot();
      bit [31:0] none[$];
      new_shot(none, 4);
    endfunction

    task wait_stream_idle(longint limit = 0);
      while (!stream.idle()) @(posedge vif.clk);
    endtask

    task wait_markers(longint n);
      while (stream.sent_markers < n) @(posedge vif.clk);
    endtask

    // the usual start: ring, table, configuration
    task bring_up(bit [31:0] frame_cfg = 32'h0004_0020, bit [31:0] gate = 32'h03ff_0018,
                  int ring = 64);
      temp.code = plant.temp_code();
      cycles(4);
      wait_init();
      fw.setup_ring(ring);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame_cfg);
      write(REG_FRAME_GATE, gate);
      write(REG_REF_WIN, {6'b0, 10'd400, 6'b0, 10'd0});
    endtask

    // angle tables and the transform

    // post an angle image and wait until it has been read and its descriptor written back
    task load_angle(lrp_angle_table t);
      int images = model.angle_images.size();
      fw.post_angle(t);
      while (model.angle_images.size() == images && vif.cycle < max_cycles) cycles(10);
      cycles(200);
    endtask

    // XYZ_CFG.ENABLE, shadowed: it holds from the next point start
    task xyz_config(bit enable);
      write(REG_XYZ_CFG, 32'(enable));
    endtask

    task load_table(lrp_table t);
      int loads0 = table_loads;
      fw.post_table(t);
      while (table_loads == loads0 && vif.cycle < max_cycles) cycles(10);
      // the write-back follows the last read
      cycles(200);
    endtask

    task post_points(int n, bit dump = 0, bit zoom = 0);
      repeat (n) fw.post_point(dump, zoom);
    endtask

    // zoom points

    // shot period for a laser rate, rounded up to whole cycles
    function void shot_rate(real khz);
      stream.shot_period = int'($ceil(1.0e6 / (khz * CLK_NS)));
    endfunction

    // wait until a change of ENABLE is allowed (ARM must be clear already)
    task wait_disarmed_idle(int limit = 200000);
      bit [31:0] st;
      longint t0 = vif.cycle;
      do begin
        apb.read(REG_STATUS, st);
        if (st[0] || st[11:8] != 0) cycles(64);
      end while ((st[0] || st[11:8] != 0) && vif.cycle - t0 < limit);
      check(!st[0] && st[11:8] == 0, $sformatf("STATUS %08h: still running or a context in use", st));
    endtask

    // ZOOM_CFG and the plant's timestamp width. FRAME_CFG.SHOTS must already be at least 2 COARSE_SHOTS.
    task zoom_config(bit enable, int coarse_shots = 8, int min_count = 4);
      bit [31:0] v = 32'(enable) | (32'(coarse_shots) << 8) | (32'(min_count) << 16);
      if (enable != model.regs[REG_ZOOM_CFG][0]) wait_disarmed_idle();
      write(REG_ZOOM_CFG, v);
      check(model.regs[REG_ZOOM_CFG] == v, $sformatf("ZOOM_CFG %08h refused (FRAME_CFG %08h)", v,
                                                     model.regs[REG_FRAME_CFG]));
      plant.long_range = enable;
      zoom_regs = 1;
    endtask

    task zoom_gate(int gate_lo = 24, int gate_hi = 2047);
      write(REG_FRAME_GATE, (32'(gate_hi) << 16) | 32'(gate_lo));
    endtask

    // bring_up for zoom points, with the gate to 2,047, ENABLE set and 200 kHz shots
    task zoom_bring_up(bit [31:0] frame_cfg = 32'h0004_0020, int gate_lo = 24, int coarse_shots = 8,
                       int min_count = 4, real shot_khz = 200.0, int ring = 64);
      bring_up(frame_cfg, (32'd2047 << 16) | 32'(gate_lo), ring);
      zoom_config(1, coarse_shots, min_count);
      shot_rate(shot_khz);
    endtask

    task arm();
      write(REG_CTRL, 1);
      cycles(8);
    endtask

    // n points of shots, disarmed during the last one
    task run_points(int npoints, int shots, int gap = 0, bit plant_events = 1);
      longint m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int p = 0; p < npoints; p++) begin
        if (plant_events) plant_shots(shots, gap);
        else for (int s = 0; s < shots; s++) begin
          bit [31:0] none[$];
          new_shot(none, gap);
        end
      end
      wait_markers(m0 + 1 + (npoints - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
    endtask

    task quiesce(int limit = 60000);
      longint t0 = vif.cycle;
      while ((model.wb_q.size() > 0 || model.claim_q.size() > 0 || !stream.idle() ||
              axi.b_outstanding > 0 || axi.arq.size() > 0) && vif.cycle - t0 < limit)
        cycles(16);
      // dropped points are still swept: wait until no context is in use and the DMA is idle
      begin
        bit [31:0] st;
        do begin
          cycles(64);
          apb.read(REG_STATUS, st);
        end while ((st[11:8] != 0 || st[6] || st[0]) && vif.cycle - t0 < limit);
      end
      cycles(200);
      check(model.wb_q.size() == 0, $sformatf("%0d descriptor write-backs never seen (next at 0x%08h)",
                                              model.wb_q.size(),
                                              model.wb_q.size() ? model.wb_q[0].addr : 0));
      check(model.claim_q.size() == 0, $sformatf("%0d claimed points never written back",
                                                 model.claim_q.size()));
    endtask

    bit [11:0] health_regs[] = '{REG_HEALTH_CHAN, REG_STUCK_MAP0, REG_STUCK_MAP1};
    bit [11:0] ecc_regs[] = '{REG_ECC_STATUS, REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE, REG_ECC_COUNT_COEF,
                              REG_ECC_COUNT_DUMP, REG_ECC_LOG, REG_ECC_INJECT};

    // counters and status against the model, when nothing moves
    task check_counters(bit overrun_zero = 1);
      string names[15] = '{"ACCEPTED", "TAG_ERR", "CHAN_ERR", "TDC_ERR", "GATED", "DISARMED",
                           "SATURATED", "MARKER_ERR", "MARKER_DISARMED", "OVERRUN", "POINTS",
                           "REF_MISSING", "REF_DOUBLE", "ZOOM_GUARD", "ZOOM_OUT"};
      bit [31:0] d;
      for (int i = 0; i < 15; i++) begin
        if (i >= model.CNT_ZOOM_GUARD && !zoom_regs) continue;
        apb.read(12'(REG_CNT_ACCEPTED + 4 * i), d);
        if (i == model.CNT_OVERRUN) begin
          if (overrun_zero) check(d == 0, $sformatf("CNT_OVERRUN %0d, expected 0", d));
          else $display("info: CNT_OVERRUN = %0d", d);
        end else
          check(d == model.sat32(model.cnt[i]), $sformatf("CNT_%s %0d, expected %0d", names[i], d,
                                                         model.cnt[i]));
      end
      apb.read(REG_DROP_COUNT, d);
      check(d == model.drop_count, $sformatf("DROP_COUNT %0d, expected %0d", d, model.drop_count));
      if (coinc_regs) begin
        apb.read(REG_CNT_COINC_DROP, d);
        check(d == model.sat32(model.coinc_drops), $sformatf("CNT_COINC_DROP %0d, expected %0d", d,
                                                            model.coinc_drops));
      end
      apb.read(REG_CNT_LOCAL_REJECT, d);
      check(d == model.sat32(model.local_rejects), $sformatf("CNT_LOCAL_REJECT %0d, expected %0d", d,
                                                            model.local_rejects));
      apb.read(REG_DESC_TAIL, d);
      check(d == model.tail, $sformatf("DESC_TAIL %0d, expected %0d", d, model.tail));
      apb.read(REG_DMA_STATUS, d);
      check(d[0] == model.halted, $sformatf("DMA_STATUS.HALTED %0d, expected %0d", d[0], model.halted));
      check(d[1] == 0, "DMA_STATUS.BUSY set when idle");
      check(d[2] == model.flush_refused, $sformatf("DMA_STATUS.FLUSH_REFUSED %0d, expected %0d", d[2],
                                                   model.flush_refused));
      apb.read(REG_INT_STATUS, d);
      check((d & model.int_must) == model.int_must, $sformatf("INT_STATUS %03h lacks bits %03h", d,
                                                              model.int_must));
      check((d & ~(model.int_must | model.int_may | (overrun_zero ? 12'h0 : 12'h120))) == 0,
            $sformatf("INT_STATUS %03h has unexpected bits (expected %03h)", d, model.int_must));
      begin
        bit [31:0] h;
        bit [31:0] v;
        bit known;
        apb.read(REG_HEALTH_STATUS, h);
        check((h & model.health_must) == model.health_must &&
              (h & ~(model.health_must | model.health_may | (overrun_zero ? 6'h0 : 6'h10))) == 0,
              $sformatf("HEALTH_STATUS %02h, expected %02h (may %02h)", h, model.health_must,
                        model.health_may));
        foreach (health_regs[i]) begin
          void'(model.apb_read(health_regs[i], v, known));
          apb.read(health_regs[i], h);
          check(h == v, $sformatf("register 0x%03h %08h, expected %08h", health_regs[i], h, v));
        end
      end
      // memory protection, checked by the read monitor
      foreach (ecc_regs[i]) begin
        bit [31:0] e;
        apb.read(ecc_regs[i], e);
      end
      check(vif.irq == ((d & model.regs[REG_INT_ENABLE]) != 0), $sformatf(
            "o_irq %0d with INT_STATUS %03h INT_ENABLE %03h", vif.irq, d, model.regs[REG_INT_ENABLE]));
      apb.read(REG_STATUS, d);
      check(d[0] == 0 && d[2] == 1 && d[11:8] == 0 && d[13:12] == 3,
            $sformatf("STATUS %08h when idle, expected RUNNING 0, INIT_DONE 1, no context, both buffers free", d));
    endtask

    task finish();
      $display("scene digest %016h items %0d", plant.digest.value(), plant.digest.items);
      $display("summary: points checked %0d, records %0d, dumps %0d, write-backs %0d, checks %0d, failures %0d",
               sb.points_checked, sb.records_checked, sb.dumps_checked, sb.writebacks, tb_checks,
               tb_errors);
      if (sb.points_checked > 0)
        $display("record latency: worst %0d cycles (%0.2f us) to the last record, %0d cycles (%0.2f us) to the write-back",
                 sb.worst_latency, sb.worst_latency * CLK_NS / 1000.0, sb.worst_wb_latency,
                 sb.worst_wb_latency * CLK_NS / 1000.0);
      if (sb.long_records_checked > 0)
        $display("%s", $sformatf({"long records: %0d, echoes with coordinates %0d, points with an angle image %0d, ",
                                  "under NO_ANGLE %0d, images left out as cancelled %0d"}, sb.long_records_checked,
                                 sb.xyz_echoes_checked, sb.angle_points, sb.no_angle_points, sb.cancelled_skips));
      if (model.unmodeled != "") fail({"the model does not cover: ", model.unmodeled});
      if (tb_errors == 0 && tb_checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    endtask

    `include "lrp_tests.svh"
  endclass

endpackage
