    // ring flush after a halt

    // buffers handed back by a flush, and the cycle of the accepted request
    bit [31:0] handed_lo[$];
    bit [31:0] handed_hi[$];
    longint handed_at[$];
    // every burst that landed in memory
    bit [31:0] landed_addr[$];
    longint landed_cycle[$];
    // cycle of the latest error response on B
    longint b_error_cycle = -1;
    // aborted buffer watched for addresses chosen after the halt
    bit [31:0] aborted_lo = 1;
    bit [31:0] aborted_hi = 0;
    // outcomes of the flush requests of one scenario
    int unsigned refused_in_flight;
    int unsigned refused_open;
    int unsigned accepted_known;

    // A burst lands in memory once its address and its last beat are both in. After a halt no address into the
    // aborted buffer may be shown for the first time later than the cycle after the error response.
    task watch_landing();
      bit [31:0] aw_queue[$];
      int lasts = 0;
      bit aw_waiting = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aw_queue.delete();
          lasts = 0;
          aw_waiting = 0;
          continue;
        end
        if (vif.awvalid && !aw_waiting && b_error_cycle >= 0 && vif.cycle > b_error_cycle + 1 &&
            vif.awaddr >= aborted_lo && vif.awaddr <= aborted_hi)
          fail($sformatf("burst at 0x%08h of the aborted point shown in cycle %0d, the error response was in %0d",
                         vif.awaddr, vif.cycle, b_error_cycle));
        aw_waiting = vif.awvalid && !vif.awready;
        if (vif.awvalid && vif.awready) aw_queue.push_back(vif.awaddr);
        if (vif.wvalid && vif.wready && vif.wlast) lasts++;
        if (vif.bvalid && vif.bready && vif.bresp[1]) b_error_cycle = vif.cycle;
        while (lasts > 0 && aw_queue.size() > 0) begin
          landed_addr.push_back(aw_queue.pop_front());
          landed_cycle.push_back(vif.cycle);
          lasts--;
        end
      end
    endtask

    // nothing lands in a buffer or descriptor from the request cycle of the flush that handed it back
    function void check_landings();
      foreach (handed_lo[i]) begin
        int n = 0;
        foreach (landed_addr[j])
        if (landed_addr[j] >= handed_lo[i] && landed_addr[j] <= handed_hi[i] && landed_cycle[j] >= handed_at[i]) begin
          n++;
          if (n <= 3)
            fail($sformatf("burst at 0x%08h lands in cycle %0d, after the flush accepted in cycle %0d",
                           landed_addr[j], landed_cycle[j], handed_at[i]));
        end
        check(n == 0, $sformatf("%0d bursts land in 0x%08h to 0x%08h after it was handed back", n, handed_lo[i],
                                handed_hi[i]));
      end
    endfunction

    task wait_aw(bit [31:0] a, longint limit);
      do @(posedge vif.clk);
      while (!(vif.awvalid && vif.awready && vif.awaddr == a) && vif.cycle < limit);
      check(vif.cycle < limit, $sformatf("no burst at 0x%08h before cycle %0d", a, limit));
    endtask

    // the next address taken at or above lo
    task next_aw(bit [31:0] lo, longint limit, output bit [31:0] a);
      do @(posedge vif.clk);
      while (!(vif.awvalid && vif.awready && vif.awaddr >= lo) && vif.cycle < limit);
      a = vif.awaddr;
      check(vif.cycle < limit, $sformatf("no burst at or above 0x%08h before cycle %0d", lo, limit));
    endtask

    // DUMP point: the error hits the first dump burst after the last record, and the burst behind it is already
    // issued when the error response is given
    task error_late_dump(bit [31:0] w0, output bit [31:0] bad);
      bit [31:0] next;
      longint limit = max_cycles - 1000;
      // slow W from the last slot on, so its records go out ahead of its last blocks
      wait_aw(w0 + 4096 * 57, limit);
      axi.w_stall = 90;
      wait_aw(w0 + 64 * 63, limit);
      next_aw(w0 + 4096, limit, bad);
      axi.err_lo.push_back(bad);
      axi.err_hi.push_back(bad + 255);
      axi.b_hold_addr = bad;
      axi.b_at = 64'h7fff_ffff_ffff_ffff;
      axi.b_hold = 1;
      next_aw(w0 + 4096, limit, next);
      $display("flush_after_halt: dump burst 0x%08h fails, 0x%08h is issued behind it", bad, next);
      axi.w_stall = 95;
      axi.b_lat_max = 1;
      axi.b_at = vif.cycle;
    endtask

    // MULTI_EVENT point: B responses are held from the failing record on, and only the error response is
    // given once three more records are issued
    task error_held_records(bit [31:0] w0, int k);
      wait_aw(w0 + 64 * (k + 3), max_cycles - 1000);
      axi.b_hold_addr = w0 + 64 * (k + 1);
    endtask

    task wait_halted_idle(string what);
      bit [31:0] d;
      bit [31:0] s;
      longint t0 = vif.cycle;
      do begin
        cycles(4);
        apb.read(REG_DMA_STATUS, d);
        apb.read(REG_STATUS, s);
      end while (!(d[0] && s[11:8] == 0 && !s[0]) && vif.cycle - t0 < 200000);
      check(d[0] && s[11:8] == 0 && !s[0], $sformatf(
            "%s: DMA_STATUS %08h STATUS %08h, expected halted, idle ingress and no context", what, d, s));
      model.contexts_free();
    endtask

    // One RING_FLUSH request with access cycle a, DMA_BUSY read in its request cycle a + 1, the outcome in
    // a + 3 and DESC_TAIL in a + 5. With ingress idle, the ring halted and no context in use, the request is
    // refused exactly when DMA_BUSY is 1.
    task flush_probe(string what, output bit accepted, output longint request);
      apb_done_t w;
      apb_done_t busy;
      apb_done_t status;
      apb_done_t tail;
      longint a = vif.cycle + 4;
      int tail0 = model.tail;
      int wid = apb_at(1, REG_CTRL, 2, a - 1);
      int bid = apb_at(0, REG_DMA_STATUS, 0, a + 1);
      int sid = apb_at(0, REG_DMA_STATUS, 0, a + 3);
      int tid = apb_at(0, REG_DESC_TAIL, 0, a + 5);
      int verdict;
      request = a + 1;
      apb_wait(wid, w);
      apb_wait(bid, busy);
      apb_wait(sid, status);
      apb_wait(tid, tail);
      check(w.cycle == a && busy.cycle == a + 2 && status.cycle == a + 4 && tail.cycle == a + 6,
            $sformatf("%s: apb timing of the flush request differs from the plan", what));
      check(model.flush_cycle == a + 1, $sformatf("%s: model decided the flush in cycle %0d, expected %0d", what,
                                                  model.flush_cycle, a + 1));
      verdict = model.flush_verdict;
      if (verdict < 0) model.flush_resolve(busy.rdata[1]);
      else
        check(verdict == busy.rdata[1], $sformatf("%s: DMA_BUSY %0d in the request cycle, the model %s the flush", what,
                                                  busy.rdata[1], verdict ? "refuses" : "accepts"));
      accepted = !status.rdata[2];
      check(status.rdata[2] == busy.rdata[1], $sformatf(
            "%s: flush in cycle %0d %s with DMA_BUSY %0d in that cycle", what, a + 1,
            accepted ? "accepted" : "refused", busy.rdata[1]));
      check(status.rdata[2] == model.flush_refused, $sformatf("%s: FLUSH_REFUSED %0d, expected %0d", what,
                                                              status.rdata[2], model.flush_refused));
      check(status.rdata[0], $sformatf("%s: DMA_STATUS %08h, the ring is no longer halted", what, status.rdata));
      check(tail.rdata == model.tail && tail.rdata == (accepted ? fw.head : tail0), $sformatf(
            "%s: DESC_TAIL %0d after a %s flush, expected %0d", what, tail.rdata, accepted ? "accepted" : "refused",
            model.tail));
      if (verdict > 0) refused_in_flight++;
      else if (verdict == 0) accepted_known++;
      else if (!accepted) refused_open++;
    endtask

    task flush_until_accepted(string what, output longint request, input int max_probes = 2000);
      bit accepted = 0;
      lrp_rng gaps = process_rng({"flush ", what});
      for (int n = 0; n < max_probes && !accepted; n++) begin
        flush_probe(what, accepted, request);
        cycles(gaps.range(12, 0));
      end
      check(accepted, $sformatf("%s: no flush accepted in %0d requests", what, max_probes));
      $display("%s: refused %0d times with a write in flight and %0d times without, accepted in cycle %0d %s",
               what, refused_in_flight, refused_open, request,
               accepted_known ? "as the model expects" : "with DMA_BUSY 0");
    endtask

    function void clear_counts();
      refused_in_flight = 0;
      refused_open = 0;
      accepted_known = 0;
    endfunction

    function void hand_back(bit [31:0] w0, int len, int desc, longint at);
      handed_lo.push_back(w0);
      handed_hi.push_back(w0 + len - 1);
      handed_at.push_back(at);
      handed_lo.push_back(fw.ring_base + 16 * desc);
      handed_hi.push_back(fw.ring_base + 16 * desc + 15);
      handed_at.push_back(at);
    endfunction

    task t_flush_after_halt();
      bit [31:0] w0;
      bit [31:0] bad;
      int desc;
      int k;
      int halts;
      longint at;
      max_cycles = 800000;
      reset();
      model.attach_ports(vif);
      fork
        watch_landing();
      join_none
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(16, 4, 0, 1), gate_reg(24, 1023), 16);

      // dump point halted late, drain held up by W
      desc = fw.head;
      w0 = fw.next_buf;
      post_points(1, 1);
      aborted_lo = w0;
      aborted_hi = w0 + POINT_REC_BYTES + DUMP_BYTES - 1;
      b_error_cycle = -1;
      halts = model.seen("halt_at_ports");
      fork
        error_late_dump(w0, bad);
      join_none
      run_points(1, 16, 200);
      wait_halted_idle("dump point");
      check(model.seen("halt_at_ports") == halts + 1 && model.seen("aborted_with_records_out") == 1,
            "dump point: the model saw no halt, or the point's records were not all out at the halt");
      expect_reg(REG_DMA_ERR_ADDR, bad, '1, "after the dump error");
      check(model.err_addr == bad, $sformatf("model: DMA_ERR_ADDR %08h, expected %08h", model.err_addr, bad));
      clear_counts();
      flush_until_accepted("dump point", at);
      hand_back(w0, POINT_REC_BYTES + DUMP_BYTES, desc, at);
      check(refused_in_flight > 0, "dump point: no flush refused while a write was in flight");
      check(refused_open > 0, "dump point: no flush refused for held histogram data alone");
      check_counters();
      axi.err_lo.delete();
      axi.err_hi.delete();
      axi.b_hold = 0;
      axi.w_stall = 0;
      axi.b_lat_max = 4;
      write(REG_CTRL, 4);
      cycles(10);
      expect_reg(REG_DMA_STATUS, 0, 1, "after ERR_CLEAR");

      // multi-event point halted on a record while later records wait for B
      write(REG_FRAME_CFG, frame(16, 4));
      desc = fw.head;
      w0 = fw.next_buf;
      post_points(1);
      aborted_lo = w0;
      aborted_hi = w0 + POINT_REC_BYTES - 1;
      b_error_cycle = -1;
      k = rng.range(48, 8);
      axi.err_lo.push_back(w0 + 64 * k);
      axi.err_hi.push_back(w0 + 64 * k + 63);
      axi.b_hold_addr = w0 + 64 * k;
      axi.b_at = 64'h7fff_ffff_ffff_ffff;
      axi.b_hold = 1;
      fork
        error_held_records(w0, k);
      join_none
      run_points(1, 16, 200);
      wait_halted_idle("record error");
      check(model.seen("halt_at_ports") == halts + 2, "record error: the model saw no halt");
      expect_reg(REG_DMA_ERR_ADDR, w0 + 64 * k, '1, "after the record error");
      clear_counts();
      for (int n = 0; n < 4; n++) begin
        bit accepted;
        flush_probe("record error, B held", accepted, at);
        check(!accepted, "record error: flush accepted while B responses are held");
        cycles(rng.range(40, 0));
      end
      axi.b_hold = 0;
      flush_until_accepted("record error", at);
      hand_back(w0, POINT_REC_BYTES, desc, at);
      check(refused_in_flight >= 4, "record error: flushes with B held not refused for the writes in flight");
      check(accepted_known == 1, "record error: the model did not decide the accepted flush");
      check_counters();
      axi.err_lo.delete();
      axi.err_hi.delete();
      write(REG_CTRL, 4);
      cycles(10);
      expect_reg(REG_DMA_STATUS, 0, 1, "after the second ERR_CLEAR");

      // normal points on the resumed ring
      post_points(2);
      run_points(2, 16, 200);
      quiesce();
      write(REG_FRAME_CFG, frame(16, 4, 0, 1));
      post_points(1, 1);
      run_points(1, 16, 200);
      quiesce(200000);
      check_counters();
      check(sb.points_checked == 3 && sb.dumps_checked == 1, $sformatf(
            "%0d points and %0d dumps delivered after the halts, expected 3 and 1", sb.points_checked,
            sb.dumps_checked));
      check(model.drop_count == 0, $sformatf("model dropped %0d points, the test expects none", model.drop_count));
      check_landings();
    endtask
