    // same-cycle outcomes and reset values

    // reads queued so that the first setup cycle is cycle 0 after the reset
    task reads_at_reset(bit [11:0] a, int n, int len, output apb_done_t d[$], output longint first_cycle);
      int ids[$];
      for (int i = 0; i < n; i++) begin
        apb_req_t r;
        r.id = apb.next_id++;
        r.write = 0;
        r.addr = a;
        r.data = 0;
        ids.push_back(r.id);
        apb.q.push_back(r);
      end
      rst_count = len;
      while (vif.rst_n) @(posedge vif.clk);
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
      check(v == LRP_ID, "ID after the resets");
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

      // the B response of a point's write-back in the access cycle frees its context for the request cycle,
      // one cycle later it does not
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
          int wid = apb_at(1, REG_CTRL, 2, x - late - 1);
          int tid = apb_at(0, REG_DESC_TAIL, 0, x - late + 1);
          int sid = apb_at(0, REG_DMA_STATUS, 0, x - late + 3);
          apb_wait(wid, w);
          apb_wait(tid, tail);
          apb_wait(sid, status);
          check(w.cycle == x - late && tail.cycle == x - late + 2 && status.cycle == x - late + 4,
                "apb timing around the B response differs from the plan");
          check(last_wb_b_cycle == x, $sformatf("write-back B response in cycle %0d, planned %0d", last_wb_b_cycle,
                                                x));
          // the write-back itself moves DESC_TAIL in the cycle after its B response
          check(tail.rdata == idx + 1 - late, $sformatf("DESC_TAIL %0d in cycle %0d with the B response in %0d",
                                                        tail.rdata, x - late + 1, x));
          check(status.rdata[2] == late, $sformatf(
                "flush with access cycle %0d and the B response in %0d: FLUSH_REFUSED %0d, expected %0d",
                x - late, x, status.rdata[2], late));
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
