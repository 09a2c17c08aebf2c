    // same-cycle outcomes and reset values

    // reads queued so that the first setup cycle is cycle 0 after the reset
    task reads_at_reset(bit [11:0] a, int n, int len, output apb_done_t d[$], output longint first_cycle);
      int ids[$];
      reset_begin(len);
      for (int i = 0; i < n; i++) begin
        apb_req_t r;
        r.id = apb.next_id++;
        r.write = 0;
        r.addr = a;
        r.data = 0;
        ids.push_back(r.id);
        apb.q.push_back(r);
      end
      while (!vif.rst_n) @(posedge vif.clk);
      first_cycle = vif.cycle;
      foreach (ids[i]) begin
        while (!apb.results.exists(ids[i])) @(posedge vif.clk);
        d.push_back(apb.results[ids[i]]);
        apb.results.delete(ids[i]);
      end
    endtask

    task t_temp_status_reset();
      apb_done_t d[$];
      longint c0;
      bit [31:0] v;
      max_cycles = 20000;
      for (int round = 0; round < 2; round++) begin
        int code = round ? 12'h0a7 : 12'h5a3;
        temp.code = code;
        d.delete();
        reads_at_reset(REG_TEMP_STATUS, 3, round ? 7 : 20, d, c0);
        check(d[0].cycle == c0 + 1, $sformatf("TEMP_STATUS read completed in cycle %0d after the reset, not 1",
                                              d[0].cycle - c0));
        check(!d[0].err && d[0].rdata == 0, $sformatf(
              "TEMP_STATUS in cycle 0 after reset %0d: %08h PSLVERR %0d, expected 0", round, d[0].rdata, d[0].err));
        check(!d[1].err && d[1].rdata == code, $sformatf(
              "TEMP_STATUS in cycle 2 after reset %0d: %08h, expected %08h", round, d[1].rdata, code));
        check(d[2].rdata == code, $sformatf("TEMP_STATUS in cycle 4: %08h, expected %08h", d[2].rdata, code));
        // a later code is followed one cycle behind
        temp.code = code ^ 12'hfff;
        cycles(3);
        expect_reg(REG_TEMP_STATUS, code ^ 12'hfff, '1, "after a change of the code");
        cycles(50);
      end
      apb.read(REG_ID, v);
      check(v == SPEC_ID, "ID after the resets");
    endtask

    function int apb_at(bit write, bit [11:0] a, bit [31:0] d, longint at);
      apb_req_t r;
      r.id = apb.next_id++;
      r.write = write;
      r.addr = a;
      r.data = d;
      r.at_cycle = at;
      apb.q.push_back(r);
      return r.id;
    endfunction

    task apb_wait(int id, output apb_done_t d);
      while (!apb.results.exists(id)) @(posedge vif.clk);
      d = apb.results[id];
      apb.results.delete(id);
    endtask

    // a CTRL write with access cycle a, and a read whose setup cycle is a + k
    task ctrl_then_read(longint a, bit [31:0] ctrl, bit [11:0] ra, int k, output bit [31:0] v);
      apb_done_t w;
      apb_done_t r;
      int wid = apb_at(1, REG_CTRL, ctrl, a - 1);
      int rid = apb_at(0, ra, 0, a + k);
      apb_wait(wid, w);
      apb_wait(rid, r);
      check(w.cycle == a && r.cycle == a + k + 1, $sformatf(
            "apb timing: CTRL write in cycle %0d and read in %0d, planned %0d and %0d", w.cycle, r.cycle - 1, a,
            a + k));
      v = r.rdata;
    endtask

    task t_flush_outcome();
      bit [31:0] v;
      longint x;
      int idx;
      int n0;
      max_cycles = 300000;
      reset();
      scene_surfaces(1, 2, 3.0, 10.0);
      bring_up(frame(8, 4), gate_reg(24, 1023), 16);
      axi.b_lat_max = 1;

      // refused while armed, shown two cycles after the access cycle and not one
      write(REG_CTRL, 1);
      cycles(10);
      ctrl_then_read(vif.cycle + 10, 3, REG_DMA_STATUS, 1, v);
      check(!v[2], $sformatf("DMA_STATUS %08h: FLUSH_REFUSED one cycle after the access cycle", v));
      expect_reg(REG_DMA_STATUS, 4, 4, "after a flush while armed");
      write(REG_CTRL, 0);
      cycles(20);

      // accepted when idle, FLUSH_REFUSED cleared two cycles after the access cycle
      post_points(2);
      cycles(300);
      ctrl_then_read(vif.cycle + 10, 2, REG_DMA_STATUS, 2, v);
      check(!v[2], $sformatf("DMA_STATUS %08h: FLUSH_REFUSED two cycles after an accepted flush", v));
      expect_reg(REG_DESC_TAIL, fw.head, '1, "after an accepted flush");

      // DESC_TAIL moves in the same cycle as the outcome
      post_points(2);
      cycles(300);
      ctrl_then_read(vif.cycle + 10, 2, REG_DESC_TAIL, 1, v);
      check(v == fw.head - 2, $sformatf("DESC_TAIL %0d one cycle after the flush access, expected %0d", v,
                                        fw.head - 2));
      ctrl_then_read(vif.cycle + 10, 2, REG_DESC_TAIL, 2, v);
      check(v == fw.head, $sformatf("DESC_TAIL %0d two cycles after the flush access, expected %0d", v, fw.head));

      // the context of a point stays in use for two cycles after the B response of its write-back, so the first
      // flush accepted has its access two cycles after the B response
      for (int late = 0; late < 2; late++) begin
        idx = fw.head;
        post_points(3);
        axi.b_hold = 1;
        axi.b_hold_addr = fw.ring_base + 16 * idx;
        axi.b_at = 64'h7fff_ffff_ffff_ffff;
        n0 = sb.writebacks;
        run_points(1, 8, 100);
        while (sb.writebacks == n0 && vif.cycle < max_cycles) cycles(8);
        cycles(50);
        expect_reg(REG_DMA_STATUS, 2, 2, "while a write-back waits for its B response");
        ctrl_then_read(vif.cycle + 10, 2, REG_DMA_STATUS, 2, v);
        check(v[2], $sformatf("DMA_STATUS %08h: flush accepted while a write-back waits for B", v));
        x = vif.cycle + 20;
        axi.b_at = x;
        begin
          apb_done_t w;
          apb_done_t tail;
          apb_done_t status;
          longint a = x + 2 - late;
          int wid = apb_at(1, REG_CTRL, 2, a - 1);
          int tid = apb_at(0, REG_DESC_TAIL, 0, a + 1);
          int sid = apb_at(0, REG_DMA_STATUS, 0, a + 3);
          apb_wait(wid, w);
          apb_wait(tid, tail);
          apb_wait(sid, status);
          check(w.cycle == a && tail.cycle == a + 2 && status.cycle == a + 4,
                "apb timing around the B response differs from the plan");
          check(last_wb_b_cycle == x, $sformatf("write-back B response in cycle %0d, planned %0d", last_wb_b_cycle,
                                                x));
          // the write-back itself has moved DESC_TAIL in the cycle after its B response
          check(tail.rdata == idx + 1, $sformatf("DESC_TAIL %0d in cycle %0d with the B response in %0d, expected %0d",
                                                 tail.rdata, a + 1, x, idx + 1));
          check(status.rdata[2] == late, $sformatf(
                "flush with access cycle %0d and the B response in %0d: FLUSH_REFUSED %0d, expected %0d",
                a, x, status.rdata[2], late));
          check(model.flush_refused == late, "model: flush outcome differs from the test's plan");
        end
        axi.b_hold = 0;
        cycles(20);
        write(REG_CTRL, 2);
        cycles(4);
        expect_reg(REG_DESC_TAIL, fw.head, '1, "after the flush");
        expect_reg(REG_DMA_STATUS, 0, '1, "after the accepted flush");
      end
      quiesce();
      check_counters();
      check(sb.points_checked == 2, $sformatf("%0d points delivered, expected 2", sb.points_checked));
    endtask

    // shots of the cal_err_start rounds, kept so that the second round repeats the first exactly
    typedef bit [31:0] word_list_t[$];
    word_list_t err_shots[$];

    // One round: a two-point factory run over two breakpoints ends with CAL_ERR. Round 0 finds the cycle c in
    // which o_irq rises, rounds 1 and 2 read CAL_CTRL every other cycle around it to find the end cycle e, the
    // first in which FACTORY reads 0. In round 3 a FACTORY = 1 write has access cycle e and the closing marker of
    // the next point is in e, so that point starts the new run in e + 1. Every round repeats the same stimulus, so
    // the cycles relative to the closing marker of the run's last point (the anchor) stay the same.
    task err_round(int round, longint irq_at, longint end_at, output longint anchor, output longint found);
      tb_shot hold;
      longint irq_cycle = -1;
      longint m0 = stream.sent_markers;
      reset();
      stream.idle_pct = 0;
      stream.sparse_lanes = 0;
      stream.shot_period = 800;
      axi.r_lat_max = 1;
      axi.b_lat_max = 1;
      temp.code = 6 * 256;
      cycles(4);
      wait_init();
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(8, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 16);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(6);
      arm();
      sync_shot();
      for (int s = 0; s < 5 * 8; s++) begin
        bit [31:0] words[$];
        if (round == 0) begin
          plant.gen_shot(tag, words);
          err_shots.push_back(words);
        end else begin
          words = err_shots[s];
          foreach (words[i]) words[i][29:22] = tag;
        end
        new_shot(words, 0);
        if (s == 3 * 8 - 1) begin
          hold = stream.shots[$];
          hold.marker_at = 64'h7fff_ffff_ffff_ffff;
        end
      end

      // point 1 starts at the next breakpoint, so the run ends with an error
      wait_markers(m0 + 1 + 4);
      temp.code = 8 * 256;
      wait_markers(m0 + 1 + 2 * 8);
      anchor = stream.last_marker_cycle;
      found = -1;
      case (round)
        0: begin
          while (!vif.irq && vif.cycle < max_cycles) @(posedge vif.clk);
          found = vif.cycle - anchor;
        end
        1, 2, 3, 4: begin
          // CAL_CTRL in rounds 1 and 2, INT_STATUS in 3 and 4, on odd and even cycles around c
          bit [11:0] a = (round <= 2) ? REG_CAL_CTRL : REG_INT_STATUS;
          longint first = irq_at - 5 + (round % 2 == 0);
          int ids[4];
          apb_done_t d;
          bit [3:0] seen;
          for (int i = 0; i < 4; i++) ids[i] = apb_at(0, a, 0, anchor + first + 2 * i);
          for (int i = 0; i < 4; i++) begin
            apb_wait(ids[i], d);
            check(d.cycle == anchor + first + 2 * i + 1, "apb timing of the reads around the end differs from the plan");
            seen[i] = (round <= 2) ? !d.rdata[0] : d.rdata[IRQ_CAL_ERR];
            if (seen[i] && found < 0) found = first + 2 * i;
          end
          check(seen == 4'b1000 || seen == 4'b1100 || seen == 4'b1110, $sformatf(
                "register 0x%03h around the end of the run: change seen %b (first read right), expected once", a, seen));
        end
        default: begin
          longint e = anchor + end_at;
          int wid;
          int ids[5];
          apb_done_t d[5];
          apb_done_t w;
          bit [11:0] regs[5] = '{REG_CAL_STATUS, REG_CAL_STATUS, REG_CAL_CTRL, REG_INT_STATUS, REG_CAL_FAIL2};
          model.fact_end_at = e;
          hold.marker_at = e;
          wid = apb_at(1, REG_CAL_CTRL, 32'h0000_0341, e - 1);
          foreach (ids[i]) ids[i] = apb_at(0, regs[i], 0, e + 1 + 2 * i);
          while (vif.cycle < e + 20) begin
            @(posedge vif.clk);
            if (vif.irq && irq_cycle < 0) irq_cycle = vif.cycle;
          end
          foreach (ids[i]) apb_wait(ids[i], d[i]);
          apb_wait(wid, w);
          check(w.cycle == e && !w.err, $sformatf("FACTORY write in cycle %0d (PSLVERR %0d), planned %0d", w.cycle,
                                                  w.err, e));
          check(stream.last_marker_cycle == e, $sformatf("closing marker in cycle %0d, planned %0d",
                                                         stream.last_marker_cycle, e));
          check(irq_cycle == anchor + irq_at, $sformatf("o_irq rose in cycle e + %0d, in the first round e + %0d",
                                                        irq_cycle - e, irq_at - end_at));
          check(d[0].rdata[2:0] == 3'b100, $sformatf(
                "CAL_STATUS %08h in cycle e + 1: expected FACTORY_ERR 1, FACTORY_BUSY 0", d[0].rdata));
          check(d[1].rdata[2:0] == 3'b001, $sformatf(
                "CAL_STATUS %08h in cycle e + 3: expected FACTORY_ERR 0, FACTORY_BUSY 1", d[1].rdata));
          check(d[2].rdata == 32'h0000_0341, $sformatf("CAL_CTRL %08h in cycle e + 5, expected 00000341", d[2].rdata));
          check(d[3].rdata[IRQ_CAL_ERR] && !d[3].rdata[IRQ_CAL_DONE], $sformatf(
                "INT_STATUS %03h in cycle e + 7: expected CAL_ERR alone of the two", d[3].rdata));
          check(d[4].rdata == 3, $sformatf("CAL_FAIL2 %08h in cycle e + 9, expected 3", d[4].rdata));
          expect_reg(REG_CAL_FAIL0, 32'hffff_ffff, '1, "during the second run");
          expect_reg(REG_CAL_FAIL1, 32'hffff_ffff, '1, "during the second run");
          check(model.points.size() == 3 && model.cur != null && model.cur.factory,
                "model: the point after e starts no run");
        end
      endcase
      hold.marker_at = 0;
      wait_markers(m0 + 1 + 4 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters(0);
      model.fact_end_at = -1;
    endtask

    task t_cal_err_start();
      longint anchor;
      longint irq_at;
      longint end_at = -1;
      longint int_at = -1;
      longint found;
      max_cycles = 900000;
      scene_surfaces(1, 1, 8.0, 12.0, 0.001);
      err_round(0, 0, 0, anchor, irq_at);
      check(model.int_must[IRQ_CAL_ERR] && model.fact_k_changed, "cal_err_start: the first run did not end with CAL_ERR");
      for (int round = 1; round <= 4; round++) begin
        err_round(round, irq_at, 0, anchor, found);
        if (round <= 2 && found >= 0 && (end_at < 0 || found < end_at)) end_at = found;
        if (round > 2 && found >= 0 && (int_at < 0 || found < int_at)) int_at = found;
      end
      $display("cal_err_start: after the anchor FACTORY reads 0 from cycle %0d, INT_STATUS.CAL_ERR reads 1 from %0d, o_irq is high from %0d",
               end_at, int_at, irq_at);
      check(end_at >= 0 && int_at >= 0, "cal_err_start: the end of the run was not seen in the registers");
      if (end_at < 0) return;
      // INT_STATUS is set at the end of the event cycle e, o_irq follows it one cycle later
      check(int_at == end_at + 1, $sformatf("INT_STATUS.CAL_ERR reads 1 from e + %0d, expected e + 1", int_at - end_at));
      check(irq_at == int_at + 1, $sformatf("o_irq high from %0d cycles after INT_STATUS.CAL_ERR, expected 1",
                                            irq_at - int_at));
      err_round(5, irq_at, end_at, anchor, found);
      check(model.int_must[IRQ_CAL_DONE] && !model.fact_k_changed && model.points.size() == 5 &&
            model.points[3].factory && model.points[4].factory, "model: the second run did not cover points 3 and 4");
      factory_results("after a run started in the cycle after an error run ended");
      check(sb.points_checked == 30, $sformatf("%0d points delivered, expected 30", sb.points_checked));
    endtask

    // CAL_CTRL.FACTORY reads 1 without a gap from the request to the end of a one-point run, so neither a read
    // nor a second FACTORY = 1 write in the cycle after the run's start cycle sees 0
    task t_factory_read_gap();
      longint m;
      bit [31:0] v;
      max_cycles = 300000;
      reset();
      scene_surfaces(1, 1, 8.0, 12.0, 0.001);
      bring_up(frame(8, 4), gate_reg(24, 1023), 16);
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 8);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      post_points(6);
      for (int round = 0; round < 2; round++) begin
        int first = model.points.size();
        longint m0 = stream.sent_markers;
        tb_shot sync;
        write(REG_CAL_CTRL, 32'h0000_0341);
        arm();
        sync_shot();
        sync = stream.shots[$];
        plant_shots(2 * 8);
        // the sync marker in cycle m starts the run's only point in m + 1
        m = vif.cycle + 100;
        sync.marker_at = m;
        begin
          apb_done_t d[3];
          int ids[3];
          if (round == 0) begin
            ids[0] = apb_at(0, REG_CAL_CTRL, 0, m);
            ids[1] = apb_at(0, REG_CAL_CTRL, 0, m + 2);
            ids[2] = apb_at(0, REG_CAL_CTRL, 0, m + 4);
          end else begin
            ids[0] = apb_at(0, REG_CAL_CTRL, 0, m - 2);
            ids[1] = apb_at(1, REG_CAL_CTRL, 32'h0000_0341, m + 1);
            ids[2] = apb_at(0, REG_CAL_CTRL, 0, m + 4);
          end
          foreach (ids[i]) apb_wait(ids[i], d[i]);
          check(stream.last_marker_cycle == m, $sformatf("sync marker in cycle %0d, planned %0d",
                                                         stream.last_marker_cycle, m));
          check(d[0].cycle == m + 1 - 2 * round && d[1].cycle == m + 3 - round && d[2].cycle == m + 5,
                "factory_read_gap: apb timing differs from the plan");
          foreach (d[i])
          if (!d[i].write) check(d[i].rdata[0], $sformatf(
                "round %0d: CAL_CTRL %08h read in cycle m + %0d, the run's point starting in m + 1", round,
                d[i].rdata, d[i].cycle - 1 - m));
        end
        wait_markers(m0 + 1 + 8 + 1);
        write(REG_CTRL, 0);
        wait_stream_idle();
        quiesce();
        check_counters();
        check(model.points.size() == first + 2 && model.points[first].factory && !model.points[first+1].factory,
              $sformatf("round %0d: the run should cover the first point alone", round));
        check(model.int_must[IRQ_CAL_DONE], "factory_read_gap: the run never ended");
        expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, "after the run");
        write(REG_INT_STATUS, 1 << IRQ_CAL_DONE);
      end
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
    endtask
