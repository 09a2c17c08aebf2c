    // health monitor

    localparam int HEALTH_SHOTS = 10;
    localparam int HEALTH_DEAD = 9;
    localparam int HEALTH_STUCK = 42;
    localparam int HEALTH_BRIGHT = 50;

    // counts of one point taken from the words as sent, independent of the model
    int unsigned word_acc[66];
    int unsigned word_bin[int];

    function void count_clear();
      foreach (word_acc[ch]) word_acc[ch] = 0;
      word_bin.delete();
    endfunction

    function void count_words(bit [31:0] words[$], int gate_lo, int gate_hi);
      foreach (words[i]) begin
        int ch = words[i][21:15];
        int bin = words[i][14:5];
        if (words[i][30] || ch > 65) continue;
        if (ch < 64 && (bin < gate_lo || bin > gate_hi)) continue;
        word_acc[ch]++;
        if (word_bin.exists(1024 * ch + bin)) word_bin[1024*ch+bin]++;
        else word_bin[1024*ch+bin] = 1;
      end
    endfunction

    function int unsigned count_saturated();
      int unsigned n = 0;
      foreach (word_bin[k]) if (word_bin[k] > 1023) n += word_bin[k] - 1023;
      return n;
    endfunction

    task wait_checked(int n, longint limit = 40000);
      longint t0 = vif.cycle;
      while (sb.points_checked < n && vif.cycle - t0 < limit) cycles(8);
      check(sb.points_checked >= n, $sformatf("point %0d never written back", n - 1));
      cycles(20);
    endtask

    // health registers after point k has been checked and before point k+1 closes
    task health_checkpoint(int k);
      bit [31:0] d;
      bit [31:0] v;
      bit known;
      apb.read(REG_HEALTH_STATUS, d);
      check(d == model.health_must, $sformatf("after point %0d: HEALTH_STATUS %02h, expected %02h", k, d,
                                              model.health_must));
      foreach (health_regs[i]) begin
        void'(model.apb_read(health_regs[i], v, known));
        apb.read(health_regs[i], d);
        check(d == v, $sformatf("after point %0d: register 0x%03h %08h, expected %08h", k, health_regs[i], d, v));
      end
      apb.read(REG_INT_STATUS, d);
      check(d[IRQ_HEALTH] == model.int_must[IRQ_HEALTH], $sformatf(
            "after point %0d: INT_STATUS.HEALTH %0d, expected %0d", k, d[IRQ_HEALTH], model.int_must[IRQ_HEALTH]));
      cycles(2);
      check(vif.irq == d[IRQ_HEALTH], $sformatf("after point %0d: o_irq %0d with INT_STATUS.HEALTH %0d only enabled",
                                                k, vif.irq, d[IRQ_HEALTH]));
      check(model.points.size() == k + 1, $sformatf(
            "health: point %0d closed before the registers of point %0d were read", k + 1, k));
    endtask

    task health_clear(string what);
      bit [31:0] d;
      write(REG_HEALTH_STATUS, 32'h3f);
      write(REG_INT_STATUS, 1 << IRQ_HEALTH);
      expect_reg(REG_HEALTH_STATUS, 0, '1, what);
      apb.read(REG_INT_STATUS, d);
      check(!d[IRQ_HEALTH], $sformatf("INT_STATUS %03h %s", d, what));
      cycles(2);
      check(!vif.irq, {"o_irq high ", what});
    endtask

    // shots of one point of the health test, with the low-count channels added
    function void health_point(int p);
      bit [31:0] words[$];
      count_clear();
      for (int s = 0; s < HEALTH_SHOTS; s++) begin
        plant.gen_shot(tag, words);
        // channel 20 one bin and 5 events, 21 one bin and 8, 22 two bins and 9
        if (s < 5) words.push_back(ev_word(0, tag, 7'd20, 15'({10'd500, 5'(s)})));
        if (s < 8) words.push_back(ev_word(0, tag, 7'd21, 15'({10'd600, 5'(3 * s)})));
        if (s < 8) words.push_back(ev_word(0, tag, 7'd22, 15'({10'd700, 5'(s)})));
        if (s == 0) words.push_back(ev_word(0, tag, 7'd22, 15'({10'd701, 5'(s)})));
        count_words(words, 24, 1023);
        new_shot(words, 0);
      end
    endfunction

    function bit [63:0] chan_bits(int chans[$]);
      bit [63:0] m = 0;
      foreach (chans[i]) m[chans[i]] = 1;
      return m;
    endfunction

    task t_health();
      int npts = 11;
      int unsigned acc[16][66];
      int unsigned sat[16];
      bit [63:0] want_map[6];
      bit [31:0] d;
      max_cycles = 400000;
      reset();
      scene_surfaces(1, 2, 3.0, 10.0, 0.002);
      for (int ch = 20; ch <= 22; ch++) begin
        plant.n_surf[ch] = 0;
        plant.ambient_per_ns[ch] = 0.0;
      end
      bring_up(frame(HEALTH_SHOTS, 4), gate_reg(24, 1023), 64);
      write(REG_HEALTH_STUCK, 32'h0008_0003);
      write(REG_HEALTH_SAT, 0);
      write(REG_INT_ENABLE, 1 << IRQ_HEALTH);
      post_points(npts + 4);

      // the scene of every point, generated ahead
      arm();
      sync_shot();
      for (int p = 0; p < npts; p++) begin
        plant.dead[HEALTH_DEAD] = (p < 5) || (p == 7) || (p == 8);
        plant.stuck_ts[HEALTH_STUCK] = (p == 4) ? -1 : 300 * 32 + 7;
        plant.ambient_per_ns[HEALTH_BRIGHT] = (p == 6 || p == 7) ? 0.05 : 0.002;
        plant.ambient_per_ns[HEALTH_STUCK] = (p == 8 || p == 9) ? 0.15 : 0.002;
        plant.ref_enable[0] = (p != 10);
        plant.ref_enable[1] = (p != 10);
        health_point(p);
        foreach (word_acc[ch]) acc[p][ch] = word_acc[ch];
        sat[p] = count_saturated();
      end
      plant.ref_enable[0] = 1;
      plant.ref_enable[1] = 1;
      $display("health: channel %0d counts %0d and %0d, saturated hits %0d and %0d", HEALTH_BRIGHT,
               acc[6][HEALTH_BRIGHT], acc[7][HEALTH_BRIGHT], sat[8], sat[9]);
      check(sat[8] > 0 && sat[9] > 0 && acc[6][HEALTH_BRIGHT] > 200 && acc[7][HEALTH_BRIGHT] > 200,
            "health: the scene does not saturate or has no bright channel");

      // stuck from point 2 on: dead 9, one-code 42 and channel 21 at exactly STUCK_MIN
      want_map[0] = 0;
      want_map[1] = 0;
      want_map[2] = chan_bits('{HEALTH_DEAD, 21, HEALTH_STUCK});
      want_map[3] = want_map[2];
      want_map[4] = chan_bits('{HEALTH_DEAD, 21});
      want_map[5] = chan_bits('{21});

      for (int p = 0; p < npts; p++) begin
        wait_checked(p + 1);
        health_checkpoint(p);
        if (p < 6) begin
          bit [63:0] m;
          m = model.stuck_map();
          check(m == want_map[p], $sformatf("model: stuck map %016h after point %0d, the test expects %016h",
                                            m, p, want_map[p]));
        end
        case (p)
          2: check(model.health_must[5] && model.stuck_chan == HEALTH_STUCK, "model: no stuck channel 42 at point 2");
          4: check(model.stuck_chan == 21, "model: STUCK_CHAN is not 21 after channel 42 recovered");
          6: check(model.health_must[0] && model.health_chan == HEALTH_BRIGHT, "model: channel 50 did not trip RATE_HIGH");
          7: check(!model.health_must[0] && model.health_must[1] && model.health_chan == HEALTH_DEAD,
                   "model: point 7 should trip RATE_LOW on channel 9 alone");
          8: check(model.health_must[1] && model.health_chan == 20 && model.health_must[2],
                   "model: point 8 should trip RATE_LOW up to channel 20 and SATURATION");
          9: check((model.health_must & 6'h1f) == 0, "model: point 9 should trip no rate or saturation");
          10: check(model.health_must[3] && model.points[10].ref_lost, "model: point 10 has a reference");
          default: ;
        endcase
        if (p == npts - 1) break;

        // settings and clears for point p + 1, which closes later
        case (p + 1)
          3: health_clear("before point 3");
          6: begin
            // a smaller STUCK_POINTS acts on the map at once and sets no status
            bit [63:0] m = chan_bits('{21, HEALTH_STUCK});
            write(REG_HEALTH_STUCK, 32'h0008_0001);
            expect_reg(REG_STUCK_MAP0, m[31:0], '1, "with STUCK_POINTS 1");
            expect_reg(REG_STUCK_MAP1, m[63:32], '1, "with STUCK_POINTS 1");
            expect_reg(REG_HEALTH_STATUS, model.health_must, '1, "after a change of STUCK_POINTS");
            check(model.stuck_map() == m, "model: channels 21 and 42 should be in the map with STUCK_POINTS 1");
            write(REG_HEALTH_STUCK, 32'h0009_0003);
            m = chan_bits('{21});
            expect_reg(REG_STUCK_MAP0, m[31:0], '1, "with STUCK_POINTS 3 again");
            expect_reg(REG_STUCK_MAP1, m[63:32], '1, "with STUCK_POINTS 3 again");
            health_clear("before point 6");
            write(REG_HEALTH_CFG, acc[6][HEALTH_BRIGHT] - 1);
          end
          7: begin
            health_clear("before point 7");
            write(REG_HEALTH_CFG, (5 << 16) | acc[7][HEALTH_BRIGHT]);
          end
          8: begin
            health_clear("before point 8");
            write(REG_HEALTH_CFG, (6 << 16) | 32'hffff);
            write(REG_HEALTH_SAT, sat[8] - 1);
          end
          9: begin
            health_clear("before point 9");
            write(REG_HEALTH_CFG, 32'h0000_ffff);
            write(REG_HEALTH_SAT, sat[9]);
          end
          10: begin
            health_clear("before point 10");
            write(REG_HEALTH_SAT, 32'hffff);
            write(REG_CTRL, 0);
          end
          default: ;
        endcase
      end
      wait_stream_idle();
      quiesce();
      expect_reg(REG_CNT_OVERRUN, 0, '1, "before the short points");

      // Short FIRST_PHOTON points back to back run out of buffers. Channel 5 has all its events in the fold bin,
      // which is left out of the largest count, so it is not stuck; channel 6 has them all in bin 100.
      health_clear("before the short points");
      write(REG_FRAME_CFG, frame(HEALTH_SHOTS, 4, 1));
      stream.shot_period = 0;
      arm();
      sync_shot();
      for (int s = 0; s < 3 * HEALTH_SHOTS; s++) begin
        bit [31:0] words[$];
        words.push_back(ev_word(0, tag, 7'd5, 15'({10'd3, 5'(s)})));
        words.push_back(ev_word(0, tag, 7'd6, 15'({10'd100, 5'(s)})));
        new_shot(words, 2);
      end
      wait_markers(1 + npts * HEALTH_SHOTS + 1 + 2 * HEALTH_SHOTS + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      apb.read(REG_CNT_OVERRUN, d);
      check(d > 0, "health: short points counted no overrun");
      apb.read(REG_HEALTH_STATUS, d);
      check(d[4] && (d & ~32'h10) == model.health_must, $sformatf(
            "HEALTH_STATUS %02h after the short points, expected OVERRUN with %02h", d, model.health_must));
      apb.read(REG_INT_STATUS, d);
      check(d[IRQ_OVERRUN] && d[IRQ_HEALTH], $sformatf("INT_STATUS %03h lacks OVERRUN or HEALTH", d));
      check(vif.irq, "o_irq low with INT_STATUS.HEALTH set");
      check(model.stuck_map() == ~(64'(1) << 5) && model.stuck_chan == 63,
            "model: the short points should leave every channel but 5 stuck");
      expect_reg(REG_STUCK_MAP0, 32'hffff_ffdf, '1, "after the short points");
      write(REG_HEALTH_STATUS, 32'h10);
      apb.read(REG_HEALTH_STATUS, d);
      check(d == (model.health_must & ~6'h10), $sformatf("HEALTH_STATUS %02h after W1C of OVERRUN, expected %02h", d,
                                                        model.health_must & ~6'h10));
      check_counters(0);
      check(sb.points_checked == npts + 3, $sformatf("%0d points delivered, expected %0d", sb.points_checked,
                                                     npts + 3));
    endtask
