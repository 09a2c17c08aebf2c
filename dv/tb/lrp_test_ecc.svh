    // memory protection

    function bit [31:0] ecc_cfg(bit table_scrub, bit hist_scrub, int interval);
      return 32'(table_scrub) | (32'(hist_scrub) << 1) | (32'(interval) << 8);
    endfunction

    function bit [31:0] ecc_inject_word(int cls, int bit_index, bit double_flip, bit arm = 1);
      return 32'(arm) | (32'(double_flip) << 1) | (32'(cls) << 2) | (32'(bit_index) << 4);
    endfunction

    // the pass of a scrubber at an interval, with a margin of two ticks, the write-back and the event latency
    function longint ecc_pass_cycles(int words, int interval);
      return longint'(words + 2) * (longint'(1) << interval) + 4 + ECC_EV_LAT + 8;
    endfunction

    task ecc_begin();
      upset.check_map();
      write(REG_INT_ENABLE, (1 << IRQ_ECC_CE) | (1 << IRQ_ECC_UE));
    endtask

    // every ECC register read once more, checked by the read monitor, and the interrupt line
    task ecc_end(bit [7:0] status_bits);
      bit [31:0] d;
      cycles(16);
      foreach (ecc_regs[i]) apb.read(ecc_regs[i], d);
      apb.read(REG_ECC_STATUS, d);
      check((d[7:0] & status_bits) == status_bits, $sformatf("ECC_STATUS %02h lacks bits %02h", d, status_bits));
      apb.read(REG_INT_STATUS, d);
      if (status_bits & 8'h55) check(d[IRQ_ECC_CE], $sformatf("INT_STATUS %03h lacks ECC_CE", d));
      if (status_bits & 8'haa) check(d[IRQ_ECC_UE], $sformatf("INT_STATUS %03h lacks ECC_UE", d));
      check(vif.irq == ((d & model.regs[REG_INT_ENABLE]) != 0), $sformatf("o_irq %0d with INT_STATUS %03h",
                                                                          vif.irq, d));
      write(REG_ECC_STATUS, 32'hff);
      write(REG_INT_STATUS, 32'hfff);
      cycles(4);
      foreach (ecc_regs[i]) apb.read(ecc_regs[i], d);
      $display("ecc: corrected reads HIST %0d TABLE %0d COEF %0d DUMP %0d, uncorrectable %0d %0d %0d %0d",
               upset.ce[0], upset.ce[1], upset.ce[2], upset.ce[3], upset.ue[0], upset.ue[1], upset.ue[2],
               upset.ue[3]);
      $display("ecc: flips HIST %0d TABLE %0d COEF %0d DUMP %0d, records flagged %0d", upset.flips[0],
               upset.flips[1], upset.flips[2], upset.flips[3], sb.ecc_records);
    endtask

    // random flips in words written lately, during DUMP points with table loads between them
    task ecc_random(bit double_flip);
      bit [7:0] status_bits = 0;
      int points = 8;
      max_cycles = 2_000_000;
      reset();
      scene_surfaces(2, 4, 3.0, 25.0);
      bring_up(frame(32, 4, 0, 1), gate_reg(24, 1023));
      ecc_begin();
      // Without the histogram scrubber every histogram read belongs to a point, and without the table scrubber
      // every table read is a snapshot read, so each uncorrectable read can be mapped to its point.
      write(REG_ECC_CFG, double_flip ? ecc_cfg(0, 0, 6) : ecc_cfg(1, 1, 2));
      upset.upset_random(4'b1111, double_flip ? 0.0004 : 0.004, double_flip);
      // a TABLE descriptor waits behind every POINT descriptor posted before it
      for (int round = 0; round < 2; round++) begin
        post_points(points / 2, 1);
        run_points(points / 2, 32, 150);
        quiesce(200000);
        load_table(fw.make_table(plant, 0, 8));
      end
      upset.upset_stop();
      quiesce(200000);
      check_counters();
      check(sb.points_checked == points, $sformatf("%0d points delivered, expected %0d", sb.points_checked, points));
      for (int q = 0; q < ECC_CLASSES; q++) begin
        longint unsigned n = double_flip ? upset.ue[q] : upset.ce[q];
        check(n >= (double_flip ? 1 : 4), $sformatf("%0d %s reads of class %s, too few", n,
                                                     double_flip ? "uncorrectable" : "corrected",
                                                     UPSET_CLASS_NAMES[q]));
        if (!double_flip) check(upset.ue[q] == 0, $sformatf("%0d uncorrectable reads of class %s from single flips",
                                                            upset.ue[q], UPSET_CLASS_NAMES[q]));
        if (n > 0) status_bits[2*q+double_flip] = 1;
      end
      ecc_end(status_bits);
    endtask

    task t_ecc_single();
      ecc_random(0);
    endtask

    task t_ecc_double();
      ecc_random(1);
    endtask

    // one armed injection: the write that takes it, its read-back and the next read of its word
    task ecc_inject_one(int cls, bit double_flip, int timeout);
      bit [31:0] d;
      longint armed_at;
      int bit_index = rng.range(UPSET_CODE_BITS[cls] - 1 - double_flip, 0);
      write(REG_ECC_INJECT, ecc_inject_word(cls, bit_index, double_flip));
      armed_at = vif.cycle;
      while (upset.inj_take_cycle < armed_at && vif.cycle < armed_at + timeout) cycles(1);
      check(upset.inj_take_cycle >= armed_at, $sformatf("%s injection at bit %0d not taken within %0d cycles",
                                                        UPSET_CLASS_NAMES[cls], bit_index, timeout));
      cycles(8);
      apb.read(REG_ECC_INJECT, d);
      check(d[0] == 0 && d[10] == 1, $sformatf("ECC_INJECT %08h after the taking write", d));
      $display("ecc_inject: %s bit %0d double %0d taken by instance %0d word %0d", UPSET_CLASS_NAMES[cls],
               bit_index, double_flip, upset.inj_acted[17:11], upset.inj_acted[28:18]);
    endtask

    // The next read of the injected word, once it has come, counts in its class, and no other word of the class
    // is counted. A coefficient word is read once for each candidate of its channel.
    task ecc_inject_read(int cls, bit double_flip, int counted0, int timeout);
      int inst = upset.inj_acted[17:11];
      int word = upset.inj_acted[28:18];
      longint t0 = vif.cycle;
      int hits = 0;
      while (hits == 0 && vif.cycle < t0 + timeout) begin
        cycles(1);
        for (int i = counted0; i < upset.counted.size(); i++)
        if (upset.counted[i].cls == cls && upset.counted[i].inst == inst && upset.counted[i].word == word) hits++;
      end
      check(hits > 0, $sformatf("%s instance %0d word %0d not read within %0d cycles", UPSET_CLASS_NAMES[cls], inst,
                                word, timeout));
      for (int i = counted0; i < upset.counted.size(); i++) begin
        upset_read_t r = upset.counted[i];
        if (r.cls != cls) continue;
        check(r.inst == inst && r.word == word && r.ue == double_flip, $sformatf(
              "%s instance %0d word %0d read as %s in cycle %0d, after the injection into word %0d of instance %0d",
              UPSET_CLASS_NAMES[cls], r.inst, r.word, r.ue ? "uncorrectable" : "corrected", r.cycle, word, inst));
      end
      cycles(ECC_EV_LAT + 4);
      foreach (ecc_regs[i]) begin
        bit [31:0] d;
        apb.read(ecc_regs[i], d);
      end
    endtask

    task t_ecc_inject();
      bit [31:0] d;
      lrp_table t;
      max_cycles = 1_500_000;
      reset();
      scene_surfaces(2, 4, 3.0, 25.0);
      bring_up(frame(32, 4, 0, 1), gate_reg(24, 1023));
      ecc_begin();

      // refused writes
      write(REG_ECC_CFG, ecc_cfg(1, 1, 0));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_HIST, 31, 0));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_HIST, 30, 1));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_DUMP, 31, 0));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_COEF, 27, 0));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_COEF, 26, 1));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_TABLE, 39, 0));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_TABLE, 38, 1));
      write(REG_ECC_INJECT, ecc_inject_word(ECC_TABLE, 63, 0, 0));
      apb.read(REG_ECC_INJECT, d);
      apb.read(REG_ECC_CFG, d);
      write(REG_ECC_INJECT, 0);

      // histogram: the scrubber's write takes it and its next pass reads the word
      write(REG_ECC_CFG, ecc_cfg(0, 1, 1));
      for (int double_flip = 0; double_flip < 2; double_flip++) begin
        int counted0 = upset.counted.size();
        ecc_inject_one(ECC_HIST, double_flip, 200);
        ecc_inject_read(ECC_HIST, double_flip, counted0, ecc_pass_cycles(2048, 1));
        write(REG_ECC_STATUS, 32'hff);
      end

      // table: the first write of a load takes it, and TBL_DATA reads the word back from the active copy, as an
      // idle table swaps a loaded copy in at once
      for (int double_flip = 0; double_flip < 2; double_flip++) begin
        int counted0 = upset.counted.size();
        int word;
        bit [31:0] flipped;
        t = fw.random_table();
        write(REG_ECC_INJECT, ecc_inject_word(ECC_TABLE, rng.range(38 - double_flip, 0), double_flip));
        begin
          longint armed_at = vif.cycle;
          load_table(t);
          check(upset.inj_take_cycle >= armed_at, "TABLE injection not taken by the load");
        end
        apb.read(REG_ECC_INJECT, d);
        word = upset.inj_acted[28:18];
        flipped = 32'(upset.inj_mask());
        write(REG_TBL_ADDR, word);
        apb.read(REG_TBL_DATA, d);
        if (double_flip)
          check(d == (t.w[word] ^ flipped), $sformatf("TBL_DATA of word %0d with two flips: %08h, expected %08h",
                                                      word, d, t.w[word] ^ flipped));
        else check(d == t.w[word], $sformatf("TBL_DATA of word %0d with one flip: %08h, expected %08h", word, d,
                                             t.w[word]));
        ecc_inject_read(ECC_TABLE, double_flip, counted0, 100);
        write(REG_ECC_STATUS, 32'hff);
      end
      // Two loads rewrite both copies, so that the points below and the table scrubber read no uncorrectable
      // word (a scrub read that finds one would count as a snapshot read of a point).
      load_table(fw.make_table(plant, 0, 8));
      load_table(fw.make_table(plant, 0, 8));

      // coefficients at the start of a point, and dump words in the sweep of a DUMP point
      write(REG_ECC_CFG, ecc_cfg(1, 1, 6));
      post_points(4, 1);
      for (int cls = ECC_COEF; cls <= ECC_DUMP; cls++)
      for (int double_flip = 0; double_flip < 2; double_flip++) begin
        int counted0 = upset.counted.size();
        longint armed_at;
        write(REG_ECC_INJECT, ecc_inject_word(cls, rng.range(UPSET_CODE_BITS[cls] - 1 - double_flip, 0),
                                              double_flip));
        armed_at = vif.cycle;
        run_points(1, 32, 150);
        quiesce(200000);
        check(upset.inj_take_cycle >= armed_at, $sformatf("%s injection not taken by a point",
                                                          UPSET_CLASS_NAMES[cls]));
        apb.read(REG_ECC_INJECT, d);
        ecc_inject_read(cls, double_flip, counted0, 10);
        write(REG_ECC_STATUS, 32'hff);
      end
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      ecc_end(0);
    endtask

    // table scrubber: flips in idle words, then flips in the copy a load writes
    task t_ecc_table_scrub(int interval);
      int copy;
      int word;
      longint at;
      longint pass = ecc_pass_cycles(2 * TABLE_WORDS, interval);
      int words[$];
      int copies[$];
      bit [38:0] masks[$];
      longint unsigned ce0;
      longint unsigned ue0;
      lrp_table t;
      bit [31:0] d;
      max_cycles = 600_000 + 3 * pass;
      reset();
      scene_surfaces(2, 4, 3.0, 25.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      ecc_begin();
      write(REG_ECC_CFG, ecc_cfg(1, 0, interval));
      check(upset.last_write(ECC_TABLE, copy, word, at), "no table write seen");
      copy = 1 - copy;

      // single flips in both copies, each corrected by one read and a write-back
      ce0 = upset.ce[ECC_TABLE];
      for (int i = 0; i < 24; i++) begin
        int c = i % 2;
        int w = rng.range(TABLE_WORDS - 1, 0);
        bit dup = 0;
        foreach (words[j]) if (words[j] == w && copies[j] == c) dup = 1;
        if (dup) continue;
        words.push_back(w);
        copies.push_back(c);
        masks.push_back(39'b1 << rng.range(38, 0));
        upset.upset_flip(ECC_TABLE, c, w, masks[$]);
      end
      at = vif.cycle;
      cycles(int'(pass));
      foreach (words[i]) begin
        bit [38:0] state;
        longint written;
        void'(upset.word_state(ECC_TABLE, copies[i], words[i], state, written));
        check(state == 0 && written > at, $sformatf(
              "table copy %0d word %0d: flips %h and last write in cycle %0d, %0d cycles after the flip", copies[i],
              words[i], state, written, pass));
      end
      check(upset.ce[ECC_TABLE] - ce0 == words.size(), $sformatf("%0d corrected table reads for %0d flipped words",
                                                                upset.ce[ECC_TABLE] - ce0, words.size()));
      foreach (ecc_regs[i]) apb.read(ecc_regs[i], d);

      // double flips are counted and logged in every pass and left as they are
      ue0 = upset.ue[ECC_TABLE];
      words.delete();
      copies.delete();
      masks.delete();
      for (int i = 0; i < 4; i++) begin
        int w = 100 * i + rng.range(99, 0);
        words.push_back(w);
        copies.push_back(i % 2);
        masks.push_back(upset.random_mask(ECC_TABLE, 1));
        upset.upset_flip(ECC_TABLE, i % 2, w, masks[$]);
      end
      cycles(int'(pass));
      foreach (words[i]) begin
        bit [38:0] state;
        longint written;
        void'(upset.word_state(ECC_TABLE, copies[i], words[i], state, written));
        check(state == masks[i], $sformatf("table copy %0d word %0d with two flips rewritten in cycle %0d",
                                           copies[i], words[i], written));
      end
      check(upset.ue[ECC_TABLE] - ue0 >= words.size(), $sformatf(
            "%0d uncorrectable table reads in one pass over %0d words with two flips", upset.ue[ECC_TABLE] - ue0,
            words.size()));
      foreach (ecc_regs[i]) apb.read(ecc_regs[i], d);

      // Flips in the copy a load writes, made while the scrubber works through it: a write-back raced by a load
      // write must not restore the old word, so the copy reads back as the new table. The table is idle, so the
      // load of bring_up was swapped in at once, and the next load writes the other copy and swaps it in too.
      // the double flips are undone first, so that the points below read no uncorrectable word
      foreach (words[i]) upset.upset_flip(ECC_TABLE, copies[i], words[i], masks[i]);
      cycles(2);
      write(REG_ECC_CFG, ecc_cfg(1, 0, 1));
      for (int w = 0; w < TABLE_WORDS; w += 2) upset.upset_flip(ECC_TABLE, copy, w, 39'b1 << rng.range(38, 0));
      t = fw.random_table();
      load_table(t);
      begin
        int loaded = -1;
        void'(upset.last_write(ECC_TABLE, loaded, word, at));
        check(loaded == copy, $sformatf("the load wrote copy %0d, expected the shadow copy %0d", loaded, copy));
      end
      for (int w = 0; w < TABLE_WORDS; w++) begin
        write(REG_TBL_ADDR, w);
        apb.read(REG_TBL_DATA, d);
        check(d == t.w[w], $sformatf("TBL_DATA of word %0d after the load: %08h, expected %08h", w, d, t.w[w]));
      end

      // points over the scrubbed table
      post_points(4);
      run_points(4, 32, 150);
      quiesce(200000);
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      ecc_end(0);
    endtask

    // histogram scrubber: flips in idle buffers while disarmed, then an arming in the middle of a pass
    task t_ecc_disarmed_scrub();
      int interval = 2;
      longint pass = ecc_pass_cycles(2048, interval);
      int insts[$];
      int words[$];
      longint unsigned ce0;
      longint at;
      bit [31:0] d;
      max_cycles = 900_000;
      reset();
      scene_surfaces(2, 4, 3.0, 25.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      ecc_begin();
      write(REG_ECC_CFG, ecc_cfg(1, 1, interval));
      post_points(6);
      run_points(2, 32, 150);
      quiesce(200000);

      // single flips in both buffers of every bank, each read once and cleared by the scrubber
      ce0 = upset.ce[ECC_HIST];
      for (int i = 0; i < 40; i++) begin
        int inst = (2 * i + rng.range(1, 0)) % ECC_HIST_INSTANCES;
        int w = rng.range(inst >= 64 ? 255 : 2047, 0);
        bit dup = 0;
        foreach (insts[j]) if (insts[j] == inst && words[j] == w) dup = 1;
        if (dup) continue;
        insts.push_back(inst);
        words.push_back(w);
        upset.upset_flip(ECC_HIST, inst, w, 39'b1 << rng.range(30, 0));
      end
      at = vif.cycle;
      cycles(int'(pass));
      foreach (insts[i]) begin
        bit [38:0] state;
        longint written;
        void'(upset.word_state(ECC_HIST, insts[i], words[i], state, written));
        check(state == 0 && written > at, $sformatf(
              "histogram instance %0d word %0d: flips %h and last write in cycle %0d, %0d cycles after the flip",
              insts[i], words[i], state, written, pass));
      end
      check(upset.ce[ECC_HIST] - ce0 == insts.size(), $sformatf(
            "%0d corrected histogram reads for %0d flipped words", upset.ce[ECC_HIST] - ce0, insts.size()));
      check(upset.all_hist_read_cycle > at, "no scrub read seen while disarmed");
      foreach (ecc_regs[i]) apb.read(ecc_regs[i], d);

      // more flips, and ARM in the middle of the pass: the scrubber stops and the points run normally
      for (int i = 0; i < 40; i++)
      upset.upset_flip(ECC_HIST, rng.range(63, 0), rng.range(2047, 0), 39'b1 << rng.range(30, 0));
      cycles(int'(pass / 2));
      begin
        apb_done_t done;
        longint m0 = stream.sent_markers;
        apb.transfer(1, REG_CTRL, 1, done);
        at = done.cycle;
        cycles(8);
        sync_shot();
        for (int p = 0; p < 4; p++) plant_shots(32, 150);
        wait_markers(m0 + 1 + 3 * 32 + 1);
      end
      check(upset.all_hist_read_cycle <= at, $sformatf("a scrub read in cycle %0d, after the ARM write in cycle %0d",
                                                       upset.all_hist_read_cycle, at));
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters();
      check(sb.points_checked == 6, $sformatf("%0d points delivered, expected 6", sb.points_checked));
      ecc_end(0);
    endtask
