    // test state
    bit [31:0] w[$];  // words of the shot being built
    bit first_read_done;
    bit [31:0] first_read_data;
    bit first_read_err;
    longint first_read_cycle;
    string edge_cases[] = '{"echo_at_bin_0", "echo_at_bin_1023", "echo_at_gate_lo_me", "echo_at_gate_hi_me",
                            "echo_at_gate_lo_fp", "echo_at_gate_hi_fp"};
    string temp_cases[] = '{"temp_below_table", "temp_above_table", "temp_last_breakpoint",
                            "temp_on_breakpoint", "temp_between_breakpoints"};

    // scenes

    function void scene_surfaces(int min_surf, int max_surf, real min_ph, real max_ph,
                                 real ambient = 0.002);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        int n = rng.range(max_surf, min_surf);
        real r = 8.0 + 20.0 * rng.uniform();
        for (int s = 0; s < n; s++) begin
          plant.add_surface(ch, r, min_ph + (max_ph - min_ph) * rng.uniform());
          r = r + 10.0 + 60.0 * rng.uniform();
        end
        plant.ambient_per_ns[ch] = ambient;
      end
    endfunction

    function bit [31:0] frame(int shots, int echoes, bit mode = 0, bit dump = 0);
      return 32'(shots) | (32'(mode) << 12) | (32'(dump) << 14) | (32'(echoes) << 16);
    endfunction

    function bit [31:0] gate_reg(int lo, int hi);
      return 32'(lo) | (32'(hi) << 16);
    endfunction

    // register access

    task t_reg_access();
      bit [11:0] undefined[] = '{12'h00c, 12'h06c, 12'h104, 12'h200, 12'h0dc, 12'h0ec, 12'h0f8,
                                 12'h0fc, 12'h100, 12'h400, 12'hffc};
      bit [11:0] ro[] = '{REG_ID, REG_STATUS, REG_TEMP_STATUS, REG_CAL_STATUS, REG_DESC_TAIL,
                          REG_DROP_COUNT, REG_DMA_STATUS, REG_DMA_ERR_ADDR, REG_HEALTH_CHAN,
                          REG_TBL_DATA, REG_CAL_FAIL0, REG_CAL_FAIL1, REG_CAL_FAIL2,
                          REG_CNT_ACCEPTED, REG_CNT_POINTS, REG_CNT_REF_DOUBLE, REG_CNT_ZOOM_GUARD,
                          REG_CNT_ZOOM_OUT, REG_STUCK_MAP0, REG_STUCK_MAP1, REG_CNT_COINC_DROP};
      bit [11:0] rw[] = '{REG_FRAME_CFG, REG_FRAME_GATE, REG_DET_TAPS0, REG_DET_TAPS1, REG_DET_CFG,
                          REG_REF_WIN, REG_REF_CFG, REG_PILEUP_CFG, REG_CAL_TARGET, REG_CAL_SHOTS,
                          REG_TRACK_CFG, REG_TEMP_CFG, REG_INT_ENABLE, REG_HEALTH_CFG,
                          REG_HEALTH_SAT, REG_TBL_ADDR, REG_DMA_BASE, REG_DMA_SIZE, REG_HEALTH_STUCK,
                          REG_ZOOM_CFG, REG_COINC_CFG};
      bit [31:0] d;
      lrp_table t;
      max_cycles = 300000;
      zoom_regs = 1;
      temp.code = 12'h5a3;
      reset();
      cycles(4);
      wait_init();

      // reset values
      for (int a = 0; a < 12'h100; a += 4) if (model.is_defined(12'(a))) apb.read(12'(a), d);
      expect_reg(REG_STATUS, 32'h0000_3004, 32'h0000_3f7f, "after reset");
      expect_reg(REG_TEMP_STATUS, 32'h5a3, 32'hfff, "code now");
      for (int i = 0; i < 15; i++) expect_reg(12'(REG_CNT_ACCEPTED + 4 * i), 0);
      expect_reg(REG_ZOOM_CFG, 32'h0004_0800);
      expect_reg(REG_COINC_CFG, COINC_CFG_RESET_VALUE);
      expect_reg(REG_CNT_COINC_DROP, 0);
      expect_reg(REG_DESC_TAIL, 0);
      expect_reg(REG_DROP_COUNT, 0);
      expect_reg(REG_DMA_STATUS, 0);
      expect_reg(REG_DMA_ERR_ADDR, 0);
      expect_reg(REG_INT_STATUS, 0);
      expect_reg(REG_HEALTH_STATUS, 0);
      expect_reg(REG_HEALTH_CHAN, 0);
      expect_reg(REG_HEALTH_STUCK, 32'h0008_0004);
      expect_reg(REG_STUCK_MAP0, 0);
      expect_reg(REG_STUCK_MAP1, 0);
      expect_reg(REG_CAL_STATUS, 0);
      expect_reg(REG_CAL_FAIL0, 0);
      expect_reg(REG_CAL_FAIL1, 0);
      expect_reg(REG_CAL_FAIL2, 0);
      check(vif.irq == 0, "o_irq high after reset");

      // undefined addresses and read-only registers
      foreach (undefined[i]) begin
        apb.read(undefined[i], d);
        write(undefined[i], rng.u32());
      end
      foreach (ro[i]) begin
        write(ro[i], rng.u32());
        apb.read(ro[i], d);
      end
      expect_reg(REG_ID, SPEC_ID);
      expect_reg(REG_DESC_TAIL, 0);
      expect_reg(REG_CNT_ACCEPTED, 0);

      // read-write registers with legal values
      repeat (6) begin
        foreach (rw[i]) begin
          bit [31:0] v = rng.u32() & model.rw_mask(rw[i]);
          case (rw[i])
            REG_FRAME_CFG: begin
              int shots = rng.range(256, 8);
              int echoes = rng.range(4, 1);
              bit mode = 1'(rng.range(1, 0));
              v = frame(shots, echoes, mode, rng.range(1, 0));
            end
            REG_FRAME_GATE: begin
              int lo = rng.range(2047, 0);
              v = gate_reg(lo, rng.range(2047, lo));
            end
            REG_REF_WIN: begin
              int lo = rng.range(1023, 0);
              v = gate_reg(lo, rng.range(1023, lo));
            end
            // COARSE_SHOTS within the SHOTS that FRAME_CFG reads back
            REG_ZOOM_CFG: begin
              v = rng.range(1, 0);
              v |= rng.range(model.regs[REG_FRAME_CFG][8:0] / 2, 4) << 8;
              v |= rng.range(1023, 0) << 16;
            end
            REG_DET_CFG: begin
              v = rng.range(255, 0);
              v |= rng.range(15, 1) << 8;
              v |= rng.range(3, 1) << 12;
            end
            REG_PILEUP_CFG: v = rng.range(256, 0);
            REG_CAL_SHOTS: v = rng.range(32'hfffff, 8);
            REG_TEMP_CFG: begin
              v = rng.range(4095, 0);
              v |= rng.range(8, 0) << 16;
            end
            REG_DMA_SIZE: v = rng.range(65535, 2);
            REG_TBL_ADDR: begin
              v = rng.range(1071, 0);
              v |= rng.range(1, 0) << 16;
            end
            REG_HEALTH_STUCK: begin
              v = rng.range(15, 1);
              v |= rng.range(1023, 0) << 16;
            end
            REG_COINC_CFG: begin
              v = rng.u32() & 32'hffff_ffe3;
              v |= rng.range(5, 1) << 2;
            end
            default: ;
          endcase
          write(rw[i], v);
          apb.read(rw[i], d);
        end
        begin
          bit [31:0] v = rng.range(12, 0) << 4;
          write(REG_CAL_CTRL, v | (rng.range(7, 0) << 8));
        end
        apb.read(REG_CAL_CTRL, d);
        check(d == model.regs[REG_CAL_CTRL], $sformatf("CAL_CTRL %08h, expected %08h", d,
                                                      model.regs[REG_CAL_CTRL]));
      end

      // illegal values leave the register unchanged
      write(REG_FRAME_CFG, frame(7, 4));
      write(REG_FRAME_CFG, frame(257, 4));
      write(REG_FRAME_CFG, frame(32, 0));
      write(REG_FRAME_CFG, frame(32, 5));
      write(REG_FRAME_CFG, frame(32, 4) | (1 << 13));
      apb.read(REG_FRAME_CFG, d);
      write(REG_FRAME_GATE, gate_reg(100, 99));
      write(REG_REF_WIN, gate_reg(1023, 0));
      apb.read(REG_FRAME_GATE, d);
      apb.read(REG_REF_WIN, d);
      write(REG_DET_CFG, 32'h0000_2050);
      write(REG_DET_CFG, 32'h0000_0250);
      apb.read(REG_DET_CFG, d);
      write(REG_PILEUP_CFG, 257);
      write(REG_CAL_CTRL, 13 << 4);
      write(REG_CAL_SHOTS, 7);
      write(REG_TEMP_CFG, 9 << 16);
      write(REG_DMA_SIZE, 1);
      write(REG_HEALTH_STUCK, 32'h0008_0000);
      apb.read(REG_HEALTH_STUCK, d);
      write(REG_COINC_CFG, 32'h0000_1021);
      write(REG_COINC_CFG, 32'h0000_1039);
      write(REG_COINC_CFG, 32'h0000_103d);
      apb.read(REG_COINC_CFG, d);
      write(REG_ZOOM_CFG, 32'h0004_0400);
      write(REG_FRAME_CFG, frame(32, 4));
      write(REG_ZOOM_CFG, 32'h0004_0301);
      write(REG_ZOOM_CFG, 32'h0004_1101);
      write(REG_ZOOM_CFG, 32'h0004_1001);
      write(REG_FRAME_CFG, frame(31, 4));
      write(REG_FRAME_CFG, frame(32, 4) | (1 << 14));
      write(REG_FRAME_GATE, gate_reg(2047, 2046));
      write(REG_FRAME_GATE, gate_reg(1500, 2047));
      apb.read(REG_FRAME_GATE, d);
      apb.read(REG_ZOOM_CFG, d);
      apb.read(REG_FRAME_CFG, d);
      apb.read(REG_PILEUP_CFG, d);
      apb.read(REG_CAL_SHOTS, d);
      apb.read(REG_TEMP_CFG, d);
      apb.read(REG_DMA_SIZE, d);
      write(REG_DMA_SIZE, 16);
      write(REG_DESC_HEAD, 16);
      write(REG_DESC_HEAD, 15);
      apb.read(REG_DESC_HEAD, d);
      write(REG_DESC_HEAD, 0);

      // ring registers and ENABLE refuse writes while armed
      write(REG_ZOOM_CFG, 32'h0004_0400);
      write(REG_FRAME_CFG, frame(8, 4));
      write(REG_FRAME_GATE, gate_reg(0, 1023));
      write(REG_DMA_SIZE, 0);
      write(REG_INT_ENABLE, 0);
      write(REG_CTRL, 1);
      write(REG_DMA_SIZE, 8);
      write(REG_DMA_BASE, 32'h0002_0000);
      write(REG_ZOOM_CFG, 32'h0004_0401);
      write(REG_ZOOM_CFG, 32'h0007_0400);
      apb.read(REG_DMA_SIZE, d);
      apb.read(REG_CTRL, d);
      apb.read(REG_ZOOM_CFG, d);

      // one point with the ring off: dropped, raising DROP and REF_FAULT
      sync_shot();
      for (int s = 0; s < 8; s++) begin
        bit [31:0] none[$];
        new_shot(none, 30);
      end
      wait_markers(2);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.int_must[IRQ_DROP], "model: the point was not dropped");
      write(REG_INT_ENABLE, 1 << IRQ_DROP);
      cycles(4);
      check(vif.irq == 1, "o_irq low with INT_STATUS.DROP and INT_ENABLE.DROP set");
      write(REG_INT_STATUS, 1 << IRQ_DROP);
      cycles(4);
      check(vif.irq == 0, "o_irq high after DROP was cleared by W1C");
      apb.read(REG_INT_STATUS, d);
      check(d == model.int_must, $sformatf("INT_STATUS %03h after W1C of DROP, expected %03h", d,
                                           model.int_must));
      write(REG_INT_STATUS, 10'h3ff);
      expect_reg(REG_INT_STATUS, 0, '1, "after W1C of all bits");
      apb.read(REG_HEALTH_STATUS, d);
      check(d[3], $sformatf("HEALTH_STATUS %02h lacks REF_LOSS", d));
      write(REG_HEALTH_STATUS, 6'h3f);
      expect_reg(REG_HEALTH_STATUS, 0, '1, "after W1C");

      // counters clear
      expect_reg(REG_CNT_POINTS, 1);
      write(REG_CNT_CLEAR, 1);
      expect_reg(REG_CNT_POINTS, 0);
      expect_reg(REG_CNT_REF_MISSING, 0);
      expect_reg(REG_DROP_COUNT, 0);

      // table read-back through TBL_ADDR and TBL_DATA
      write(REG_DMA_SIZE, 0);
      fw.setup_ring(8);
      t = fw.random_table();
      load_table(t);
      foreach (undefined[i]) begin
        int word = (i == 0) ? 0 : (i == 1) ? 1071 : (i == 2) ? 1056 : rng.range(1071, 0);
        write(REG_TBL_ADDR, word);
        apb.read(REG_TBL_DATA, d);
        check(d == t.w[word], $sformatf("TBL_DATA word %0d: %08h, expected %08h", word, d, t.w[word]));
      end
      quiesce();
      check_counters();
    endtask

    // first call

    task t_first_call();
      max_cycles = 400000;
      reset();
      scene_surfaces(2, 4, 3.0, 25.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      post_points(6);
      run_points(4, 32, 150);
      quiesce();
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
    endtask

    // throughput

    task t_throughput();
      int n = 5328;
      real pct;
      max_cycles = 500000;
      reset();
      bring_up(frame(32, 4), gate_reg(0, 1023));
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
        new_shot(w, 0);
        if (s == 2 * 32 + 2) begin
          wait_markers(1 + 2 * 32 + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      pct = 100.0 * real'(stream.ready_cycles) / real'(stream.busy_cycles);
      $display("throughput: ready on %0d of %0d busy cycles (%0.3f%%), %0d events sent",
               stream.ready_cycles, stream.busy_cycles, pct, stream.sent_events);
      check(pct >= 99.5, $sformatf("ready high on %0.3f%% of cycles, below 99.5%%", pct));
      quiesce(120000);
      check_counters();
      check(model.cnt[model.CNT_ACCEPTED] == stream.sent_events - 0 - model.cnt[model.CNT_DISARMED] -
            model.cnt[model.CNT_GATED], "events sent but neither accumulated nor counted");
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
    endtask

    // bank storms

    task t_bank_storm();
      max_cycles = 400000;
      reset();
      bring_up(frame(8, 4), gate_reg(0, 1023));
      post_points(4);
      stream.idle_pct = 0;
      stream.shot_period = 0;
      stream.sparse_lanes = 0;
      arm();
      sync_shot();
      for (int s = 0; s < 3 * 8; s++) begin
        bit [31:0] w[$];
        int hot = 300 + (s / 8);
        int n = 160 + rng.range(3, 0);
        for (int i = 0; i < n; i++)
        w.push_back(ev_word(0, tag, 7'd5, 15'({10'(hot), 5'(rng.u32())})));
        // pairs to neighbouring bins and same-bank traffic in the same cycles
        for (int i = 0; i < 40; i++) begin
          w.push_back(ev_word(0, tag, 7'd13, 15'({10'(500), 5'(rng.u32())})));
          w.push_back(ev_word(0, tag, 7'd13, 15'({10'(500), 5'(rng.u32())})));
          w.push_back(ev_word(0, tag, 7'd13, 15'({10'(501), 5'(rng.u32())})));
          w.push_back(ev_word(0, tag, 7'd21, 15'({10'(500), 5'(rng.u32())})));
        end
        for (int i = 0; i < 20; i++) begin
          w.push_back(ev_word(0, tag, 7'd64, 15'({10'(8), 5'(rng.u32())})));
          w.push_back(ev_word(0, tag, 7'd65, 15'({10'(8), 5'(rng.u32())})));
        end
        new_shot(w, rng.range(1, 0) ? 0 : 20);
        if (s == 2 * 8 + 2) begin
          wait_markers(1 + 2 * 8 + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      quiesce(120000);
      check_counters(0);
      check(model.cnt[model.CNT_SATURATED] > 0, "bank_storm reached no saturation");
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
    endtask

    task t_bank_storm_one_bank();
      real pct;
      max_cycles = 600000;
      reset();
      bring_up(frame(8, 4), gate_reg(0, 1023));
      post_points(4);
      stream.idle_pct = 0;
      stream.shot_period = 0;
      stream.sparse_lanes = 0;
      arm();
      sync_shot();
      for (int s = 0; s < 3 * 8; s++) begin
        bit [31:0] w[$];
        for (int i = 0; i < 2000; i++) begin
          int ch = 3 + 8 * rng.range(7, 0);
          w.push_back(ev_word(0, tag, 7'(ch), 15'(rng.u32())));
        end
        new_shot(w, 0);
        if (s == 2 * 8 + 2) begin
          wait_markers(1 + 2 * 8 + 1);
          write(REG_CTRL, 0);
        end
      end
      wait_stream_idle();
      pct = 100.0 * real'(stream.ready_cycles) / real'(stream.busy_cycles);
      $display("bank storm: ready on %0.2f%% of busy cycles, %0d events sent", pct, stream.sent_events);
      quiesce(120000);
      check_counters(0);
      check(stream.sent_events == model.cnt[model.CNT_ACCEPTED] + model.cnt[model.CNT_DISARMED],
            $sformatf("events sent %0d, accepted %0d + disarmed %0d", stream.sent_events,
                      model.cnt[model.CNT_ACCEPTED], model.cnt[model.CNT_DISARMED]));
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
    endtask

    // latency

    task t_latency();
      max_cycles = 900000;
      reset();
      scene_surfaces(4, 4, 4.0, 12.0, 0.004);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      axi.aw_stall = 10;
      axi.w_stall = 10;
      axi.b_stall = 10;
      axi.ar_stall = 10;
      axi.r_stall = 10;
      post_points(6);
      run_points(4, 32, 0);
      quiesce();
      check_counters();
      $display("latency: worst %0d cycles (%0.2f us) from the last marker to the last record beat, limit %0d cycles (25 us)",
               sb.worst_latency, sb.worst_latency * CLK_NS / 1000.0, LATENCY_LIMIT_CYCLES);
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      check(sb.worst_latency <= LATENCY_LIMIT_CYCLES, $sformatf(
            "record latency %0d cycles over the 25 us limit", sb.worst_latency));
    endtask

    // synthetic shots

    // events of one echo: n hits spread over bin-1..bin+1, residuals random
    function void add_echo(int ch, int bin, int n, bit [1:0] flags = 0);
      for (int i = 0; i < n; i++) begin
        int b = bin;
        int r = rng.range(99, 0);
        if (r < 20) b = bin - 1;
        else if (r < 40) b = bin + 1;
        if (b < 0) b = 0;
        if (b > 1023) b = 1023;
        w.push_back(ev_word(flags, tag, 7'(ch), 15'({10'(b), 5'(rng.u32())})));
      end
    endfunction

    function void add_ambient(int per_ch);
      for (int ch = 0; ch < 64; ch++)
      repeat (per_ch) w.push_back(ev_word(0, tag, 7'(ch), 15'(rng.u32())));
    endfunction

    function void add_ref(bit on64 = 1, bit on65 = 1);
      if (on64) add_echo(64, 8, 3);
      if (on65) add_echo(65, 9, 3);
    endfunction

    // random order within a shot, as lanes of several TDCs would mix them
    function void shuffle_words();
      for (int i = w.size() - 1; i > 0; i--) begin
        int j = rng.range(i, 0);
        bit [31:0] t = w[i];
        w[i] = w[j];
        w[j] = t;
      end
    endfunction

    task wait_point_mid(int point_index, int shots);
      wait_markers(1 + point_index * shots + shots / 2);
    endtask

    // reset in traffic

    task t_reset_midtraffic();
      bit [31:0] d;
      bit [31:0] one[$];
      lrp_rng reset_rng = new("one_cycle_reset");
      longint markers;
      longint pin_low;
      int points;
      max_cycles = 400000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      post_points(4);
      arm();
      sync_shot();
      plant_shots(64, 100);
      wait_markers(1 + 32 + 9);
      cycles(rng.range(50, 0));

      // reset with traffic on every port, which runs on until the logic is in reset
      reset_begin(7);

      // an access and an event wait for cycle 0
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
      for (int i = 0; i < 13; i++)
      expect_reg(12'(REG_CNT_ACCEPTED + 4 * i), (i == model.CNT_DISARMED) ? 1 : 0, '1, "after reset");
      expect_reg(REG_DESC_TAIL, 0);
      expect_reg(REG_INT_STATUS, 0);
      expect_reg(REG_CTRL, 0);
      expect_reg(REG_FRAME_CFG, 32'h0004_0020);
      check(axi.wdone.size() == 0 && axi.b_outstanding == 0, "axi activity right after reset");

      // and the block works again
      scene_surfaces(1, 3, 3.0, 15.0);
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(16, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
      post_points(4);
      run_points(2, 16, 100);
      quiesce();
      check_counters();
      check(sb.points_checked >= 2, $sformatf("%0d points delivered after reset", sb.points_checked));

      // a reset of one cycle at the pin in traffic
      post_points(4);
      arm();
      markers = stream.sent_markers;
      sync_shot();
      plant_shots(32, 100);
      wait_markers(markers + 1 + 16 + 9);
      cycles(reset_rng.range(50, 0));
      pin_low = vif.cycle + 1;
      reset_begin(1);
      stream.clear();
      reset_end();
      check(out_of_reset_cycle == pin_low + 1 + RESET_LATENCY, $sformatf(
            "one-cycle reset: cycle 0 is %0d cycles after the pin fell, planned %0d", out_of_reset_cycle - pin_low,
            1 + RESET_LATENCY));
      wait_init();
      wait_stream_idle();
      cycles(20);
      for (int i = 0; i < 13; i++) expect_reg(12'(REG_CNT_ACCEPTED + 4 * i), 0, '1, "after a one-cycle reset");
      expect_reg(REG_DESC_TAIL, 0);
      expect_reg(REG_INT_STATUS, 0);
      expect_reg(REG_CTRL, 0);
      expect_reg(REG_FRAME_CFG, 32'h0004_0020);

      // and the block works again
      points = sb.points_checked;
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(16, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
      post_points(4);
      run_points(2, 16, 100);
      quiesce();
      check_counters();
      check(sb.points_checked >= points + 2, $sformatf("%0d points delivered after a one-cycle reset",
                                                      sb.points_checked - points));
    endtask

    task apb_first_read();
      apb_req_t r;
      first_read_done = 0;
      r.id = apb.next_id++;
      r.write = 0;
      r.addr = REG_ID;
      r.data = 0;
      apb.q.push_back(r);
      fork
        begin
          while (!apb.results.exists(r.id)) @(posedge vif.clk);
          first_read_data = apb.results[r.id].rdata;
          first_read_err = apb.results[r.id].err;
          first_read_cycle = apb.results[r.id].cycle;
          first_read_done = 1;
          apb.results.delete(r.id);
        end
      join_none
    endtask

    // ring and memory

    task t_empty_ring();
      max_cycles = 700000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023), 8);
      post_points(2);
      arm();
      sync_shot();
      plant_shots(5 * 16, 300);
      wait_point_mid(3, 16);
      post_points(1);
      wait_markers(1 + 4 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.drop_count == 2, $sformatf("model dropped %0d points, the test expects 2", model.drop_count));
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
    endtask

    task t_axi_stall();
      max_cycles = 900000;
      reset();
      scene_surfaces(2, 4, 3.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      axi.aw_stall = 50;
      axi.w_stall = 50;
      axi.b_stall = 50;
      axi.ar_stall = 50;
      axi.r_stall = 50;
      axi.b_lat_max = 40;
      axi.r_lat_max = 60;
      axi.freeze_period = 7000;
      axi.freeze_len = 2500;
      post_points(8);
      run_points(6, 16, 60);
      quiesce(200000);
      check_counters(0);
      check(sb.points_checked == 6, $sformatf("%0d points delivered, expected 6", sb.points_checked));
    endtask

    task t_axi_error();
      bit [31:0] bad;
      max_cycles = 700000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      post_points(1);
      bad = fw.next_buf;
      post_points(2);
      axi.err_lo.push_back(bad);
      axi.err_hi.push_back(bad + 4095);
      axi.err_resp = rng.range(1, 0) ? 2'b10 : 2'b11;
      model.err_lo.push_back(bad);
      model.err_hi.push_back(bad + 4095);
      arm();
      sync_shot();
      plant_shots(5 * 16, 300);
      wait_point_mid(3, 16);
      axi.err_lo.delete();
      axi.err_hi.delete();
      model.err_lo.delete();
      model.err_hi.delete();
      expect_reg(REG_DMA_STATUS, 1, 1, "while halted");
      expect_reg(REG_DMA_ERR_ADDR, bad, '1, "after the error");
      write(REG_CTRL, 32'h5);
      wait_markers(1 + 4 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.drop_count == 1, $sformatf("model dropped %0d points, the test expects 1", model.drop_count));
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
    endtask

    task t_bad_desc();
      bit [31:0] a;
      max_cycles = 700000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      // table descriptors that fail their checks run nothing
      a = fw.alloc(8192);
      fw.post(a + 8, TBL_IMAGE_BYTES, 2);
      fw.post(a, TBL_IMAGE_BYTES - 16, 2);
      post_points(1);
      a = fw.alloc(8192);
      fw.post(a, 4096, 32'h0000_1230);
      fw.post(a, 4096, 32'habcd_0005);
      fw.post(a, 4095, 1);
      fw.post(a + 32, 8192, 1);
      post_points(2);
      run_points(6, 16, 200);
      quiesce();
      check_counters();
      check(model.drop_count == 4, $sformatf("model dropped %0d points, the test expects 4", model.drop_count));
      check(sb.points_checked == 2, $sformatf("%0d points delivered, expected 2", sb.points_checked));
    endtask

    // ingress errors

    task t_event_errors();
      bit [7:0] t0;
      max_cycles = 600000;
      reset();
      scene_surfaces(1, 2, 3.0, 10.0);
      bring_up(frame(16, 4), gate_reg(24, 1000));
      post_points(6);
      arm();
      sync_shot();
      // point 0: event errors
      for (int s = 0; s < 16; s++) begin
        plant.gen_shot(tag, w);
        if (s % 3 == 0) begin
          w.push_back(ev_word(2'b01, tag, 7'd5, 15'd9000));
          w.push_back(ev_word(2'b11, tag, 7'd6, 15'd9000));
          w.push_back(ev_word(2'b00, tag, 7'(66 + s), 15'd9000));
          w.push_back(ev_word(2'b00, tag, 7'd127, 15'd100));
          w.push_back(ev_word(2'b00, tag + 8'd3, 7'd7, 15'd9000));
          w.push_back(ev_word(2'b10, tag, 7'd8, 15'd9000));
          w.push_back(ev_word(2'b00, tag, 7'd9, 15'({10'd1010, 5'd3})));
          w.push_back(ev_word(2'b00, tag, 7'd9, 15'({10'd3, 5'd3})));
          w.push_back(ev_word(2'b00, tag, 7'd64, 15'({10'd1020, 5'd3})));
          shuffle_words();
        end
        new_shot(w, 300);
      end
      // point 1: a marker out of sequence, expected tag follows it
      for (int s = 0; s < 16; s++) begin
        plant.gen_shot(tag, w);
        if (s == 5) begin
          tb_shot x = new();
          x.words = w;
          x.tag = tag + 8'd40;
          x.gap_before = 300;
          stream.shots.push_back(x);
          tag = tag + 8'd41;
        end else new_shot(w, 300);
      end
      // points 2 and 3 clean
      plant_shots(2 * 16, 300);
      wait_markers(1 + 3 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.cnt[model.CNT_TAG_ERR] > 0 && model.cnt[model.CNT_CHAN_ERR] > 0 &&
            model.cnt[model.CNT_TDC_ERR] > 0 && model.cnt[model.CNT_MARKER_ERR] == 1 &&
            model.cnt[model.CNT_GATED] > 0, "event_errors did not reach every error");
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
    endtask

    task t_disarm_midtraffic();
      max_cycles = 900000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      post_points(8);
      arm();
      sync_shot();
      plant_shots(3 * 16 + 10, 150);
      plant_shots(16 + 12, 150);
      wait_markers(1 + 2 * 16 + 7);
      write(REG_CTRL, 0);
      wait_markers(1 + 3 * 16 + 4);
      write(REG_CTRL, 1);
      wait_markers(1 + 3 * 16 + 10 + 1 + 3);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.cnt[model.CNT_DISARMED] > 0 && model.cnt[model.CNT_MARKER_DISARMED] > 2,
            "disarm_midtraffic saw no disarmed traffic");
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
    endtask

    task t_flush_table();
      lrp_table t;
      max_cycles = 700000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023), 16);
      post_points(4);
      run_points(2, 16, 200);
      quiesce();
      // a flush while armed is refused, and the table behind the unused descriptors would never run
      write(REG_CTRL, 1);
      write(REG_CTRL, 3);
      cycles(10);
      expect_reg(REG_DMA_STATUS, 4, 4, "FLUSH_REFUSED");
      write(REG_CTRL, 0);
      cycles(50);
      write(REG_CTRL, 2);
      cycles(10);
      expect_reg(REG_DMA_STATUS, 0, 4, "FLUSH_REFUSED after an accepted flush");
      expect_reg(REG_DESC_TAIL, fw.head, '1, "after the flush");
      t = fw.random_table();
      load_table(t);
      post_points(3);
      run_points(2, 16, 200);
      quiesce();
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
    endtask

    // corner cases

    task t_edges();
      int lo;
      int hi;
      max_cycles = 900000;
      reset();
      bring_up(frame(16, 4), gate_reg(0, 1023));
      write(REG_DET_TAPS0, 32'h0402_0100);
      write(REG_DET_TAPS1, 32'h0000_0001);
      post_points(8);
      arm();
      sync_shot();
      for (int p = 0; p < 4; p++) begin
        bit fp = (p >= 2);
        lo = (p == 0) ? 0 : 24;
        hi = (p == 0) ? 1023 : 1000;
        for (int s = 0; s < 16; s++) begin
          w.delete();
          add_ambient(fp ? 0 : 1);
          for (int ch = 0; ch < 64; ch += 4) begin
            int e = (ch / 4) % 4;
            int b = (e == 0) ? lo : (e == 1) ? lo + 1 : (e == 2) ? hi - 1 : hi;
            if (ch >= 32) b = (e < 2) ? 0 + e : 1022 + e - 2;
            if (fp) begin
              if (rng.range(99, 0) < 60)
                w.push_back(ev_word(0, tag, 7'(ch), 15'({10'(b), 5'(rng.u32())})));
            end else add_echo(ch, b, 5);
            if (!fp && ch < 32) add_echo(ch + 1, (e < 2) ? lo + 40 : hi - 40, 4);
          end
          add_ref();
          shuffle_words();
          new_shot(w, 200);
        end
        // the next point's configuration, written mid-point
        if (p < 3) begin
          wait_point_mid(p, 16);
          write(REG_FRAME_GATE, gate_reg(24, 1000));
          write(REG_FRAME_CFG, frame(16, 4, (p + 1 >= 2)));
          write(REG_DET_CFG, 32'h0000_3250 + 32'((p % 3) << 12) - 32'h1000 * (p % 3));
        end
      end
      wait_markers(1 + 3 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      foreach (edge_cases[i])
      check(model.seen(edge_cases[i]) > 0, $sformatf("edges never reached case %s", edge_cases[i]));
      check(sb.empty_checked > 0, "edges had no empty channel");
    endtask

    task t_close_echoes();
      max_cycles = 700000;
      reset();
      bring_up(frame(16, 4), gate_reg(24, 1023));
      write(REG_DET_CFG, 32'h0000_1150);
      post_points(6);
      arm();
      sync_shot();
      for (int p = 0; p < 3; p++) begin
        for (int s = 0; s < 16; s++) begin
          w.delete();
          add_ambient(1);
          for (int ch = 0; ch < 64; ch++) begin
            int b = 100 + 11 * ch;
            int gap = 1 + (ch % 3);
            repeat (6) w.push_back(ev_word(0, tag, 7'(ch), 15'({10'(b), 5'(rng.u32())})));
            repeat (4 + ch % 5) w.push_back(ev_word(0, tag, 7'(ch), 15'({10'(b + gap), 5'(rng.u32())})));
          end
          add_ref();
          shuffle_words();
          new_shot(w, 200);
        end
        if (p < 2) begin
          wait_point_mid(p, 16);
          write(REG_DET_CFG, 32'h0000_0150 | (32'(p + 2) << 12));
          write(REG_DET_TAPS0, (p == 0) ? 32'h0101_0000 : 32'h0302_0100);
          write(REG_DET_TAPS1, (p == 0) ? 32'h0000_0000 : 32'h0000_0102);
        end
      end
      wait_markers(1 + 2 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
      check(model.seen("echoes_closest") > 0, "close_echoes kept no two echoes at the closest distance");
    endtask

    task t_temp_corners();
      int codes[] = '{999, 1000, 1064, 1100, 1959, 1960, 1961, 4095, 0, 1032};
      int n = codes.size();
      max_cycles = 1200000;
      reset();
      scene_surfaces(1, 2, 4.0, 12.0);
      bring_up(frame(8, 4), gate_reg(24, 1023));
      write(REG_TEMP_CFG, 32'h0006_0000 | 1000);
      load_table(fw.random_table());
      post_points(n + 2);
      temp.code = codes[0];
      cycles(20);
      arm();
      sync_shot();
      plant_shots(n * 8, 300);
      for (int p = 1; p < n; p++) begin
        wait_point_mid(p - 1, 8);
        temp.code = codes[p];
        if (p == n - 2) write(REG_TEMP_CFG, 32'h0000_0000 | 1017);
      end
      wait_markers(1 + (n - 1) * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == n, $sformatf("%0d points delivered, expected %0d", sb.points_checked, n));
      foreach (temp_cases[i])
      check(model.seen(temp_cases[i]) > 0, $sformatf("temp_corners never reached case %s", temp_cases[i]));
    endtask

    task t_table_midpoint();
      int loads;
      max_cycles = 1200000;
      reset();
      scene_surfaces(2, 3, 4.0, 15.0);
      // a ring of five descriptors wraps during the test
      bring_up(frame(16, 4), gate_reg(24, 1023), 5);
      post_points(1);
      arm();
      sync_shot();
      plant_shots(5 * 16, 300);
      // a table posted behind the next point's descriptor lands early in the following point
      for (int p = 0; p < 5; p++) begin
        wait_point_mid(p, 16);
        if (p == 4) write(REG_CTRL, 0);
        fw.post_table(fw.random_table());
        if (p == 2) fw.post_table(fw.random_table());
        if (p < 4) post_points(1);
      end
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 5, $sformatf("%0d points delivered, expected 5", sb.points_checked));
    endtask

    task t_cfg_every_point();
      int npts = 10;
      lrp_rng writes;
      max_cycles = 1500000;
      reset();
      scene_surfaces(1, 3, 3.0, 12.0);
      bring_up(frame(8, 4), gate_reg(24, 1023), 64);
      axi.aw_stall = 30;
      axi.w_stall = 30;
      axi.b_stall = 30;
      axi.ar_stall = 30;
      axi.r_stall = 30;
      axi.freeze_period = 9000;
      axi.freeze_len = 1500;
      // points shorter than a sweep, so contexts and buffers run out
      stream.shot_period = 0;
      for (int i = 0; i < npts + 2; i++) begin
        post_points(1);
        fw.post_table(fw.random_table());
      end
      arm();
      sync_shot();
      plant_shots(npts * 8, 20);
      writes = process_rng("config_writes");
      while (stream.sent_markers < 1 + (npts - 1) * 8 + 1) begin
        int lo = writes.range(40, 0);
        case (writes.range(6, 0))
          0: begin
            int echoes = writes.range(4, 1);
            write(REG_FRAME_CFG, frame(8, echoes, writes.range(1, 0)));
          end
          1: write(REG_FRAME_GATE, gate_reg(lo, writes.range(1023, 900)));
          2: write(REG_DET_TAPS0, writes.u32() & 32'h0f0f_0f0f);
          3: write(REG_DET_TAPS1, writes.u32() & 32'h0f0f_0f0f);
          4: begin
            bit [31:0] v = writes.range(255, 0);
            v |= writes.range(15, 1) << 8;
            write(REG_DET_CFG, v | (writes.range(3, 1) << 12));
          end
          5: write(REG_CAL_CTRL, writes.range(7, 0) << 8 | (4 << 4));
          default: write(REG_REF_CFG, writes.range(8, 1));
        endcase
        cycles(writes.range(1500, 200));
      end
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(300000);
      check_counters(0);
      check(sb.points_checked == npts, $sformatf("%0d points delivered, expected %0d", sb.points_checked,
                                                 npts));
    endtask

    task t_ref_one_lost();
      max_cycles = 900000;
      reset();
      scene_surfaces(1, 3, 4.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      post_points(6);
      arm();
      sync_shot();
      plant_shots(16, 300);
      plant.ref_enable[1] = 0;
      plant_shots(16, 300);
      plant.ref_enable[1] = 1;
      plant.ref_enable[0] = 0;
      plant_shots(16, 300);
      plant.ref_enable[0] = 1;
      plant_shots(16, 300);
      wait_markers(1 + 3 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      check(model.seen("reference_10") > 0 && model.seen("reference_01") > 0 && model.seen("reference_11") > 0,
            "ref_one_lost did not reach points with one reference channel each");
    endtask

    task t_ref_lost();
      max_cycles = 900000;
      reset();
      scene_surfaces(1, 3, 4.0, 15.0);
      bring_up(frame(16, 4), gate_reg(24, 1023));
      post_points(6);
      arm();
      sync_shot();
      plant_shots(16, 300);
      plant.ref_enable[0] = 0;
      plant.ref_enable[1] = 0;
      plant_shots(16, 300);
      plant.ref_enable[0] = 1;
      plant.ref_enable[1] = 1;
      plant_shots(2 * 16, 300);
      wait_markers(1 + 3 * 16 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.points.size() > 1 && model.points[1].ref_lost, "model: point 1 is not REF_LOST");
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
    endtask

    task t_shoulders();
      max_cycles = 900000;
      reset();
      plant.clear_scene();
      plant.pulse_sigma_ns = 1.6;
      for (int ch = 0; ch < 64; ch++) begin
        int n = 3 + ch % 2;
        real r = 10.0 + 2.0 * (ch % 7);
        plant.add_surface(ch, r, 40.0 + ch % 11);
        plant.add_surface(ch, r + 0.9, 25.0);
        plant.add_surface(ch, r + 25.0, 3.0);
        if (n == 4) plant.add_surface(ch, r + 60.0, 2.0);
        plant.ambient_per_ns[ch] = 0.02;
      end
      bring_up(frame(16, 4), gate_reg(24, 1023));
      write(REG_DET_CFG, 32'h0000_2330);
      post_points(6);
      run_points(3, 16, 300);
      quiesce();
      check_counters();
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
      check(model.seen("candidate_list_full") > 0 && model.seen("three_or_more_echoes") > 0,
            $sformatf("shoulders: candidate list full %0d times, %0d channels with three or more echoes",
                      model.seen("candidate_list_full"), model.seen("three_or_more_echoes")));
    endtask

    // pile-up

    task t_coates();
      max_cycles = 900000;
      reset();
      scene_surfaces(1, 3, 0.3, 1.5, 0.0015);
      plant.first_photon = 1;
      bring_up(frame(32, 4, 1), gate_reg(24, 1023));
      write(REG_FRAME_CFG, frame(32, 4, 1) | (1 << 13));
      write(REG_PILEUP_CFG, 6);
      write(REG_DET_TAPS0, 32'h0402_0100);
      write(REG_DET_TAPS1, 32'h0000_0102);
      post_points(6);
      arm();
      sync_shot();
      plant_shots(32);
      // brighter sun for the second point
      for (int ch = 0; ch < 64; ch++) plant.ambient_per_ns[ch] = 0.004;
      plant_shots(32);
      for (int ch = 0; ch < 64; ch++) plant.ambient_per_ns[ch] = 0.0005;
      plant_shots(32);
      wait_markers(1 + 2 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
      check(model.seen("floor_bin") > 0, "coates reached no floor bin");
    endtask

    // drift tracking

    // The reference time of a point scatters by about 15/16 LSB (one sigma) at 8 shots, because the dead time
    // keeps only the first photon of each reference pulse, and by about 7/16 LSB at TRACK_SHOTS. The offset point
    // has twice as many shots, so the deviation of the first tracked point scatters by about 9/16 LSB.
    localparam int TRACK_SHOTS = 32;
    localparam int TRACK_OFFSET_SHOTS = 64;
    localparam int TRACK_MARGIN = 48;

    task t_track_drift();
      int codes[10];
      lrp_table t;
      int e0;
      int m0;
      longint absolute_f;
      bit absolute_valid = 0;
      int differ = 0;
      int drift_points = 0;
      string deviations = "";
      max_cycles = 1500000;
      reset();
      scene_surfaces(1, 2, 4.0, 12.0);
      plant.ref_drift_ns = 2.0;
      bring_up(frame(TRACK_OFFSET_SHOTS, 4), gate_reg(24, 1023));
      write(REG_TRACK_CFG, TRACK_MARGIN);
      post_points(1);

      // The plant's table leaves out that the dead time keeps only the first photon of each reference pulse. A
      // first point without tracking measures that offset, and the reference rows take it, so that DRIFT later
      // shows the drift alone.
      write(REG_CAL_CTRL, 32'h0000_0300);
      run_points(1, TRACK_OFFSET_SHOTS);
      quiesce();
      e0 = model.points[0].t_ref - model.points[0].t_nom;
      t = model.active.copy();
      for (int k = 0; k < 16; k++)
      for (int ch = 64; ch < 66; ch++) t.set_row(ch, k, t.offset(ch, k) + e0, t.gain_dev(ch, k));
      load_table(t);
      write(REG_CAL_CTRL, 32'h0000_0302 | (2 << 4));
      write(REG_FRAME_CFG, frame(TRACK_SHOTS, 4));

      // A second table, its reference rows 40/16 LSB later, is taken up behind the fifth point of the run, so
      // that a later point restarts the filter on the new table epoch.
      post_points(5);
      t = t.copy();
      for (int k = 0; k < 16; k++)
      for (int ch = 64; ch < 66; ch++) t.set_row(ch, k, t.offset(ch, k) + 40, t.gain_dev(ch, k));
      fw.post_table(t);
      post_points(7);

      // The sensor follows the die, so the table's nominal reference moves with every point, while the reference
      // path drifts by half as much again as the table knows, 1.0 ns per 100 C or 23/16 LSB per point of 9 C.
      // TRACK_SHIFT 2 lags this ramp by 3 points, so the filtered deviation on the first table runs 0, 6, 16, 29,
      // 45 and 62, and after the restart on the second table 7 x 23 - 40 = 121 and more. The first points thus
      // stay 5 sigma below TRACK_MARGIN and the last ones 8 sigma above it. The seventh point has no reference.
      plant.ref_drift_ns = 3.0;
      for (int p = 0; p < 10; p++) begin
        plant.temp_c = 25.0 + 9.0 * p;
        codes[p] = plant.temp_code();
      end
      temp.code = codes[0];
      cycles(20);
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      for (int p = 0; p < 10; p++) begin
        plant.temp_c = 25.0 + 9.0 * p;
        plant.ref_enable[0] = (p != 6);
        plant.ref_enable[1] = (p != 6);
        plant_shots(TRACK_SHOTS);
      end
      // a point latches the code at its start, so the next code is set in the middle of the point before
      for (int p = 1; p < 10; p++) begin
        wait_markers(m0 + 1 + (p - 1) * TRACK_SHOTS + TRACK_SHOTS / 2);
        temp.code = codes[p];
      end
      wait_markers(m0 + 1 + 9 * TRACK_SHOTS + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 11, $sformatf("%0d points delivered, expected 11", sb.points_checked));
      check(model.int_must[IRQ_DRIFT] && model.seen("reference_00") > 0,
            "track_drift raised no DRIFT or had no point without a reference");
      check(table_loads == 3 && model.seen("track_epoch_restart") == 1, $sformatf(
            "track_drift: %0d table loads and %0d filter restarts on a new table epoch, expected 3 and 1",
            table_loads, model.seen("track_epoch_restart")));

      // The records match the model's deviation filter. A filter of the reference time itself would lag the
      // moving nominal, so the points where the two differ are what give the record check its power.
      for (int i = 1; i < model.points.size(); i++) begin
        dv_point p = model.points[i];
        check(p.temp == codes[i-1] && !p.temp_clamped, $sformatf(
              "track_drift: point %0d has code %0d, expected %0d", p.num, p.temp, codes[i-1]));
        if (p.drift) drift_points++;
        deviations = {deviations, p.ref_lost ? " -" : $sformatf(" %0d", p.t_use - p.t_nom)};
        if (p.ref_lost) continue;
        if (!absolute_valid) absolute_f = 4096 * longint'(p.t_ref);
        else absolute_f = absolute_f + ((4096 * longint'(p.t_ref) - absolute_f) >>> p.cfg.track_shift);
        absolute_valid = 1;
        if (((absolute_f + 2048) >>> 12) != p.t_use) differ++;
      end
      $display("track_drift: reference offset %0d (1/16 LSB) taken into the table, %0d of 10 points with DRIFT, %0d points where a filter of t_ref would give another t_use",
               e0, drift_points, differ);
      $display("track_drift: filtered deviation per point%s (1/16 LSB), TRACK_MARGIN %0d", deviations, TRACK_MARGIN);
      check(drift_points > 0 && drift_points < 9, $sformatf(
            "track_drift: %0d of the 9 points with a reference have DRIFT, expected some but not all", drift_points));
      check(differ >= 5, $sformatf("track_drift: only %0d points tell the deviation filter from a filter of t_ref",
                                   differ));
    endtask

    // factory calibration

    task t_factory();
      bit [31:0] d;
      max_cycles = 2500000;
      reset();
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = 100.0;
        // channel 17 sees nothing and must fail
        plant.surf_photons[ch][0] = 8.0;
        plant.n_surf[ch] = (ch == 17) ? 0 : 1;
        plant.ambient_per_ns[ch] = (ch == 17) ? 0.0 : 0.001;
      end
      bring_up(frame(32, 4), gate_reg(24, 1023));
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 128);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      expect_reg(REG_CAL_CTRL, 32'h0000_0341, '1, "with a factory run requested");
      post_points(8);
      arm();
      sync_shot();
      plant_shots(2 * 32);
      // one point of the run without a reference
      plant.ref_enable[0] = 0;
      plant.ref_enable[1] = 0;
      plant_shots(32);
      plant.ref_enable[0] = 1;
      plant.ref_enable[1] = 1;
      plant_shots(4 * 32);
      wait_markers(1 + 6 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 7, $sformatf("%0d points delivered, expected 7", sb.points_checked));
      check(model.int_must[IRQ_CAL_DONE], "the factory run never ended");
      check(model.fact_fail[17] && !model.fact_fail[0], "model: channel 17 should fail and channel 0 pass");
      for (int i = 0; i < 3; i++) begin
        bit [31:0] v;
        bit known;
        void'(model.apb_read(12'(REG_CAL_FAIL0 + 4 * i), v, known));
        expect_reg(12'(REG_CAL_FAIL0 + 4 * i), v, '1, "after the run");
      end
      for (int ch = 0; ch < 66; ch += 5) begin
        int word = 16 * ch + model.fact_k;
        write(REG_TBL_ADDR, word);
        apb.read(REG_TBL_DATA, d);
        check(d == model.active.w[word], $sformatf("TBL_DATA word %0d after the run: %08h, expected %08h",
                                                   word, d, model.active.w[word]));
      end
    endtask

    // dump

    task t_dump_late_desc();
      max_cycles = 1500000;
      reset();
      scene_surfaces(1, 3, 3.0, 12.0);
      bring_up(frame(32, 4, 0, 1), gate_reg(24, 1023), 16);
      arm();
      sync_shot();
      plant_shots(4 * 32);
      // the first point finds the ring empty, the others get descriptors posted late
      wait_point_mid(1, 32);
      post_points(1, 1);
      wait_markers(1 + 2 * 32 + 30);
      post_points(2, 1);
      wait_markers(1 + 3 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters();
      check(model.drop_count == 1, $sformatf("model dropped %0d points, the test expects 1", model.drop_count));
      check(sb.dumps_checked == 3, $sformatf("%0d dumps checked, expected 3", sb.dumps_checked));
    endtask

    // model alone

    // feeds the model directly and compares a clean echo with real arithmetic
    task t_model_selftest();
      lrp_table tb;
      dv_point p;
      real exp_t;
      int ch = 5;
      tb = new();
      foreach (tb.w[i]) tb.w[i] = 0;
      model.reset();
      void'(model.apb_write(REG_DMA_BASE, 32'h1000));
      void'(model.apb_write(REG_DMA_SIZE, 16));
      void'(model.apb_write(REG_FRAME_CFG, frame(8, 4)));
      void'(model.apb_write(REG_FRAME_GATE, gate_reg(24, 1023)));
      mem.write32(32'h1000, 32'h0010_0000);
      mem.write32(32'h1004, 4096);
      mem.write32(32'h1008, 1);
      void'(model.apb_write(REG_DESC_HEAD, 1));
      model.table_bufs.push_back(32'h2000);
      for (int i = 0; i < TABLE_WORDS; i++) mem.write32(32'h2000 + 4 * i, 0);
      model.table_load_done(32'h2000);
      void'(model.apb_write(REG_CTRL, 1));
      model.apply_arm();
      model.on_marker(8'd1);
      for (int s = 0; s < 8; s++) begin
        for (int i = 0; i < 10; i++) model.on_event(ev_word(0, 8'(2 + s), 7'(ch), 15'({10'd400, 5'd10})));
        for (int i = 0; i < 5; i++) model.on_event(ev_word(0, 8'(2 + s), 7'(ch), 15'({10'd401, 5'd20})));
        for (int i = 0; i < 3; i++) model.on_event(ev_word(0, 8'(2 + s), 7'd64, 15'({10'd10, 5'd16})));
        for (int i = 0; i < 3; i++) model.on_event(ev_word(0, 8'(2 + s), 7'd65, 15'({10'd10, 5'd16})));
        model.on_marker(8'(2 + s));
      end
      check(model.points.size() == 1, "model closed no point");
      p = model.points[0];
      // centroid of 80 hits at 400*32+10 and 40 at 401*32+20, background zero
      exp_t = 16.0 * (80.0 * (400 * 32 + 10) + 40.0 * (401 * 32 + 20)) / 120.0;
      $display("model: echoes %0d time16 %0d (real %0.2f) sig %0d width %0d t_ref %0d range %0d",
               p.echoes[ch].size(), p.echoes[ch][0].time16, exp_t, p.echoes[ch][0].sig,
               p.echoes[ch][0].width, p.t_ref, p.echoes[ch][0].range16);
      // an empty gate end has f = 0 and is no maximum
      check(p.echoes[ch].size() == 1 && !p.echoes[ch][0].dropped, "model: exactly one echo expected");
      check(p.echoes[ch][0].time16 - exp_t < 0.51 && exp_t - p.echoes[ch][0].time16 < 0.51,
            "model: centroid off");
      check(p.echoes[ch][0].sig == 120, "model: signal is not the hit count");
      check(p.t_ref == 16 * (10 * 32 + 16), $sformatf("model: t_ref %0d", p.t_ref));
      check(p.echoes[ch][0].range16 == p.echoes[ch][0].time16 - p.t_ref, "model: range with a zero table");
      check(model.claim_q.size() == 1 && model.wb_q.size() == 1, "model: claim");
      for (int c = 0; c < 64; c++)
      if (c != ch) check(p.echoes[c].size() == 0, "model: candidate in an empty channel");
      check(p.rec[ch][7] == 1 && p.rec[ch][4] == 8'h00 && p.rec[0][7] == 0 && p.rec[0][4] == 8'h00,
            "model: record header");
      model_selftest_zoom();
      model_selftest_local();
    endtask

    // local sums and levels of the model on cases worked from the rule

    function longint root_of(longint x);
      longint q = 0;
      while ((q + 1) * (q + 1) <= x) q++;
      return q;
    endfunction

    task model_selftest_local();
      dv_point p = new(0);
      dv_cfg_t c;
      longint block_local[16];
      longint expected;
      for (longint v = 0; v <= 64 * 65535; v += 4093)
      check(model.local_sum(v, 64) == v, $sformatf("model: local sum of %0d over 64 bins", v));
      for (int n = 0; n < 16; n++) check(model.local_sum(1000, n) < 0, $sformatf("model: local sum over %0d bins", n));
      // R(40) = 13107, so 1000 over 40 bins gives 1600
      check(model.local_sum(1000, 40) == 1600, "model: local sum of 1000 over 40 bins");
      for (int n = 16; n <= 64; n++)
      check(model.local_sum(longint'(n) * 65535, n) <= 64 * 65535, $sformatf("model: local sum over %0d full bins", n));

      p.zoom = 0;
      c.k = 80;
      foreach (block_local[k]) block_local[k] = -1;
      block_local[0] = 50;
      block_local[3] = 500;
      block_local[4] = 300;
      block_local[9] = 900;
      block_local[15] = 700;
      expected = 500 + ((80 * root_of(1024 * 500)) >> 4);
      check(model.local_threshold(p, c, 4 * 64 + 10, 100, block_local) == expected, "model: level from the block before");
      check(model.local_threshold(p, c, 2 * 64 + 63, 100, block_local) == expected, "model: level from the block after");
      expected = 900 + ((80 * root_of(1024 * 900)) >> 4);
      check(model.local_threshold(p, c, 9 * 64, 100, block_local) == expected, "model: level from the own block");
      expected = 100 + ((80 * root_of(1024 * 100)) >> 4);
      check(model.local_threshold(p, c, 6 * 64 + 5, 100, block_local) == expected, "model: level without a member");
      check(model.local_threshold(p, c, 0, 100, block_local) == expected, "model: member below B");
      check(model.local_threshold(p, c, 11 * 64, 100, block_local) == expected, "model: level from a block two away");
      expected = 700 + ((80 * root_of(1024 * 700)) >> 4);
      check(model.local_threshold(p, c, 14 * 64 + 1, 100, block_local) == expected, "model: level from the last block");
    endtask

    // second review cases

    function int rec_u16(dv_point p, int ch, int at);
      return {mem.read8(p.buf_addr + 64 * ch + at + 1), mem.read8(p.buf_addr + 64 * ch + at)};
    endfunction

    function int rec_i32(dv_point p, int ch, int at);
      return mem.read32(p.buf_addr + 64 * ch + at);
    endfunction

    // first bin of a channel whose N - S falls below the floor, 1024 when none does
    function int floor_start(dv_point p, int ch, int ns_floor);
      int run = 0;
      for (int b = 0; b < 1024; b++) begin
        if (p.cfg.shots - run < ns_floor) return b;
        run += p.h[ch][b];
      end
      return 1024;
    endfunction

    // the echo with the largest signal as written, -1 when the record has none
    function int strongest_bin(dv_point p, int ch);
      int n = mem.read8(p.buf_addr + 64 * ch + 7);
      int best = -1;
      int best_sig = -1;
      for (int i = 0; i < n && i < 4; i++) begin
        int sig = rec_u16(p, ch, 24 + 12 * i);
        if (sig > best_sig) begin
          best_sig = sig;
          best = rec_i32(p, ch, 20 + 12 * i) >> 9;
        end
      end
      return best;
    endfunction

    function int strongest_index(dv_point p, int ch);
      int n = mem.read8(p.buf_addr + 64 * ch + 7);
      int best = -1;
      int best_sig = -1;
      for (int i = 0; i < n && i < 4; i++)
      if (rec_u16(p, ch, 24 + 12 * i) > best_sig) begin
        best_sig = rec_u16(p, ch, 24 + 12 * i);
        best = i;
      end
      return best;
    endfunction

    task t_bright_sun();
      dv_point pt[2];
      int floor_flags[2] = '{0, 0};
      int tail_strongest[2] = '{0, 0};
      int zero_bg[2] = '{0, 0};
      int on_surface = 0;
      int floored = 0;
      max_cycles = 900000;
      reset();
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.add_surface(ch, 12.0 + 0.1 * ch, 0.5);
        // about 0.01 detections per bin and shot, so every shot has fired by about bin 400
        plant.ambient_per_ns[ch] = 0.004;
      end
      plant.first_photon = 1;
      bring_up(frame(32, 4, 1), gate_reg(0, 1023));
      write(REG_FRAME_CFG, frame(32, 4, 1) | (1 << 13));
      write(REG_PILEUP_CFG, 4);
      write(REG_DET_TAPS0, 32'h0402_0100);
      write(REG_DET_TAPS1, 32'h0000_0102);
      post_points(4);
      arm();
      sync_shot();
      plant_shots(2 * 32);
      // the same scene without the floor in the second point
      wait_point_mid(0, 32);
      write(REG_PILEUP_CFG, 0);
      wait_markers(1 + 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 2, $sformatf("%0d points delivered, expected 2", sb.points_checked));
      if (sb.points_checked != 2) return;
      pt[0] = model.points[0];
      pt[1] = model.points[1];
      check(pt[0].cfg.ns_floor == 4 && pt[1].cfg.ns_floor == 0, "bright_sun: NS_FLOOR not 4 then 0");

      // the records as written, against the floor that the scene reaches
      for (int i = 0; i < 2; i++)
      for (int ch = 0; ch < 64; ch++) begin
        int fs = floor_start(pt[i], ch, 4);
        int sb_bin = strongest_bin(pt[i], ch);
        int surf = int'(plant.measured_ns(ch, plant.surf_ns[ch][0]) / 2.0);
        bit [15:0] flags = rec_u16(pt[i], ch, 4);
        if (i == 0 && fs < 1024) floored++;
        if (flags[11]) floor_flags[i]++;
        if (i == 0) check(flags[11] == (fs < 1024), $sformatf(
              "bright_sun channel %0d: FLOOR_HIT %0d, N - S falls below 4 at bin %0d", ch, flags[11], fs));
        // the centroid of a maximum just below the floor may reach the first floor bin
        if (sb_bin >= 0 && sb_bin > fs) tail_strongest[i]++;
        if (rec_u16(pt[i], ch, 10) == 0) zero_bg[i]++;
        if (i == 0 && sb_bin >= surf - 3 && sb_bin <= surf + 3) on_surface++;
      end
      $display("bright_sun: channels reaching the floor %0d; FLOOR_HIT %0d / %0d; strongest echo in the tail %0d / %0d; BG = 0 in %0d / %0d; floor point strongest on the surface %0d",
               floored, floor_flags[0], floor_flags[1], tail_strongest[0], tail_strongest[1], zero_bg[0],
               zero_bg[1], on_surface);
      check(floored >= 48, $sformatf("bright_sun: only %0d channels reach N - S < 4", floored));
      check(tail_strongest[0] == 0, $sformatf("bright_sun: %0d channels with the floor have their strongest echo in the tail",
                                              tail_strongest[0]));
      // a block just above the floor may hold no detection at all, so a few channels can still have BG = 0
      check(zero_bg[0] <= 24, $sformatf("bright_sun: %0d channels with the floor have BG = 0", zero_bg[0]));
      check(on_surface >= 32, $sformatf("bright_sun: strongest echo on the surface in only %0d channels", on_surface));
      check(floor_flags[1] == 0, "bright_sun: FLOOR_HIT without a floor");
      check(tail_strongest[1] > 0 && zero_bg[1] >= 48, $sformatf(
            "bright_sun: without the floor no visible difference (tail echoes %0d, BG = 0 in %0d channels)",
            tail_strongest[1], zero_bg[1]));
    endtask

    task t_flush_during_table();
      lrp_table t;
      bit [31:0] a;
      bit [31:0] d;
      int loads0;
      int starts0;
      max_cycles = 600000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      // descriptors 0 to 2 are table loads, so the tail stands at 3
      bring_up(frame(16, 4), gate_reg(24, 1023), 16);
      load_table(fw.random_table());
      load_table(fw.make_table(plant, 0, 8));
      expect_reg(REG_DESC_TAIL, 3, '1, "after three table loads");

      // descriptor 3 a TABLE, 4 and 5 POINT, handed over at once
      axi.r_stall = 85;
      axi.r_lat_max = 40;
      t = fw.random_table();
      a = fw.alloc(TBL_IMAGE_BYTES);
      for (int i = 0; i < TABLE_WORDS; i++) mem.write32(a + 4 * i, t.w[i]);
      fw.put(a, TBL_IMAGE_BYTES, 2);
      for (int i = 0; i < 2; i++) begin
        bit [31:0] b = fw.alloc(POINT_REC_BYTES);
        for (int j = 0; j < POINT_REC_BYTES; j += 16) mem.write16(b + j, {4{32'hcccc_cccc}}, '1);
        fw.put(b, POINT_REC_BYTES, 1);
      end
      loads0 = table_loads;
      starts0 = table_starts;
      write(REG_DESC_HEAD, fw.head);
      check(fw.head == 6, "flush_during_table: head is not 6");

      // flush while the image is read
      while (table_starts == starts0 && vif.cycle < max_cycles) cycles(1);
      cycles(30);
      write(REG_CTRL, 2);
      check(table_loads == loads0, "flush_during_table: the load ended before the flush");
      cycles(4);
      expect_reg(REG_DMA_STATUS, 4, 4, "FLUSH_REFUSED during a table load");
      check(model.flush_refused, "model: the flush was not refused");

      // the load runs to its end and is written back, the tail moves on
      while (table_loads == loads0 && vif.cycle < max_cycles) cycles(10);
      axi.r_stall = 0;
      quiesce();
      expect_reg(REG_DESC_TAIL, 4, '1, "after the table load");
      expect_reg(REG_DMA_STATUS, 4, 4, "FLUSH_REFUSED until the next accepted flush");
      foreach (t.w[i])
      if (i % 97 == 0 || i == TABLE_WORDS - 1) begin
        write(REG_TBL_ADDR, i);
        apb.read(REG_TBL_DATA, d);
        check(d == t.w[i], $sformatf("TBL_DATA word %0d after the load: %08h, expected %08h", i, d, t.w[i]));
      end

      // idle now, so a flush is accepted
      write(REG_CTRL, 2);
      cycles(4);
      expect_reg(REG_DMA_STATUS, 0, 4, "FLUSH_REFUSED after an accepted flush");
      expect_reg(REG_DESC_TAIL, 6, '1, "after the accepted flush");
      check(model.tail == 6 && !model.flush_refused, "model: flush not accepted");

      // and the ring still works
      post_points(2);
      run_points(1, 16, 200);
      quiesce();
      check_counters();
      check(sb.points_checked == 1, $sformatf("%0d points delivered, expected 1", sb.points_checked));
      check(sb.writebacks == 5, $sformatf("%0d write-backs, expected 5", sb.writebacks));
    endtask

    // scene of point pt in factory_ref_lost; point 2 has no reference and every surface 2 m further
    function void ref_lost_scene(int pt);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        bit lit = 1;
        if (ch == 17) lit = (pt == 2);
        if (ch == 20) lit = (pt <= 2);
        if (ch == 21) lit = (pt >= 3);
        if (!lit) continue;
        plant.add_surface(ch, 15.0 + 0.05 * ch + ((pt == 2) ? 2.0 : 0.0), 8.0);
        plant.ambient_per_ns[ch] = 0.001;
      end
      plant.ref_enable[0] = (pt != 2);
      plant.ref_enable[1] = (pt != 2);
    endfunction

    task factory_results(string what);
      bit [31:0] d;
      bit [31:0] v;
      bit known;
      for (int i = 0; i < 3; i++) begin
        void'(model.apb_read(12'(REG_CAL_FAIL0 + 4 * i), v, known));
        expect_reg(12'(REG_CAL_FAIL0 + 4 * i), v, '1, what);
      end
      for (int ch = 0; ch < 66; ch++) begin
        int word = 16 * ch + model.fact_k;
        write(REG_TBL_ADDR, word);
        apb.read(REG_TBL_DATA, d);
        check(d == model.active.w[word], $sformatf("TBL_DATA word %0d (channel %0d) %s: %08h, expected %08h",
                                                   word, ch, what, d, model.active.w[word]));
      end
    endtask

    task t_factory_ref_lost();
      bit [31:0] d;
      max_cycles = 1600000;
      reset();
      ref_lost_scene(0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 6 * 32);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(8);
      arm();
      sync_shot();
      for (int p = 0; p < 6; p++) begin
        ref_lost_scene(p);
        plant_shots(32);
      end
      wait_markers(1 + 5 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 6, $sformatf("%0d points delivered, expected 6", sb.points_checked));
      check(model.int_must[IRQ_CAL_DONE], "the factory run never ended");
      check(model.points.size() == 6 && model.points[2].ref_lost && !model.points[1].ref_lost,
            "model: point 2 alone should be REF_LOST");
      check(model.fact_n == 5, $sformatf("model: %0d points with a reference, expected 5", model.fact_n));
      factory_results("after a run with a REF_LOST point");
      // with the lost point counted, channel 20 would pass and every mean would move
      apb.read(REG_CAL_FAIL0, d);
      check(d[17] && d[20] && !d[21] && !d[0], $sformatf(
            "CAL_FAIL0 %08h: expected channels 17 and 20 failed, 0 and 21 written", d));
    endtask

    task t_factory_ref_rows();
      bit [31:0] d;
      int row[2];
      int apart;
      int diffs[$];
      dv_point a;
      dv_point b;
      max_cycles = 1600000;
      reset();
      scene_surfaces(1, 1, 8.0, 12.0, 0.001);
      // channel 65 sees the laser 6 ns later than channel 64
      plant.ref_extra_ns[1] = 6.0;
      bring_up(frame(32, 4), gate_reg(24, 1023));
      // on breakpoint 6, so the nominal times are exactly the factory rows
      temp.code = 6 * 256;
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 64);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(7);
      arm();
      sync_shot();
      plant_shots(4 * 32);
      plant.ref_enable[1] = 0;
      plant_shots(32);
      wait_markers(1 + 4 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 5, $sformatf("%0d points delivered, expected 5", sb.points_checked));
      check(model.int_must[IRQ_CAL_DONE], "the factory run never ended");
      check(model.fact_k == 6, $sformatf("model: factory breakpoint %0d, expected 6", model.fact_k));
      factory_results("after the run");
      for (int i = 0; i < 2; i++) begin
        write(REG_TBL_ADDR, 16 * (64 + i) + 6);
        apb.read(REG_TBL_DATA, d);
        row[i] = $signed(d[15:0]);
      end
      // the two channels also differ by their own plant offsets, up to 1 ns
      apart = int'((plant.measured_ns(65, plant.ref_ns + plant.ref_extra_ns[1]) -
                    plant.measured_ns(64, plant.ref_ns + plant.ref_extra_ns[0])) / TDC_LSB_NS * 16.0);
      check(apart > 1536 - 320 && apart < 1536 + 320, $sformatf("plant reference channels %0d/16 LSB apart", apart));
      check(row[1] - row[0] > apart - 64 && row[1] - row[0] < apart + 64, $sformatf(
            "reference rows 64 and 65 are %0d and %0d, not %0d/16 LSB apart", row[0], row[1], apart));
      if (model.points.size() < 5) return;
      a = model.points[3];
      b = model.points[4];
      check(a.have_ref[0] && a.have_ref[1] && b.have_ref[0] && !b.have_ref[1],
            "model: point 3 should have both references and point 4 only channel 64");
      check(a.tbl.offset(64, 6) == row[0] && a.tbl.offset(65, 6) == row[1],
            "model: point 3 does not use the factory rows");
      // range of the strongest echo of each channel, the median change over the channels
      for (int ch = 0; ch < 64; ch++) begin
        int ia = strongest_index(a, ch);
        int ib = strongest_index(b, ch);
        if (ia < 0 || ib < 0) continue;
        diffs.push_back(rec_i32(b, ch, 16 + 12 * ib) - rec_i32(a, ch, 16 + 12 * ia));
      end
      check(diffs.size() >= 48, $sformatf("only %0d channels with an echo in points 3 and 4", diffs.size()));
      foreach (model.points[i])
      $display("factory_ref_rows: point %0d reference times %0d %0d (have %0d%0d) t_ref %0d",
               i, model.points[i].ref_time[0], model.points[i].ref_time[1], model.points[i].have_ref[0],
               model.points[i].have_ref[1], model.points[i].t_ref);
      if (diffs.size() > 0) begin
        int med;
        diffs.sort();
        med = diffs[diffs.size() / 2];
        $display("factory_ref_rows: rows %0d %0d (plant %0d apart), %s %0d/16 LSB over %0d channels",
                 row[0], row[1], apart, "median range change with channel 65 lost", med, diffs.size());
        // with the mean time in both rows the loss would move every range by half the difference, about 768
        check(med < 128 && med > -128, $sformatf("ranges moved by %0d/16 LSB when channel 65 was lost", med));
        check(a.t_ref - b.t_ref < 128 && b.t_ref - a.t_ref < 128, $sformatf(
              "model: t_ref moved from %0d to %0d when channel 65 was lost", a.t_ref, b.t_ref));
      end
    endtask

    // factory results, a point start and a pending table swap close together
    task t_factory_atomic();
      lrp_table tb;
      dv_point p2;
      bit [31:0] a;
      int period = 1040 + rng.range(80, 0);
      int written = 0;
      longint lead;
      bit match_active = 1;
      bit match_swapped = 1;
      bit [31:0] d;
      int words[$];
      max_cycles = 700000;
      reset();
      scene_surfaces(1, 1, 8.0, 12.0, 0.001);
      bring_up(frame(8, 4), gate_reg(24, 1023));
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 8);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));

      // The second table is taken before the run is requested, because a TABLE descriptor taken during a run is
      // refused. Its last beat is held until point 1, and the run waits for a start with no load in progress, so
      // point 2 both swaps the table in and begins the run.
      tb = fw.make_table(plant, 0, 8, 3);
      for (int i = 0; i < 1056; i++) tb.w[i][15:0] = tb.w[i][15:0] + 16'd40;
      a = fw.next_buf;
      axi.hold_lo.push_back(a + TBL_IMAGE_BYTES - 16);
      axi.hold_hi.push_back(a + TBL_IMAGE_BYTES - 1);
      axi.hold_hit = 0;
      fw.post_table(tb);
      while (!axi.hold_hit && vif.cycle < max_cycles) cycles(10);
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(3);
      stream.shot_period = period;
      arm();
      sync_shot();
      plant_shots(3 * 8);
      wait_point_mid(1, 8);
      axi.hold_lo.delete();
      axi.hold_hi.delete();
      wait_markers(1 + 2 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      check(sb.points_checked == 3, $sformatf("%0d points delivered, expected 3", sb.points_checked));
      check(model.int_must[IRQ_CAL_DONE], "the factory run never ended");
      if (model.points.size() < 3 || model.fact_done_cycle < 0) return;
      p2 = model.points[2];
      check(p2.tbl.w[16 * 3] == tb.w[16 * 3] && model.points[1].tbl.w[16 * 3] != tb.w[16 * 3],
            "model: the second table should reach point 2 and not point 1");
      check(!model.points[0].factory && !model.points[1].factory && p2.factory,
            "model: the run should wait for the load and begin at point 2");
      foreach (model.fact_fail[ch]) if (!model.fact_fail[ch]) written++;
      check(written > 60, $sformatf("model: only %0d channels written by the factory run", written));
      lead = model.fact_done_cycle - p2.start_cycle;
      $display("factory_atomic: shot period %0d, point 2 started %0d cycles before the results were seen, group of %0d channels",
               period, lead, written);

      // the active copy afterwards, against the table with the results and the plain second table
      for (int ch = 0; ch < 66; ch++) words.push_back(16 * ch + model.fact_k);
      for (int ch = 0; ch < 66; ch += 7) words.push_back(16 * ch + (model.fact_k + 1) % 16);
      words.push_back(1056);
      words.push_back(1071);
      foreach (words[i]) begin
        write(REG_TBL_ADDR, words[i]);
        apb.read(REG_TBL_DATA, d);
        if (d != model.active.w[words[i]]) match_active = 0;
        if (d != p2.tbl.w[words[i]]) match_swapped = 0;
      end
      // a start well before the group lets the group write the new active copy; a start after the group swaps
      // the results away; in between either is allowed, a mix never
      if (lead > 3 * written + 200) check(match_active, "factory_atomic: active table lacks factory offsets");
      else if (lead < 0) check(match_swapped, "factory_atomic: active table is not the second table");
      else check(match_active || match_swapped, "factory_atomic: active table is a mix");
      $display("factory_atomic: active table %s", match_active ? "holds the results" :
               match_swapped ? "is the second table without the results" : "is mixed");
    endtask

    `include "lrp_test_cal_accuracy.svh"
    `include "lrp_test_cal_temp_sweep.svh"
    `include "lrp_test_accuracy.svh"
    `include "lrp_test_coates_bins.svh"
    `include "lrp_test_ctx_pool_full.svh"
    `include "lrp_test_health.svh"
    `include "lrp_test_ecc.svh"
    `include "lrp_test_table_hazards.svh"
    `include "lrp_test_same_cycle.svh"
    `include "lrp_test_reset_ports.svh"
    `include "lrp_test_unreached.svh"
    `include "lrp_test_win_store.svh"
    `include "lrp_test_zoom.svh"
    `include "lrp_test_model_zoom.svh"
    `include "lrp_test_flush_halt.svh"
    `include "lrp_test_coinc.svh"
    `include "lrp_test_code.svh"
    `include "lrp_test_code_targets.svh"
    `include "lrp_test_xyz_accuracy.svh"
    `include "lrp_test_xyz.svh"
    `include "lrp_test_xyz_swap.svh"
    `include "lrp_test_xyz_factory.svh"
    `include "lrp_test_ecc_cal.svh"
    `include "lrp_test_ring_move.svh"

    // dispatch

    task run_test(string full_name);
      string name = full_name;
      // a variant from a random start state runs the body of its base test
      if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_rinit")
        name = name.substr(0, name.len() - 7);
      $display("test %s", full_name);
      case (name)
        "coinc_factory": t_coinc_factory();
        "code_local_mask": t_code_local_mask();
        "code_throughput": t_code_throughput();
        "code_latency": t_code_latency();
        "code_accuracy": t_code_accuracy(full_name);
        "code_first_photon": t_code_first_photon(full_name);
        "code_zoom": t_code_zoom(full_name);
        "code_cal": t_code_cal();
        "reg_access": t_reg_access();
        "ecc_single": t_ecc_single();
        "ecc_double": t_ecc_double();
        "ecc_inject": t_ecc_inject();
        "ecc_table_scrub": t_ecc_table_scrub(2);
        "ecc_table_scrub_6": t_ecc_table_scrub(6);
        "ecc_disarmed_scrub": t_ecc_disarmed_scrub();
        "first_call": t_first_call();
        "throughput": t_throughput();
        "bank_storm": t_bank_storm();
        "bank_storm_one_bank": t_bank_storm_one_bank();
        "latency": t_latency();
        "reset_midtraffic": t_reset_midtraffic();
        "empty_ring": t_empty_ring();
        "axi_stall": t_axi_stall();
        "axi_error": t_axi_error();
        "bad_desc": t_bad_desc();
        "event_errors": t_event_errors();
        "disarm_midtraffic": t_disarm_midtraffic();
        "flush_table": t_flush_table();
        "edges": t_edges();
        "close_echoes": t_close_echoes();
        "temp_corners": t_temp_corners();
        "table_midpoint": t_table_midpoint();
        "cfg_every_point": t_cfg_every_point();
        "ref_one_lost": t_ref_one_lost();
        "ref_lost": t_ref_lost();
        "shoulders": t_shoulders();
        "model_selftest": t_model_selftest();
        "coates": t_coates();
        "track_drift": t_track_drift();
        "factory": t_factory();
        "dump_late_desc": t_dump_late_desc();
        "ring_move_fetch": t_ring_move_fetch();
        "bright_sun": t_bright_sun();
        "flush_during_table": t_flush_during_table();
        "factory_ref_lost": t_factory_ref_lost();
        "factory_ref_rows": t_factory_ref_rows();
        "factory_atomic": t_factory_atomic();
        "cal_accuracy": t_cal_accuracy();
        "cal_temp_sweep": t_cal_temp_sweep();
        "accuracy": t_accuracy(full_name, 0);
        "accuracy_multi": t_accuracy(full_name, 1);
        "coates_bins": t_coates_bins(full_name);
        "ctx_pool_full": t_ctx_pool_full();
        "health": t_health();
        "table_snapshot_race": t_table_snapshot_race();
        "table_during_factory": t_table_during_factory();
        "temp_status_reset": t_temp_status_reset();
        "flush_outcome": t_flush_outcome();
        "cal_err_start": t_cal_err_start();
        "factory_read_gap": t_factory_read_gap();
        "reset_ports": t_reset_ports();
        "reset_bready": t_reset_bready();
        "reset_pulse_power_up": t_reset_pulse_power_up();
        "stuck_all_channels": t_stuck_all_channels();
        "factory_withdraw": t_factory_withdraw();
        "win_store_stress": t_win_store_stress();
        "zoom_long_range": t_zoom_long_range(full_name);
        "zoom_close_surfaces": t_zoom_close_surfaces();
        "zoom_enable_rule": t_zoom_enable_rule();
        "zoom_first_photon": t_zoom_first_photon(full_name);
        "zoom_range_ends": t_zoom_range_ends();
        "zoom_short": t_zoom_short();
        "zoom_reset": t_zoom_reset();
        "zoom_throughput": t_zoom_throughput();
        "zoom_latency": t_zoom_latency();
        "zoom_cal": t_zoom_cal();
        "flush_after_halt": t_flush_after_halt();
        "coinc_wall": t_coinc_wall();
        "coinc_noise": t_coinc_noise();
        "coinc_echo_cut": t_coinc_echo_cut();
        "coinc_edges": t_coinc_edges();
        "coinc_strong": t_coinc_strong();
        "coinc_cfg_change": t_coinc_cfg_change();
        "coinc_backpressure": t_coinc_backpressure();
        "coinc_burst": t_coinc_burst();
        "coinc_accuracy": t_coinc_accuracy(full_name);
        "coinc_latency": t_coinc_latency();
        "coinc_reset": t_coinc_reset();
        "coinc_zoom": t_coinc_zoom();
        "code_port": t_code_port();
        "code_reset": t_code_reset();
        "code_interferer_dark_32": t_code_interferer_part(name, 0, 0, 32);
        "code_interferer_dark_256": t_code_interferer_part(name, 0, 0, 256);
        "code_interferer_sun_32": t_code_interferer_part(name, 0, 1, 32);
        "code_interferer_sun_256": t_code_interferer_part(name, 0, 1, 256);
        "code_interferer_coded_dark_32": t_code_interferer_part(name, 1, 0, 32);
        "code_interferer_coded_dark_256": t_code_interferer_part(name, 1, 0, 256);
        "code_interferer_coded_sun_32": t_code_interferer_part(name, 1, 1, 32);
        "code_interferer_coded_sun_256": t_code_interferer_part(name, 1, 1, 256);
        "xyz_accuracy": t_xyz_accuracy(full_name);
        "xyz_zoom": t_xyz_zoom();
        "xyz_coinc": t_xyz_coinc();
        "xyz_dump": t_xyz_dump();
        "xyz_mixed": t_xyz_mixed();
        "xyz_throughput": t_xyz_throughput();
        "xyz_latency": t_xyz_latency();
        "xyz_swap": t_xyz_swap();
        "xyz_reset": t_xyz_reset();
        "xyz_factory_code": t_xyz_factory_code();
        "ecc_ref": t_ecc_ref();
        "ecc_coinc": t_ecc_coinc();
        "ecc_factory": t_ecc_factory();
        "ecc_reset": t_ecc_reset();
        "ecc_throughput": t_ecc_throughput();
        "ecc_latency": t_ecc_latency();
        default: fail($sformatf("unknown test %s", name));
      endcase
      finish();
    endtask
