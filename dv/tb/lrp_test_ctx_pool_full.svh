    // context pool full

    // Points are handled in rounds of four roles. The first point of a round is claimed and the B response of
    // its descriptor write-back is held back. The second is dropped, so its sweep needs no bus and ends while
    // the write-back is still held. At that sweep end the third point leaves its last shot and the fourth
    // starts, which takes the last free context while the dropped point still drains.
    localparam int POOL_POINTS = 17;
    localparam int POOL_SHOTS = 8;
    localparam int POOL_DRAIN_GAP = 64;
    localparam int POOL_HOLD_MAX = 40000;
    localparam int POOL_ROLE_HELD = 0;
    localparam int POOL_ROLE_DROPPED = 1;

    // per-cycle port log, index 0 is cycle pool_base
    longint pool_base;
    bit pool_rdy[$];
    bit pool_irq[$];
    bit pool_in_last[$];
    longint pool_t0[$];
    longint pool_close[$];
    longint pool_w1c[$];
    bit pool_stop;
    int pool_markers;

    // write-back hold
    bit [31:0] pool_hold_addr;
    bit pool_hold_on;
    longint pool_hold_seen;
    longint pool_release_at;
    lrp_rng pool_poll_rng;
    lrp_rng pool_irq_rng;
    int pool_hold_full;
    int pool_holds;
    int pool_hold_timeouts;

    // status samples
    int pool_reads;
    int pool_full_reads;
    int pool_full_last;
    int pool_ctx_only;
    int pool_max_in_use;
    int pool_full_points[int];

    bit pool_dump[POOL_POINTS];

    function int pool_role(int k);
      return k % 4;
    endfunction

    function void pool_shot(bit events, int gap);
      bit [31:0] w[$];
      if (events) plant.gen_shot(tag, w);
      new_shot(w, gap);
    endfunction

    // Shots 1 to SHOTS-1 of point k. The last of them is empty and follows a gap, so the bank FIFOs are empty
    // when the last shot begins. The fourth point of a round must reach its last shot while the dropped point
    // drains, about 70 cycles, so it sends a few events in its first shot and none after. Its last shot is
    // always held back for the sweep of the point before, so no gap is needed there.
    function void pool_first_shots(int k);
      if (pool_role(k) == 3) begin
        bit [31:0] w[$];
        plant.gen_shot(tag, w);
        w.shuffle();
        while (w.size() > 16) void'(w.pop_back());
        new_shot(w, 0);
        for (int s = 1; s < POOL_SHOTS - 1; s++) pool_shot(0, 0);
        return;
      end
      for (int s = 0; s < POOL_SHOTS - 2; s++) pool_shot(1, 0);
      pool_shot(0, POOL_DRAIN_GAP);
    endfunction

    task pool_config(int k);
      bit mode = 1'(rng.range(1, 0));
      bit pileup = mode ? 1'(rng.range(1, 0)) : 1'b0;
      bit [31:0] v;
      int lo;
      write(REG_FRAME_CFG, frame(POOL_SHOTS, rng.range(4, 1), mode, pool_dump[k]) | (32'(pileup) << 13));
      lo = rng.range(40, 0);
      write(REG_FRAME_GATE, gate_reg(lo, rng.range(1023, 900)));
      write(REG_DET_TAPS0, (rng.u32() & 32'h0f0f_0f0f) | 32'h0100_0000);
      write(REG_DET_TAPS1, rng.u32() & 32'h0f0f_0f0f);
      v = rng.range(255, 0);
      v |= rng.range(15, 1) << 8;
      write(REG_DET_CFG, v | (rng.range(3, 1) << 12));
      write(REG_REF_CFG, rng.range(8, 1));
      write(REG_PILEUP_CFG, rng.range(8, 1));
      write(REG_CAL_CTRL, (rng.range(7, 0) << 8) | (4 << 4));
      v = rng.range(2000, 0);
      write(REG_TEMP_CFG, v | (rng.range(8, 5) << 16));
    endtask

    // table for the next point, loaded into the shadow before the current point may close
    task pool_table();
      int loads0 = table_loads;
      bit [31:0] st;
      longint t0 = vif.cycle;
      fw.post_table(fw.random_table());
      while (table_loads == loads0 && vif.cycle - t0 < 200000) cycles(8);
      do begin
        read(REG_STATUS, st);
      end while (!st[4] && vif.cycle - t0 < 200000);
      check(st[4], "table load for the next point never finished");
    endtask

    // ports, once per cycle
    task pool_monitor();
      bit in_last = 0;
      pool_markers = 0;
      @(posedge vif.clk);
      pool_base = vif.cycle;
      forever begin
        if (vif.mrk_valid && vif.mrk_ready) begin
          pool_markers++;
          if (pool_markers >= 2) begin
            int s = (pool_markers - 2) % POOL_SHOTS;
            if (s == POOL_SHOTS - 2) begin
              pool_t0.push_back(vif.cycle);
              in_last = 1;
            end
            if (s == POOL_SHOTS - 1) begin
              pool_close.push_back(vif.cycle);
              in_last = 0;
            end
          end
        end
        pool_rdy.push_back(vif.tdc_ready[0]);
        pool_irq.push_back(vif.irq);
        pool_in_last.push_back(in_last);
        if (pool_stop) break;
        @(posedge vif.clk);
      end
    endtask

    // holds the B response of the write-back at pool_hold_addr; runs after the slave has sampled the cycle
    task pool_hold_hook();
      forever begin
        @(vif.cycle);
        if (pool_stop) break;
        if (!pool_hold_on) continue;
        foreach (axi.bq[i])
        if (axi.bq[i].addr == pool_hold_addr) begin
          if (pool_hold_seen < 0) pool_hold_seen = vif.cycle;
          axi.bq[i].due = vif.cycle + 2;
        end
        if (pool_hold_seen >= 0 && vif.cycle - pool_hold_seen > POOL_HOLD_MAX) begin
          pool_hold_timeouts++;
          pool_hold_on = 0;
        end
        if (pool_release_at > 0 && vif.cycle >= pool_release_at) pool_hold_on = 0;
      end
    endtask

    // STATUS read with setup cycle c
    function void pool_status(longint c, bit [31:0] st);
      int i = int'(c - pool_base);
      int in_use = st[11:8];
      int point;
      pool_reads++;
      check(in_use <= CONTEXTS, $sformatf("STATUS shows %0d contexts in use at cycle %0d", in_use, c));
      if (in_use > pool_max_in_use) pool_max_in_use = in_use;
      if (in_use != CONTEXTS || i < 0 || i + 1 >= pool_rdy.size()) return;
      if ($test$plusargs("dbg_pool"))
        $display("pool full at cycle %0d: markers %0d, last shot %0d, buffers free %02b, hold %0d",
                 c, pool_markers, pool_in_last[i], st[13:12], pool_hold_on);
      pool_full_reads++;
      if (!pool_in_last[i]) return;
      point = pool_t0.size() - 1;
      while (point > 0 && pool_t0[point] > c) point--;
      pool_full_last++;
      if (pool_full_points.exists(point)) pool_full_points[point]++;
      else pool_full_points[point] = 1;
      check(!pool_rdy[i+1], $sformatf(
            "point %0d: no context free at cycle %0d in its last shot, but ready high in the next cycle", point, c));
      // the buffer of the next point was free, so the context alone held the start back
      if (st[12 + (point + 1) % 2]) pool_ctx_only++;
      if (pool_hold_on && pool_release_at == 0) begin
        pool_hold_full++;
        pool_release_at = vif.cycle + pool_poll_rng.range(3000, 300);
      end
    endfunction

    task pool_poller();
      apb_done_t d;
      while (!pool_stop) begin
        apb.transfer(0, REG_STATUS, 0, d);
        @(posedge vif.clk);
        pool_status(d.cycle - 1, d.rdata);
        cycles(pool_poll_rng.range(3, 0));
      end
    endtask

    // clears IRQ_OVERRUN a while after it rises
    task pool_irq_clear();
      apb_done_t d;
      while (!pool_stop) begin
        @(posedge vif.clk);
        if (!vif.irq) continue;
        cycles(pool_irq_rng.range(400, 0));
        apb.transfer(1, REG_INT_STATUS, 32'h100, d);
        pool_w1c.push_back(d.cycle);
        cycles(4);
      end
    endtask

    function int pool_index(longint c);
      return int'(c - pool_base);
    endfunction

    // CNT_OVERRUN and IRQ_OVERRUN from the port log. The bank FIFOs are empty when a last shot begins, so
    // ready is low in that shot only because ingress was start-blocked in the cycle before: the cycles
    // t0+1 to t1 count, with t0 the cycle of the marker before the last shot and t1+1 the first cycle with
    // ready high.
    task pool_check_overrun(longint disarm_cycle);
      longint expected = 0;
      int blocked = 0;
      int longest = 0;
      bit ev[longint];
      bit w1c[longint];
      bit int8 = 0;
      bit irq8 = 0;
      int bad = 0;
      bit [31:0] d;
      foreach (pool_t0[j]) begin
        int i0 = pool_index(pool_t0[j]);
        int ir = i0 + 1;
        if (pool_t0[j] > disarm_cycle) continue;
        while (ir < pool_rdy.size() && !pool_rdy[ir]) ir++;
        check(ir < pool_rdy.size(), $sformatf("point %0d: ready never rose in its last shot", j));
        if (ir - i0 - 1 > 0) begin
          expected += ir - i0 - 1;
          blocked++;
          if (ir - i0 - 1 > longest) longest = ir - i0 - 1;
          ev[pool_t0[j] + 1] = 1;
        end
      end
      foreach (pool_w1c[j]) w1c[pool_w1c[j]] = 1;
      $display("ctx_pool_full: %0d of %0d last shots blocked, longest %0d overrun cycles, %0d expected in all",
               blocked, pool_t0.size(), longest, expected);
      read(REG_CNT_OVERRUN, d);
      check(d == expected, $sformatf("CNT_OVERRUN %0d, expected %0d", d, expected));
      read(REG_HEALTH_STATUS, d);
      check(d[4] == (expected > 0), $sformatf("HEALTH_STATUS.OVERRUN %0d with %0d overrun cycles", d[4], expected));
      // INT_STATUS is set at the end of the first overrun cycle, and o_irq follows it one cycle later
      for (int i = 0; i < pool_rdy.size(); i++) begin
        longint c = pool_base + i;
        bit next = ev.exists(c) ? 1'b1 : (w1c.exists(c) ? 1'b0 : int8);
        if (pool_irq[i] != irq8) begin
          bad++;
          if (bad <= 3)
            fail($sformatf("o_irq %0d at cycle %0d, expected %0d (IRQ_OVERRUN is the only enabled interrupt)",
                           pool_irq[i], c, irq8));
        end
        irq8 = int8;
        int8 = next;
      end
      check(bad == 0, $sformatf("o_irq differs from the expected IRQ_OVERRUN in %0d cycles", bad));
      check(blocked > 0, "no last shot was held back");
    endtask

    task t_ctx_pool_full();
      int claimed = 0;
      int dumps = 0;
      bit empty_drop[POOL_POINTS];
      longint disarm_cycle = 64'h7fff_ffff_ffff_ffff;
      apb_done_t d;
      max_cycles = 3000000;
      reset();
      scene_surfaces(1, 3, 3.0, 12.0);
      bring_up(frame(POOL_SHOTS, 4), gate_reg(24, 1023), 64);
      axi.aw_stall = 20;
      axi.w_stall = 20;
      axi.b_stall = 20;
      axi.ar_stall = 20;
      axi.r_stall = 20;
      axi.b_lat_max = 60;
      axi.r_lat_max = 30;
      stream.shot_period = 0;
      foreach (pool_dump[k]) begin
        pool_dump[k] = (pool_role(k) == POOL_ROLE_DROPPED) ? 1'(rng.range(1, 0)) : (rng.range(2, 0) == 0);
        empty_drop[k] = (pool_role(k) == POOL_ROLE_DROPPED) && (rng.range(1, 0) == 0);
      end
      temp.code = rng.range(4095, 0);
      pool_config(0);
      pool_stop = 0;
      pool_hold_on = 0;
      pool_hold_seen = -1;
      pool_release_at = 0;
      write(REG_INT_ENABLE, 32'h100);
      pool_poll_rng = process_rng("poller");
      pool_irq_rng = process_rng("irq_clear");
      fork
        pool_monitor();
        pool_hold_hook();
        pool_poller();
        pool_irq_clear();
      join_none
      arm();
      sync_shot();
      pool_first_shots(0);
      for (int k = 0; k < POOL_POINTS; k++) begin
        // point k has started
        wait_markers(1 + POOL_SHOTS * k);
        cycles(4);
        if (k == POOL_POINTS - 1) begin
          apb.transfer(1, REG_CTRL, 0, d);
          disarm_cycle = d.cycle;
          fw.post_point(pool_dump[k]);
          claimed++;
          dumps += pool_dump[k];
          pool_first_shots(k);
          pool_shot(1, 0);
          break;
        end
        temp.code = rng.range(4095, 0);
        pool_config(k + 1);
        pool_table();
        case (pool_role(k))
          POOL_ROLE_DROPPED: begin
            if (!empty_drop[k]) begin
              bit [31:0] a = fw.alloc(POINT_REC_BYTES + DUMP_BYTES);
              case (rng.range(2, 0))
                0: fw.post(a, pool_dump[k] ? POINT_REC_BYTES : POINT_REC_BYTES - 64, 32'h1);
                1: fw.post(a + 32, POINT_REC_BYTES + DUMP_BYTES, 32'h1);
                default: fw.post(a, POINT_REC_BYTES + DUMP_BYTES, 32'h7);
              endcase
            end
          end
          default: begin
            // a point after an empty-ring drop takes a descriptor only once the drop was made
            if (k > 0 && empty_drop[k-1]) begin
              bit [31:0] dc;
              longint t0 = vif.cycle;
              do begin
                read(REG_DROP_COUNT, dc);
                if (dc != model.drop_count) cycles(32);
              end while (dc != model.drop_count && vif.cycle - t0 < 200000);
              check(dc == model.drop_count, $sformatf("DROP_COUNT %0d, expected %0d", dc, model.drop_count));
            end
            if (pool_role(k) == POOL_ROLE_HELD) begin
              pool_hold_addr = fw.ring_base + 16 * fw.head;
              pool_hold_seen = -1;
              pool_release_at = 0;
              pool_hold_on = 1;
              pool_holds++;
            end
            fw.post_point(pool_dump[k]);
            claimed++;
            dumps += pool_dump[k];
          end
        endcase
        pool_shot(1, 0);
        if (k + 1 < POOL_POINTS - 1) pool_first_shots(k + 1);
      end
      wait_stream_idle();
      pool_hold_on = 0;
      quiesce(400000);
      pool_stop = 1;
      cycles(8);
      check_counters(0);
      pool_check_overrun(disarm_cycle);
      check(stream.sent_events == model.cnt[model.CNT_ACCEPTED] + model.cnt[model.CNT_TAG_ERR] +
            model.cnt[model.CNT_CHAN_ERR] + model.cnt[model.CNT_TDC_ERR] + model.cnt[model.CNT_GATED] +
            model.cnt[model.CNT_DISARMED], $sformatf("%0d events sent, not all counted", stream.sent_events));
      check(model.cnt[model.CNT_POINTS] == POOL_POINTS, $sformatf("%0d points closed, expected %0d",
                                                                  model.cnt[model.CNT_POINTS], POOL_POINTS));
      check(sb.points_checked == claimed, $sformatf("%0d points delivered, expected %0d", sb.points_checked,
                                                    claimed));
      check(sb.dumps_checked == dumps, $sformatf("%0d dumps checked, expected %0d", sb.dumps_checked, dumps));
      $display("ctx_pool_full: %0d status reads, at most %0d contexts in use, %0d reads with four, %0d of them in a last shot",
               pool_reads, pool_max_in_use, pool_full_reads, pool_full_last);
      $display("ctx_pool_full: %0d points met a full pool in their last shot, %0d reads with the next buffer free",
               pool_full_points.num(), pool_ctx_only);
      $display("ctx_pool_full: %0d write-backs held, %0d released after a full pool, %0d after %0d cycles",
               pool_holds, pool_hold_full, pool_hold_timeouts, POOL_HOLD_MAX);
      check(pool_full_last > 0, "the context pool was never full during a last shot");
    endtask
