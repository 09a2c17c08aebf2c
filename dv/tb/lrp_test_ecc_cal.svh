    // memory protection: reference, calibration, coincidence, reset and throughput

    localparam real ECC_REF_SHIFT_NS = 3.0;
    localparam int ECC_TABLE_CLEAR_CYCLES = 1072;
    localparam int ECC_HIST_DATA_BITS = 25;
    localparam int ECC_TABLE_DATA_BITS = 32;
    localparam int ECC_GATE_LO = 24;
    // a receive bin below the gate, which no event reaches
    localparam int ECC_EMPTY_BIN = 5;
    localparam bit [31:0] ECC_CFG_RESET = 32'h0000_0603;

    // upset injector

    task ecc_flip(int cls, int inst, int word, bit [ECC_CODE_MAX-1:0] mask);
      upset.upset_flip(cls, inst, word, 39'(mask));
    endtask

    function bit [ECC_CODE_MAX-1:0] ecc_state(int cls, int inst, int word, output longint write_cycle);
      bit [38:0] state;
      void'(upset.word_state(cls, inst, word, state, write_cycle));
      return ECC_CODE_MAX'(state);
    endfunction

    function bit ecc_read_ue(int cls, int inst, int word, longint from);
      foreach (upset.ue_reads[i]) begin
        if (upset.ue_reads[i].cls == cls && upset.ue_reads[i].inst == inst && upset.ue_reads[i].word == word &&
            upset.ue_reads[i].cycle >= from) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // two adjacent check bits, so that the data bits read are those written
    function bit [ECC_CODE_MAX-1:0] ecc_check_pair(int data_bits, int at);
      return ECC_CODE_MAX'(3) << (data_bits + at);
    endfunction

    function bit [ECC_CODE_MAX-1:0] ecc_single_bit(int code_bits, lrp_rng r);
      return ECC_CODE_MAX'(1) << r.range(code_bits - 1, 0);
    endfunction

    // histogram words

    function int ecc_bank(int ch);
      return (ch < 64) ? ch % 8 : 8 + ch - 64;
    endfunction

    function int ecc_hist_inst(int ch, int buffer, int bin);
      return 8 * ecc_bank(ch) + 4 * buffer + bin % 4;
    endfunction

    function int ecc_hist_word(int ch, int bin);
      return (1024 * ((ch < 64) ? ch / 8 : 0) + bin) / 4;
    endfunction

    // A double flip in a bin of channel ch in the buffer of point num, while that point accumulates. Points
    // alternate between the buffers from buffer 0 after reset, so point num owns buffer num mod 2.
    task ecc_mark(int num, int ch, int bin);
      int at = rng.range(4, 0);
      check(model.cur != null && model.cur.num == num, $sformatf(
            "ecc: point %0d should be accumulating at cycle %0d, the model has point %0d", num, vif.cycle,
            model.cur == null ? -1 : model.cur.num));
      ecc_flip(ECC_HIST, ecc_hist_inst(ch, num % 2, bin), ecc_hist_word(ch, bin),
               ecc_check_pair(ECC_HIST_DATA_BITS, at));
      if (!model.ecc_hist_plan.exists(num)) model.ecc_hist_plan[num] = '0;
      model.ecc_hist_plan[num][ch] = 1;
    endtask

    // peak bin of a reference channel in the last point the model closed
    function int ecc_ref_peak(int ch);
      dv_point p = model.points[model.points.size()-1];
      int best = p.cfg.ref_lo;
      for (int b = p.cfg.ref_lo; b <= p.cfg.ref_hi; b++) if (p.h[ch][b] > p.h[ch][best]) best = b;
      return best;
    endfunction

    // table words

    // The copy that holds the active table. The table clear writes both copies in one cycle, a load writes the
    // shadow copy, which a later point start makes active, and the factory group writes the active copy, so away
    // from a pending swap the active copy is the one written last.
    function int ecc_active_copy(int word);
      longint written[2];
      for (int c = 0; c < 2; c++) void'(ecc_state(ECC_TABLE, c, word, written[c]));
      check(written[0] != written[1], $sformatf("ecc: both table copies of word %0d written in cycle %0d", word,
                                                written[0]));
      return (written[1] > written[0]) ? 1 : 0;
    endfunction

    // a double flip in two check bits of a word of the active copy
    task ecc_table_upset(int word, output int copy);
      copy = ecc_active_copy(word);
      ecc_flip(ECC_TABLE, copy, word, ecc_check_pair(ECC_TABLE_DATA_BITS, rng.range(5, 0)));
      model.ecc_table_upset(model.active, word);
    endtask

    // record bytes as written

    function byte unsigned ecc_rec8(dv_point p, int ch, int i);
      return mem.read8(p.buf_addr + model.rec_bytes(p) * ch + i);
    endfunction

    // records of a point whose HIST_ECC and CAL_ECC bits are as given, for every channel
    function int ecc_records_with(dv_point p, bit hist, bit cal);
      int n = 0;
      for (int ch = 0; ch < 64; ch++) begin
        byte unsigned b = ecc_rec8(p, ch, 7);
        if (b[3] == hist && b[4] == cal) n++;
      end
      return n;
    endfunction

    // Records written that differ from the model's, which knows the planted words. The scoreboard checks only
    // the flags of a record whose channel an uncorrectable read marks, so the tests compare every byte here.
    function int ecc_records_off(dv_point p);
      int n = 0;
      for (int ch = 0; ch < 64; ch++) begin
        bit same = 1;
        for (int b = 0; b < 64; b++) if (ecc_rec8(p, ch, b) != p.rec[ch][b]) same = 0;
        if (!same) begin
          n++;
          if (n <= 3) fail(sb.rec_diff(p, ch, p.buf_addr + model.rec_bytes(p) * ch));
        end
      end
      return n;
    endfunction

    // The table scrubber would read a planted table word in a point that never uses it, and the scoreboard maps a
    // table read to the latest point started, so the tests that plant table words turn the scrubber off.
    task ecc_table_scrub_off();
      write(REG_ECC_CFG, ECC_CFG_RESET & ~32'h1);
    endtask

    task ecc_wait_mid(longint m0, int index, int shots);
      wait_markers(m0 + 1 + index * shots + shots / 2);
    endtask

    // the model's record rules on cases worked from the specification

    function void ecc_model_cases();
      int unsigned saved[string] = model.stat;
      dv_point p0 = new(0);
      dv_point p1 = new(1);
      dv_point r = new(2);
      lrp_table zero = new();
      bit track_valid = model.track_valid;
      longint track_f = model.track_f;
      lrp_table track_tbl = model.track_tbl;
      dv_point coinc_last = model.coinc_last;
      longint drops = model.coinc_drops;
      byte unsigned b;

      // Channel 5 has no support of its own. Channel 4 marked in point 1 and channel 5 marked in point 0 are
      // absent and give it two, so it passes NEED 2 and carries HIST_ECC, as channel 4 does. Channel 3 beside the
      // marked channel has only a candidate the centroid dropped, and channel 6 no marked neighbour.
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
      p0.ecc_marked[5] = 1;
      p0.cands[5].push_back(coinc_cand(0, 9000, 9, 400));
      p1.ecc_marked[4] = 1;
      p1.cands[3].push_back(coinc_cand(0, 0, 0, 300, 1));
      p1.cands[4].push_back(coinc_cand(0, 5000, 9, 300));
      p1.cands[5].push_back(coinc_cand(0, 1000, 9, 100));
      p1.cands[6].push_back(coinc_cand(0, 7000, 9, 200));
      model.coinc_last = p0;
      model.coinc(p1);
      check(p1.cands[5][0].support == 2 && p1.cands[5][0].pass && !p1.cands[5][0].removed, $sformatf(
            "ecc model case: channel 5 support %0d pass %0d, expected 2 and 1", p1.cands[5][0].support,
            p1.cands[5][0].pass));
      check(p1.cands[6][0].support == 0 && p1.cands[6][0].removed, "ecc model case: channel 6 should be removed");
      for (int ch = 3; ch <= 6; ch++) begin
        b = p1.rec[ch][7];
        check(b[3] == (ch == 4 || ch == 5) && !b[4], $sformatf("ecc model case: channel %0d HIST_ECC %0d CAL_ECC %0d",
                                                              ch, b[3], b[4]));
      end

      // A marked channel 64 leaves channel 65 alone, and the point leaves the drift filter as it was.
      r.cfg = model.decode_cfg();
      r.cfg.track = 1;
      r.cfg.ref_lo = 0;
      r.cfg.ref_hi = 100;
      r.cfg.ref_min = 1;
      foreach (zero.w[i]) zero.w[i] = 0;
      r.tbl = zero;
      r.h[64][10] = 5;
      r.h[65][20] = 5;
      r.ecc_marked[64] = 1;
      r.ecc_all = 1;
      model.track_valid = 1;
      model.track_f = 4096 * 7;
      model.track_tbl = zero;
      model.reference(r);
      check(!r.have_ref[0] && r.have_ref[1] && !r.ref_lost && r.t_ref == r.ref_time[1], $sformatf(
            "ecc model case: reference have %0d%0d lost %0d t_ref %0d, expected channel 65 alone at %0d",
            r.have_ref[0], r.have_ref[1], r.ref_lost, r.t_ref, r.ref_time[1]));
      check(r.t_use == r.t_ref && !r.drift && model.track_f == 4096 * 7 && model.track_valid,
            "ecc model case: an all-channel ECC point moved the drift filter");

      model.track_valid = track_valid;
      model.track_f = track_f;
      model.track_tbl = track_tbl;
      model.coinc_last = coinc_last;
      model.coinc_drops = drops;
      model.stat = saved;
    endfunction

    // reference and table upsets under TRACK

    task ecc_ref_track();
      int n = 10;
      int shots = 32;
      int copy;
      int word;
      longint m0;
      lrp_table t2;
      longint f = 0;
      bit f_valid = 0;
      int moved = 0;
      reset();
      scene_surfaces(1, 2, 4.0, 12.0);
      bring_up(frame(shots, 4), gate_reg(ECC_GATE_LO, 1023));
      ecc_table_scrub_off();
      write(REG_TRACK_CFG, 48);
      write(REG_CAL_CTRL, 32'h0000_0302 | (2 << 4));

      // a second load of the same table, behind point 6, clears the upset of the active copy
      post_points(7);
      t2 = model.active.copy();
      fw.post_table(t2);
      post_points(n - 7 + 1);

      // Point 2 has channel 64 marked and channel 65 late, point 4 both reference channels marked, point 6 (and
      // point 7 until the second load is swapped in) an uncorrectable word of row 64. The late references make
      // a filter update visible in the later points.
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int p = 0; p < n; p++) begin
        plant.ref_extra_ns[0] = (p == 6 || p == 7) ? ECC_REF_SHIFT_NS : 0.0;
        plant.ref_extra_ns[1] = (p == 2 || p == 6 || p == 7) ? ECC_REF_SHIFT_NS : 0.0;
        plant_shots(shots);
      end
      plant.ref_extra_ns[0] = 0.0;
      plant.ref_extra_ns[1] = 0.0;
      ecc_wait_mid(m0, 2, shots);
      ecc_mark(2, 64, ecc_ref_peak(64));
      ecc_wait_mid(m0, 4, shots);
      ecc_mark(4, 64, ecc_ref_peak(64));
      ecc_mark(4, 65, ecc_ref_peak(65));
      ecc_wait_mid(m0, 5, shots);
      word = 16 * 64 + model.ecc_snapshot_row(model.cur);
      ecc_table_upset(word, copy);
      wait_markers(m0 + 1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == n, $sformatf("ecc_ref: %0d points delivered, expected %0d", sb.points_checked, n));
      check(table_loads == 2, $sformatf("ecc_ref: %0d table loads, expected 2", table_loads));
      if (model.points.size() < n) return;

      // flags as written, against the rule
      for (int i = 0; i < n; i++) begin
        dv_point p = model.points[i];
        bit hist = (i == 2 || i == 4);
        bit cal = p.ecc_cal_all;
        byte unsigned flags = ecc_rec8(p, 0, 4);
        check(ecc_records_off(p) == 0, $sformatf("ecc_ref: point %0d has records other than the model's", i));
        check(ecc_records_with(p, hist, cal) == 64, $sformatf(
              "ecc_ref: point %0d has %0d of 64 records with HIST_ECC %0d and CAL_ECC %0d", i,
              ecc_records_with(p, hist, cal), hist, cal));
        if (p.ecc_all) begin
          check(p.t_use == p.t_ref && !p.drift, $sformatf("ecc_ref: model point %0d updates the filter", i));
          check(!flags[3], $sformatf("ecc_ref: point %0d record carries DRIFT", i));
        end
      end
      check(model.points[2].ecc_all && !model.points[2].have_ref[0] && model.points[2].have_ref[1] &&
            !model.points[2].ref_lost, "ecc_ref: model point 2 should estimate from channel 65 alone");
      check(model.points[4].ref_lost, "ecc_ref: model point 4 should be REF_LOST");
      check(model.points[6].ecc_cal_all && !model.points[5].ecc_all && !model.points[n-1].ecc_all,
            "ecc_ref: model points 6 and 9 should be read with and without the upset");

      // the same filter fed by the flagged points too would move a later point
      for (int i = 0; i < n; i++) begin
        dv_point p = model.points[i];
        longint e = longint'(p.t_ref) - p.t_nom;
        if (p.ref_lost) continue;
        if (i > 0 && p.tbl != model.points[i-1].tbl) f_valid = 0;
        if (!f_valid) f = 4096 * e;
        else f = f + ((4096 * e - f) >>> p.cfg.track_shift);
        f_valid = 1;
        if (!p.ecc_all && p.t_nom + int'((f + 2048) >>> 12) != p.t_use) moved++;
      end
      $display("ecc_ref: table word %0d of copy %0d, %0d later points would move with the flagged points filtered",
               word, copy, moved);
      check(moved > 0, "ecc_ref: no later point tells a filter update from none");
    endtask

    // reference and walk upsets in a factory run, then points on its results

    task ecc_ref_factory();
      int shots = 64;
      int copy;
      int word;
      longint m0;
      lrp_table t;
      real sum = 0.0;
      int count = 0;
      int first_later;
      int points0;
      reset();
      points0 = sb.points_checked;
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = 100.0;
        plant.surf_photons[ch][0] = 8.0;
        plant.n_surf[ch] = 1;
        plant.ambient_per_ns[ch] = 0.001;
      end
      bring_up(frame(shots, 4), gate_reg(ECC_GATE_LO, 1023));
      ecc_table_scrub_off();
      temp.code = 6 * 256;
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 6 * shots);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(6);

      // point 1 has channel 64 marked and channel 65 late, point 3 both marked, point 5 an uncorrectable walk word
      // and both references late
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int p = 0; p < 6; p++) begin
        plant.ref_extra_ns[0] = (p == 5) ? ECC_REF_SHIFT_NS : 0.0;
        plant.ref_extra_ns[1] = (p == 1 || p == 5) ? ECC_REF_SHIFT_NS : 0.0;
        plant_shots(shots);
      end
      plant.ref_extra_ns[0] = 0.0;
      plant.ref_extra_ns[1] = 0.0;
      ecc_wait_mid(m0, 1, shots);
      ecc_mark(1, 64, ecc_ref_peak(64));
      ecc_wait_mid(m0, 3, shots);
      ecc_mark(3, 64, ecc_ref_peak(64));
      ecc_mark(3, 65, ecc_ref_peak(65));
      ecc_wait_mid(m0, 4, shots);
      word = 1056 + rng.range(15, 0);
      ecc_table_upset(word, copy);
      wait_markers(m0 + 1 + 5 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      // the results are written after the last point's items, which may be after the ring is idle
      begin
        longint t0 = vif.cycle;
        while ((model.fact_pending || model.fact_busy) && vif.cycle - t0 < 200000) cycles(32);
      end
      check(model.int_must[IRQ_CAL_DONE], "ecc_ref: the factory run never ended");
      check(model.fact_n == 3, $sformatf("ecc_ref: model factory run counts %0d points, expected 3", model.fact_n));
      factory_results("after a factory run with ECC points");
      for (int i = 0; i < 6 && i < model.points.size(); i++) begin
        bit hist = (i == 1 || i == 3);
        bit cal = (i == 5);
        check(ecc_records_off(model.points[i]) == 0, $sformatf("ecc_ref: factory point %0d has records other than the model's",
                                                              i));
        check(ecc_records_with(model.points[i], hist, cal) == 64, $sformatf(
              "ecc_ref: factory point %0d has %0d of 64 records with HIST_ECC %0d and CAL_ECC %0d", i,
              ecc_records_with(model.points[i], hist, cal), hist, cal));
      end

      // the results into the copy without the upset, then points on them
      t = model.active.copy();
      write(REG_INT_STATUS, (1 << IRQ_CAL_DONE));
      load_table(t);
      first_later = model.points.size();
      post_points(4);
      run_points(4, shots);
      quiesce();
      check_counters();
      check(sb.points_checked - points0 == 10, $sformatf("ecc_ref: %0d points delivered after the second reset, expected 10",
                                                     sb.points_checked - points0));
      for (int i = first_later; i < model.points.size(); i++) begin
        dv_point p = model.points[i];
        check(ecc_records_off(p) == 0, $sformatf("ecc_ref: later point %0d has records other than the model's", i));
        check(ecc_records_with(p, 0, 0) == 64, $sformatf("ecc_ref: later point %0d has %0d of 64 unflagged records",
                                                         i, ecc_records_with(p, 0, 0)));
        for (int ch = 0; ch < 64; ch++) begin
          int k = strongest_index(p, ch);
          if (k < 0) continue;
          sum += real'(rec_i32(p, ch, 16 + 12 * k) - 16 * 1600) / 16.0 * TDC_LSB_NS * 1000.0;
          count++;
        end
      end
      check(count >= 4 * 60, $sformatf("ecc_ref: only %0d echoes in the later points", count));
      if (count > 0) begin
        $display("ecc_ref: later points mean range bias %0.2f ps over %0d echoes of 64 channels, limit +-%0.0f ps",
                 sum / count, count, CAL_ACCURACY_LIMIT_PS);
        check(sum / count <= CAL_ACCURACY_LIMIT_PS && sum / count >= -CAL_ACCURACY_LIMIT_PS, $sformatf(
              "ecc_ref: later points mean range bias %0.2f ps", sum / count));
      end
    endtask

    task t_ecc_ref();
      max_cycles = 4000000;
      ecc_model_cases();
      ecc_ref_track();
      ecc_ref_factory();
    endtask

    // coincidence support from marked channels

    task t_ecc_coinc();
      int n = 8;
      int shots = 16;
      int marks[int][$];
      longint m0;
      lrp_model clean;
      int differ = 0;
      int content = 0;
      int flagged = 0;
      max_cycles = 1500000;
      marks[2] = '{10};
      marks[3] = '{30};
      marks[5] = '{45, 46};
      marks[6] = '{0, 20};
      ecc_model_cases();
      reset();
      coinc_bring_up(shots, 4);
      post_points(n + 2);
      coinc_write(coinc_value(1, 1, 2, 1, 1, 1, 16));
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int i = 0; i < n; i++) begin
        coinc_wall_scene(i);
        coinc_shots(shots, 40);
      end
      foreach (marks[i]) begin
        int chans[$] = marks[i];
        ecc_wait_mid(m0, i, shots);
        foreach (chans[j]) ecc_mark(i, chans[j], ECC_EMPTY_BIN);
      end
      wait_markers(m0 + 1 + (n - 1) * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters(0);
      check(sb.points_checked == n, $sformatf("ecc_coinc: %0d points delivered, expected %0d", sb.points_checked, n));
      coinc_rules_all();
      if (model.points.size() < n) return;

      // the same points through a model without the marks
      clean = new(mem);
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        dv_point q = new p;
        int chans[$];
        check(ecc_records_off(p) == 0, $sformatf("ecc_coinc: point %0d has records other than the model's", i));
        clean.process(q);
        if (marks.exists(i)) chans = marks[i];
        foreach (chans[j])
        check(p.h[chans[j]][ECC_EMPTY_BIN] == 0, $sformatf("ecc_coinc: point %0d channel %0d bin %0d has hits", i,
                                                           chans[j], ECC_EMPTY_BIN));
        for (int ch = 0; ch < 64; ch++) begin
          bit same = 1;
          bit same_content = 1;
          byte unsigned written = ecc_rec8(p, ch, 7);
          for (int b = 0; b < 64; b++) begin
            if (p.rec[ch][b] != q.rec[ch][b]) same = 0;
            if (b != 7 && p.rec[ch][b] != q.rec[ch][b]) same_content = 0;
          end
          if (p.hist_ecc[ch]) flagged++;
          if (!same) differ++;
          if (!same_content) content++;
          check(same || (p.hist_ecc[ch] && written[3]), $sformatf(
                "ecc_coinc: point %0d channel %0d differs from the run without flips but carries no HIST_ECC", i, ch));
          check(written[3] == p.hist_ecc[ch], $sformatf("ecc_coinc: point %0d channel %0d HIST_ECC %0d, expected %0d",
                                                        i, ch, written[3], p.hist_ecc[ch]));
          check(!written[4], $sformatf("ecc_coinc: point %0d channel %0d carries CAL_ECC", i, ch));
        end
      end
      $display("ecc_coinc: %0d records with HIST_ECC, %0d differ from the run without flips, %0d beyond the flag",
               flagged, differ, content);
      check(model.seen("ecc_hist_from_neighbour") > 0, "ecc_coinc: no record flagged by a marked neighbour");
      check(content > 0, "ecc_coinc: no support changed by a marked neighbour");
    endtask

    // an uncorrectable target word in a factory run

    task t_ecc_factory();
      int shots = 32;
      int ch;
      int k;
      int word;
      int copy;
      bit [ECC_CODE_MAX-1:0] mask;
      bit [ECC_CODE_MAX-1:0] state;
      longint written;
      longint kept_since;
      longint readback;
      bit [31:0] stored;
      bit [31:0] d;
      longint m0;
      max_cycles = 1500000;
      reset();
      plant.clear_scene();
      for (int c = 0; c < 64; c++) begin
        plant.surf_ns[c][0] = 100.0;
        plant.surf_photons[c][0] = 8.0;
        plant.n_surf[c] = 1;
        plant.ambient_per_ns[c] = 0.001;
      end
      bring_up(frame(shots, 4), gate_reg(ECC_GATE_LO, 1023));
      ecc_table_scrub_off();
      temp.code = 6 * 256;
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 4 * shots);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(6);
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      plant_shots(5 * shots);

      // Two check bits of the gain word of the target row, flipped after the snapshot of the run's last point, so
      // that only the factory read and the snapshot of point 4, which starts before the group, read it.
      ecc_wait_mid(m0, 3, shots);
      ch = rng.range(63, 0);
      k = model.fact_k;
      word = 16 * ch + k;
      copy = ecc_active_copy(word);
      mask = ecc_check_pair(ECC_TABLE_DATA_BITS, rng.range(5, 0));
      stored = model.active.w[word];
      void'(ecc_state(ECC_TABLE, copy, word, written));
      ecc_flip(ECC_TABLE, copy, word, mask);
      model.ecc_table_upset(model.active, word);
      wait_markers(m0 + 1 + 4 * shots + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 5, $sformatf("ecc_factory: %0d points delivered, expected 5", sb.points_checked));
      if (model.points.size() == 5) begin
        dv_point p = model.points[4];
        check(ecc_records_off(p) == 0, "ecc_factory: point 4 has records other than the model's");
        for (int c = 0; c < 64; c++) begin
          byte unsigned b = ecc_rec8(p, c, 7);
          check(b[4] == (c == ch) && !b[3], $sformatf("ecc_factory: point 4 channel %0d HIST_ECC %0d CAL_ECC %0d", c,
                                                      b[3], b[4]));
        end
      end
      check(model.int_must[IRQ_CAL_DONE], "ecc_factory: the factory run never ended");
      check(model.fact_k == k, $sformatf("ecc_factory: breakpoint %0d, expected %0d", model.fact_k, k));
      check(model.fact_cnt[ch] > 0 && 2 * model.fact_cnt[ch] >= model.fact_n, $sformatf(
            "ecc_factory: channel %0d fails on its count (%0d of %0d), so the word rule is not what fails it", ch,
            model.fact_cnt[ch], model.fact_n));

      // the word left as it was, with its flips, and read back as uncorrectable
      state = ecc_state(ECC_TABLE, copy, word, kept_since);
      check(state == mask && kept_since == written, $sformatf(
            "ecc_factory: copy %0d word %0d flipped %010h since cycle %0d, expected %010h since cycle %0d", copy, word,
            state, kept_since, mask, written));
      check(model.active.w[word] == stored, $sformatf("ecc_factory: model writes word %0d", word));
      readback = vif.cycle;
      factory_results("after a run with an uncorrectable target word");
      check(ecc_read_ue(ECC_TABLE, copy, word, readback), $sformatf(
            "ecc_factory: the read-back of copy %0d word %0d did not decode as uncorrectable", copy, word));
      apb.read(12'(REG_CAL_FAIL0 + 4 * (ch / 32)), d);
      check(d[ch%32], $sformatf("ecc_factory: CAL_FAIL lacks channel %0d", ch));
      expect_reg(REG_ECC_LOG, (32'd1 << 31) | (32'(ECC_TABLE) << 24) | (32'(copy) << 16) | 32'(word), '1,
                 "after the factory read");
      apb.read(REG_ECC_STATUS, d);
      check(d[2*ECC_TABLE+1], $sformatf("ecc_factory: ECC_STATUS %02h lacks the table's uncorrectable bit", d));
      $display("ecc_factory: channel %0d breakpoint %0d, word %0d of copy %0d, mask %010h", ch, k, word, copy, mask);
    endtask

    // resets against the table clear, the scrubbers and the injection

    // The ring and a TABLE descriptor in memory, and DMA_BASE, DMA_SIZE and DESC_HEAD written from the first
    // cycle after reset, since DESC_HEAD alone is refused while DMA_SIZE is 0. The DMA must wait for the table
    // clear and then load without a stall of its own.
    task ecc_reset_early_load();
      lrp_table t;
      bit [31:0] a;
      bit [31:0] d;
      int ids[3];
      apb_done_t done;
      longint c0;
      longint image_ar = -1;
      longint loaded = -1;
      int loads0;
      axi.aw_stall = 0;
      axi.w_stall = 0;
      axi.b_stall = 0;
      axi.ar_stall = 0;
      axi.r_stall = 0;
      axi.r_lat_min = 0;
      axi.r_lat_max = 0;
      scene_surfaces(1, 2, 4.0, 12.0);
      t = fw.make_table(plant, 0, 8);
      a = fw.alloc(TBL_IMAGE_BYTES);
      for (int i = 0; i < TABLE_WORDS; i++) mem.write32(a + 4 * i, t.w[i]);
      fw.ring_size = 64;
      fw.head = 0;
      fw.put(a, TBL_IMAGE_BYTES, {28'h0, 4'(DESC_TYPE_TABLE)});
      ids[0] = apb_at(1, REG_DMA_BASE, fw.ring_base, 0);
      ids[1] = apb_at(1, REG_DMA_SIZE, 64, 0);
      ids[2] = apb_at(1, REG_DESC_HEAD, 1, 0);
      temp.code = plant.temp_code();
      reset_begin();
      loads0 = table_loads;
      while (!vif.rst_n) @(posedge vif.clk);
      c0 = vif.cycle;
      while (loaded < 0 && vif.cycle - c0 < 20000) begin
        @(posedge vif.clk);
        if (image_ar < 0 && vif.arvalid && vif.arready && vif.araddr >= a && vif.araddr < a + TBL_IMAGE_BYTES)
          image_ar = vif.cycle;
        if (table_loads > loads0) loaded = vif.cycle;
      end
      c0 = out_of_reset_cycle;
      if (image_ar >= 0) image_ar -= c0;
      if (loaded >= 0) loaded -= c0;
      foreach (ids[i]) begin
        apb_wait(ids[i], done);
        check(!done.err && done.cycle - c0 == 2 * i + 1, $sformatf(
              "ecc_reset: ring write %0d in cycle %0d after reset, PSLVERR %0d", i, done.cycle - c0, done.err));
      end
      $display("ecc_reset: first image read in cycle %0d, load seen complete in cycle %0d after reset", image_ar, loaded);
      check(image_ar >= ECC_TABLE_CLEAR_CYCLES, $sformatf("ecc_reset: image read in cycle %0d, before the table clear ends",
                                                          image_ar));
      check(loaded > 0, "ecc_reset: the table load posted from cycle 0 never completed");
      cycles(200);
      foreach (t.w[i])
      if (i % 67 == 0 || i == 1 || i == TABLE_WORDS - 1) begin
        write(REG_TBL_ADDR, i);
        apb.read(REG_TBL_DATA, d);
        check(d == t.w[i], $sformatf("ecc_reset: TBL_DATA word %0d %08h after the early load, expected %08h", i, d,
                                     t.w[i]));
      end
      wait_init();
      write(REG_FRAME_CFG, frame(32, 4));
      write(REG_FRAME_GATE, gate_reg(ECC_GATE_LO, 1023));
      write(REG_REF_WIN, {6'b0, 10'd400, 6'b0, 10'd0});
      post_points(2);
      run_points(2, 32);
      quiesce();
      check_counters();
    endtask

    // single flips in histogram and table words just before a reset in mid-scrub: the clears rewrite them, so a
    // whole pass of both scrubbers afterwards counts nothing
    task ecc_reset_mid_scrub(lrp_rng r);
      int hist_words[$];
      bit [31:0] d;
      cycles(r.range(5000, 500));
      for (int i = 0; i < 16; i++) begin
        int inst = r.range(79, 0);
        int word = r.range(inst >= 64 ? 255 : 2047, 0);
        ecc_flip(ECC_HIST, inst, word, ecc_single_bit(ECC_HIST_DATA_BITS + 6, r));
        hist_words.push_back(inst);
        hist_words.push_back(word);
      end
      for (int i = 0; i < 8; i++)
      ecc_flip(ECC_TABLE, r.range(1, 0), r.range(TABLE_WORDS - 1, 0), ecc_single_bit(ECC_TABLE_DATA_BITS + 7, r));
      cycles(r.range(64, 0));
      reset();
      wait_init();
      // the longer pass is the table's, which starts when the table clear ends
      cycles(ECC_TABLE_CLEAR_CYCLES + 2 * TABLE_WORDS * 64 + 4096);
      for (int q = 0; q < 4; q++) expect_reg(12'(REG_ECC_COUNT_HIST + 4 * q), 0, '1, "a scrub pass after the reset");
      expect_reg(REG_ECC_STATUS, 0, '1, "a scrub pass after the reset");
      expect_reg(REG_ECC_LOG, 0, '1, "a scrub pass after the reset");
      for (int i = 0; i < hist_words.size(); i += 2) begin
        longint written;
        bit [ECC_CODE_MAX-1:0] state = ecc_state(ECC_HIST, hist_words[i], hist_words[i+1], written);
        check(state == 0 && written >= out_of_reset_cycle, $sformatf(
              "ecc_reset: histogram instance %0d word %0d flipped %010h, last written in cycle %0d, reset left in %0d",
              hist_words[i], hist_words[i+1], state, written, out_of_reset_cycle));
      end
    endtask

    // an injection armed while no write of its class comes, then a reset
    task ecc_reset_mid_injection(int cls);
      bit [31:0] v = 32'h1 | 32'h2 | (32'(cls) << 2);
      write(REG_ECC_INJECT, v);
      expect_reg(REG_ECC_INJECT, v, 32'h0000_07ff, "armed");
      cycles(rng.range(400, 20));
      reset();
      expect_reg(REG_ECC_INJECT, 0, '1, "after a reset with the injection armed");
      bring_up(frame(32, 4, 0, cls == ECC_DUMP), gate_reg(ECC_GATE_LO, 1023));
      post_points(2, cls == ECC_DUMP);
      run_points(2, 32);
      quiesce(200000);
      check_counters();
      foreach (model.points[i])
      check(ecc_records_off(model.points[i]) == 0, $sformatf(
            "ecc_reset: point %0d after the reset with class %0d armed has records other than the model's", i, cls));
      expect_reg(12'(REG_ECC_COUNT_HIST + 4 * cls), 0, '1, "after points following the disarming reset");
      expect_reg(REG_ECC_INJECT, 0, '1, "after points following the disarming reset");
    endtask

    // each ECC register read in the access that is set up in cycle 0, after counts, status and log were made
    // nonzero by the table scrubber
    task ecc_reset_registers();
      bit [11:0] regs[8] = '{REG_ECC_CFG, REG_ECC_STATUS, REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE,
                             REG_ECC_COUNT_COEF, REG_ECC_COUNT_DUMP, REG_ECC_LOG, REG_ECC_INJECT};
      foreach (regs[i]) begin
        int id;
        longint a;
        longint c0;
        apb_done_t done;
        bit [31:0] d;
        bit [31:0] exp = (regs[i] == REG_ECC_CFG) ? ECC_CFG_RESET : 0;
        write(REG_ECC_CFG, 32'h0000_0203);
        ecc_flip(ECC_TABLE, 0, 3, ecc_single_bit(ECC_TABLE_DATA_BITS + 7, rng));
        ecc_flip(ECC_TABLE, 0, 9, ecc_check_pair(ECC_TABLE_DATA_BITS, 0));
        // a whole table pass at INTERVAL 2
        cycles(2 * TABLE_WORDS * 4 + 400);
        write(REG_ECC_INJECT, 32'h1 | (32'(ECC_DUMP) << 2) | (32'd7 << 4));
        apb.read(regs[i], d);
        check(d != exp || regs[i] == REG_ECC_COUNT_HIST || regs[i] == REG_ECC_COUNT_COEF ||
              regs[i] == REG_ECC_COUNT_DUMP, $sformatf("ecc_reset: register 0x%03h %08h before the reset already at its reset value",
                                                       regs[i], d));
        // the pin falls in cycle a, and the read waits for cycle 0
        a = vif.cycle + 3;
        c0 = a + 20 + RESET_LATENCY;
        id = apb_at(0, regs[i], 0, c0);
        while (vif.cycle < a - 1) @(posedge vif.clk);
        reset_begin(20);
        reset_end();
        check(out_of_reset_cycle == c0, $sformatf("ecc_reset: out of reset in cycle a + %0d, expected a + %0d",
                                                  out_of_reset_cycle - a, c0 - a));
        apb_wait(id, done);
        check(done.cycle == c0 + 1 && !done.err && done.rdata == exp, $sformatf(
              "ecc_reset: 0x%03h set up in cycle 0: access in cycle %0d, %08h PSLVERR %0d, expected %08h", regs[i],
              done.cycle - c0, done.rdata, done.err, exp));
        wait_init();
      end
    endtask

    task t_ecc_reset();
      lrp_rng r = process_rng("mid_scrub");
      max_cycles = 3000000;
      ecc_reset_early_load();
      ecc_reset_mid_scrub(r);
      ecc_reset_mid_injection(ECC_COEF);
      ecc_reset_mid_injection(ECC_DUMP);
      ecc_reset_registers();
    endtask

    // throughput and latency with the scrubbers on and single flips

    bit ecc_flipping = 0;
    int ecc_flips = 0;

    // single flips in random histogram, table and coefficient words, none twice in one word
    task ecc_single_flips(int period);
      lrp_rng r = process_rng("single_flips");
      bit done[string];
      while (ecc_flipping) begin
        int cls;
        int inst;
        int word;
        int bits;
        string key;
        cycles(period + r.range(period, 0));
        case (r.range(2, 0))
          0: begin
            cls = ECC_HIST;
            inst = r.range(79, 0);
            word = r.range(inst >= 64 ? 255 : 2047, 0);
            bits = ECC_HIST_DATA_BITS + 6;
          end
          1: begin
            cls = ECC_TABLE;
            inst = r.range(1, 0);
            word = r.range(TABLE_WORDS - 1, 0);
            bits = ECC_TABLE_DATA_BITS + 7;
          end
          default: begin
            cls = ECC_COEF;
            inst = r.range(7, 0);
            word = r.range(63, 0);
            bits = 27;
          end
        endcase
        key = $sformatf("%0d.%0d.%0d", cls, inst, word);
        if (done.exists(key)) continue;
        done[key] = 1;
        ecc_flip(cls, inst, word, ecc_single_bit(bits, r));
        ecc_flips++;
      end
    endtask

    task t_ecc_throughput();
      int n = 5328;
      real pct;
      max_cycles = 500000;
      reset();
      bring_up(frame(32, 4), gate_reg(0, 1023));
      expect_reg(REG_ECC_CFG, ECC_CFG_RESET, '1, "both scrubbers on");
      post_points(4);
      stream.idle_pct = 0;
      stream.shot_period = 0;
      stream.sparse_lanes = 0;
      stream.share_pct = 100;
      ecc_flipping = 1;
      fork
        ecc_single_flips(200);
      join_none
      arm();
      sync_shot();
      for (int s = 0; s < 3 * 32; s++) begin
        bit [31:0] w[$];
        for (int i = 0; i < n; i++) begin
          bit [6:0] ch = 7'(rng.range(65, 0));
          w.push_back(ev_word(0, tag, ch, 15'(rng.u32())));
        end
        new_shot(w, 0);
        if (s == 2 * 32 + 2) begin
          wait_markers(1 + 2 * 32 + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      ecc_flipping = 0;
      pct = 100.0 * real'(stream.ready_cycles) / real'(stream.busy_cycles);
      $display("ecc_throughput: ready on %0d of %0d busy cycles (%0.3f%%), %0d events sent, %0d single flips",
               stream.ready_cycles, stream.busy_cycles, pct, stream.sent_events, ecc_flips);
      check(pct >= 99.5, $sformatf("ecc_throughput: ready high on %0.3f%% of cycles, below 99.5%%", pct));
      check(ecc_flips >= 50, $sformatf("ecc_throughput: only %0d flips", ecc_flips));
      quiesce(120000);
      check_counters();
      check(model.cnt[model.CNT_ACCEPTED] == stream.sent_events - model.cnt[model.CNT_DISARMED] -
            model.cnt[model.CNT_GATED], "ecc_throughput: events sent but neither accumulated nor counted");
      check(sb.points_checked == 3, $sformatf("ecc_throughput: %0d points delivered, expected 3", sb.points_checked));
    endtask

    task t_ecc_latency();
      max_cycles = 900000;
      reset();
      scene_surfaces(4, 4, 4.0, 12.0, 0.004);
      bring_up(frame(32, 4), gate_reg(ECC_GATE_LO, 1023));
      expect_reg(REG_ECC_CFG, ECC_CFG_RESET, '1, "both scrubbers on");
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      post_points(6);
      ecc_flipping = 1;
      fork
        ecc_single_flips(400);
      join_none
      run_points(4, 32, 0);
      ecc_flipping = 0;
      quiesce();
      check_counters();
      $display("ecc_latency: worst %0d cycles (%0.2f us) from the last marker to the last record beat, limit %0d cycles (25 us), %0d single flips",
               sb.worst_latency, sb.worst_latency * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES, ecc_flips);
      check(ecc_flips >= 50, $sformatf("ecc_latency: only %0d flips", ecc_flips));
      check(sb.points_checked == 4, $sformatf("ecc_latency: %0d points delivered, expected 4", sb.points_checked));
      check(sb.worst_latency <= LATENCY_LIMIT_CYCLES, $sformatf(
            "ecc_latency: record latency %0d cycles over the 25 us limit", sb.worst_latency));
    endtask
