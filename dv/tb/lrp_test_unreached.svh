    // every receive channel stuck at once

    localparam int ALL_STUCK_SHOTS = 10;

    task t_stuck_all_channels();
      bit dead[$];
      int thr[$];
      int run = 0;
      max_cycles = 700000;
      reset();
      scene_surfaces(1, 2, 3.0, 10.0, 0.002);
      bring_up(frame(ALL_STUCK_SHOTS, 4), gate_reg(24, 1023), 64);
      write(REG_INT_ENABLE, 1 << IRQ_HEALTH);
      expect_reg(REG_HEALTH_STUCK, 32'h0008_0004, '1, "after reset");

      // Six dead points at the reset STUCK_POINTS of 4, then seventeen at 15, so that the count of consecutive
      // stuck points reaches its limit of 15 and must hold there.
      for (int p = 0; p < 28; p++) begin
        dead.push_back((p >= 1 && p <= 6) || (p >= 9 && p <= 25));
        thr.push_back((p < 9) ? 4 : 15);
      end
      post_points(dead.size());
      arm();
      sync_shot();
      foreach (dead[p]) begin
        for (int ch = 0; ch < 64; ch++) plant.dead[ch] = dead[p];
        plant_shots(ALL_STUCK_SHOTS);
      end
      for (int ch = 0; ch < 64; ch++) plant.dead[ch] = 0;

      foreach (dead[p]) begin
        bit [63:0] want;
        run = dead[p] ? ((run < 15) ? run + 1 : 15) : 0;
        want = (run >= thr[p]) ? {64{1'b1}} : 64'h0;
        wait_checked(p + 1);
        health_checkpoint(p);
        check(model.stuck_map() == want, $sformatf("model: stuck map %016h after point %0d, the test expects %016h",
                                                   model.stuck_map(), p, want));
        if (want != 0) begin
          $display("stuck_all_channels: every receive channel in the map after point %0d, %0d stuck in a row",
                   p, run);
          check(model.health_must[5] && model.stuck_chan == 63, $sformatf(
                "model: point %0d should set STUCK with STUCK_CHAN 63", p));
        end
        expect_reg(REG_STUCK_MAP0, want[31:0], '1, $sformatf("after point %0d", p));
        expect_reg(REG_STUCK_MAP1, want[63:32], '1, $sformatf("after point %0d", p));
        if (p == dead.size() - 1) break;

        // settings for point p + 1
        if (model.health_must[5]) health_clear($sformatf("after point %0d", p));
        if (thr[p+1] != thr[p]) write(REG_HEALTH_STUCK, (8 << 16) | thr[p+1]);
        if (p == 20) begin
          // a lower STUCK_POINTS fills the map at once, but only a check sets STUCK
          bit [63:0] full;
          write(REG_HEALTH_STUCK, (8 << 16) | run);
          full = model.stuck_map();
          check(full == {64{1'b1}}, "model: the map is not full with STUCK_POINTS at the run length");
          expect_reg(REG_STUCK_MAP0, full[31:0], '1, "with STUCK_POINTS at the run length");
          expect_reg(REG_STUCK_MAP1, full[63:32], '1, "with STUCK_POINTS at the run length");
          expect_reg(REG_HEALTH_STATUS, model.health_must, '1, "after a change of STUCK_POINTS");
          write(REG_HEALTH_STUCK, (8 << 16) | thr[p+1]);
          expect_reg(REG_STUCK_MAP0, 0, '1, "with STUCK_POINTS back at 15");
          expect_reg(REG_STUCK_MAP1, 0, '1, "with STUCK_POINTS back at 15");
        end
        if (p + 2 == dead.size()) write(REG_CTRL, 0);
        check(model.points.size() == p + 1, $sformatf("point %0d closed before its settings were written", p + 1));
      end
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == dead.size(), $sformatf("%0d points delivered, expected %0d", sb.points_checked,
                                                        dead.size()));
    endtask

    // factory request withdrawn

    localparam int WITHDRAW_K = 6;

    // breakpoint WITHDRAW_K of the active copy
    task withdraw_row(output bit [31:0] row[66]);
      for (int ch = 0; ch < 66; ch++) begin
        write(REG_TBL_ADDR, 16 * ch + WITHDRAW_K);
        apb.read(REG_TBL_DATA, row[ch]);
      end
    endtask

    task withdraw_cal_status(string what);
      bit [31:0] v;
      bit known;
      void'(model.apb_read(REG_CAL_STATUS, v, known));
      expect_reg(REG_CAL_STATUS, v, '1, what);
    endtask

    task withdraw_run_end(string what);
      longint t0 = vif.cycle;
      while (model.fact_pending && vif.cycle - t0 < 60000) cycles(20);
      check(!model.fact_pending, {"factory run never ended ", what});
      cycles(20);
    endtask

    // nothing of a run after the points from first on
    task withdraw_none(int first, bit [31:0] want[66], string what);
      bit [31:0] row[66];
      bit [31:0] d;
      cycles(1000);
      check(model.points.size() > first, {"model: no point ", what});
      for (int i = first; i < model.points.size(); i++)
        check(!model.points[i].factory, $sformatf("model: point %0d belongs to a run %s", i, what));
      check(!model.int_must[IRQ_CAL_DONE] && !model.int_must[IRQ_CAL_ERR], {"model: a run ended ", what});
      expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, what);
      apb.read(REG_INT_STATUS, d);
      check(!d[IRQ_CAL_DONE] && !d[IRQ_CAL_ERR], $sformatf("INT_STATUS %03h %s", d, what));
      withdraw_cal_status(what);
      factory_results(what);
      withdraw_row(row);
      foreach (row[ch])
        check(row[ch] == want[ch], $sformatf("table word %0d %s: %08h, before %08h", 16 * ch + WITHDRAW_K, what,
                                             row[ch], want[ch]));
      check_counters();
    endtask

    // a run has ended with its results in place, and the row read back is the new reference
    task withdraw_done(int first, string what, output bit [31:0] row[66]);
      withdraw_run_end(what);
      check(model.int_must[IRQ_CAL_DONE] && !model.fact_err, {"model: the run did not end with CAL_DONE ", what});
      check(model.points.size() == first + 3 && model.points[first].factory && model.points[first+1].factory &&
            !model.points[first+2].factory, {"model: the run should cover two points ", what});
      factory_results(what);
      expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, what);
      withdraw_cal_status(what);
      check_counters();
      write(REG_INT_STATUS, 1 << IRQ_CAL_DONE);
      withdraw_row(row);
    endtask

    // The sync marker (closing = 0) or the closing marker of point 0 (closing = 1) is accepted in cycle m, so the
    // next point starts in m + 1. A withdrawal with access cycle m is in time, one in m + 1 is not.
    task withdraw_edge(bit closing, bit late, ref bit [31:0] want[66]);
      string what = $sformatf("with the withdrawal in cycle m + %0d of the %s marker", late,
                              closing ? "closing" : "sync");
      int npts = 2 + closing + late;
      int first = model.points.size();
      int meet = first + closing;
      longint m0 = stream.sent_markers;
      longint m;
      bit err_before = model.fact_err;
      bit begun;
      tb_shot held;
      bit write_op[5];
      bit [11:0] addr[5];
      longint at[5];
      int ids[5];
      apb_done_t d[5];

      post_points(npts);
      if (!closing) write(REG_CAL_CTRL, 32'h0000_0341);
      arm();
      sync_shot();
      held = stream.shots[$];
      for (int s = 0; s < npts * 8; s++) begin
        plant_shots(1);
        if (closing && s == 7) held = stream.shots[$];
      end
      if (closing) begin
        held.marker_at = 64'h7fff_ffff_ffff_ffff;
        wait_markers(m0 + 2);
        write(REG_CAL_CTRL, 32'h0000_0341);
        wait_markers(m0 + 1 + 7);
        m = vif.cycle + 2000;
      end else m = vif.cycle + 100;
      held.marker_at = m;

      // setup cycles around m
      if (!late) begin
        write_op = '{0, 1, 0, 0, 0};
        addr = '{REG_CAL_CTRL, REG_CAL_CTRL, REG_CAL_CTRL, REG_CAL_STATUS, REG_CAL_STATUS};
        at = '{m - 3, m - 1, m + 1, m + 3, m + 5};
      end else begin
        write_op = '{0, 1, 0, 0, 0};
        addr = '{REG_CAL_STATUS, REG_CAL_CTRL, REG_CAL_STATUS, REG_CAL_STATUS, REG_CAL_CTRL};
        at = '{m - 2, m, m + 2, m + 4, m + 6};
      end
      foreach (ids[i]) ids[i] = apb_at(write_op[i], addr[i], write_op[i] ? 32'h0000_0340 : 0, at[i]);
      wait_markers(m0 + 1 + 8 * closing);
      check(stream.last_marker_cycle == m, $sformatf("marker in cycle %0d, planned %0d", stream.last_marker_cycle,
                                                     m));
      foreach (ids[i]) apb_wait(ids[i], d[i]);
      foreach (d[i])
        check(d[i].cycle == at[i] + 1 && !d[i].err, $sformatf(
              "access %0d in cycle m + %0d (PSLVERR %0d), planned m + %0d", i, d[i].cycle - m, d[i].err,
              at[i] + 1 - m));

      wait_markers(m0 + 1 + (npts - 1) * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();

      // the reads against the model's outcome, with the cycles of FACTORY_ERR and FACTORY_BUSY
      begun = model.points.size() > meet && model.points[meet].factory;
      $display("factory_withdraw: marker in cycle %0d, withdrawal with access cycle m + %0d, the run %s", m, late,
               begun ? "began" : "was withdrawn");
      check(begun == late, $sformatf("model: the run %s %s", begun ? "began" : "did not begin", what));
      for (int i = 0; i < 5; i++) begin
        bit [31:0] v = 0;
        longint rel = at[i] - m;
        if (write_op[i]) continue;
        if (addr[i] == REG_CAL_CTRL) v = (rel < 0 || begun) ? 32'h0000_0341 : 32'h0000_0340;
        else begin
          // FACTORY_ERR reads 1 through the start cycle m + 1, FACTORY_BUSY is high from m + 3
          v[0] = begun && rel >= 3;
          v[2] = err_before && !(begun && rel >= 2);
        end
        check(d[i].rdata == v, $sformatf("register 0x%03h read in cycle m + %0d %s: %08h, expected %08h", addr[i],
                                         rel, what, d[i].rdata, v));
      end
      if (begun) begin
        bit [31:0] row[66];
        withdraw_done(meet, what, row);
        want = row;
      end else withdraw_none(first, want, what);
    endtask

    task t_factory_withdraw();
      lrp_table t2;
      bit [31:0] want[66];
      longint m0;
      longint t0;
      int first;
      int loads0;
      max_cycles = 1500000;
      reset();
      scene_surfaces(1, 1, 8.0, 12.0, 0.001);
      bring_up(frame(8, 4), gate_reg(24, 1023), 16);
      temp.code = WITHDRAW_K * 256;
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 16);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));

      // an error run first, so that FACTORY_ERR and CAL_FAIL hold something a run would change
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(2);
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      plant_shots(2 * 8);
      wait_markers(m0 + 1 + 4);
      temp.code = (WITHDRAW_K + 2) * 256;
      wait_markers(m0 + 1 + 8 + 1);
      write(REG_CTRL, 0);
      wait_markers(m0 + 1 + 8 + 2);
      temp.code = WITHDRAW_K * 256;
      wait_stream_idle();
      quiesce();
      withdraw_run_end("with two breakpoints");
      check(model.int_must[IRQ_CAL_ERR] && model.fact_err && model.fact_fail == '1 && model.fact_k == WITHDRAW_K,
            "model: the first run should end with CAL_ERR");
      expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, "after the error run");
      withdraw_cal_status("after the error run");
      check_counters();
      write(REG_INT_STATUS, 1 << IRQ_CAL_ERR);

      // withdrawn while disarmed, after which a TABLE descriptor is executed and not refused
      write(REG_CAL_CTRL, 32'h0000_0341);
      expect_reg(REG_CAL_CTRL, 32'h0000_0341, '1, "with a run requested");
      withdraw_cal_status("with a run requested");
      write(REG_CAL_CTRL, 32'h0000_0340);
      expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, "after the withdrawal");
      withdraw_cal_status("after the withdrawal");
      t2 = fw.make_table(plant, 0, 8);
      for (int i = 0; i < 1056; i++) t2.w[i][15:0] = t2.w[i][15:0] + 16'd24;
      loads0 = table_loads;
      fw.post_table(t2);
      t0 = vif.cycle;
      while (table_loads == loads0 && vif.cycle - t0 < 20000) cycles(10);
      check(table_loads == loads0 + 1, "the TABLE descriptor after the withdrawal was not loaded");
      cycles(200);
      check(model.seen("table_code_4") == 0, "model: a TABLE descriptor was refused");
      for (int ch = 0; ch < 66; ch++) want[ch] = t2.w[16*ch+WITHDRAW_K];
      first = model.points.size();
      post_points(2);
      run_points(2, 8);
      quiesce();
      withdraw_none(first, want, "after a withdrawal while disarmed");

      // requested and withdrawn within one point
      first = model.points.size();
      post_points(4);
      m0 = stream.sent_markers;
      arm();
      sync_shot();
      plant_shots(4 * 8);
      wait_markers(m0 + 1 + 8 + 3);
      write(REG_CAL_CTRL, 32'h0000_0341);
      expect_reg(REG_CAL_CTRL, 32'h0000_0341, '1, "with a run requested while armed");
      withdraw_cal_status("with a run requested while armed");
      write(REG_CAL_CTRL, 32'h0000_0340);
      expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, "after the withdrawal while armed");
      check(model.points.size() == first + 1 && stream.sent_markers < m0 + 1 + 2 * 8,
            "a point closed between the request and its withdrawal");
      wait_markers(m0 + 1 + 3 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      withdraw_none(first, want, "after a withdrawal within a point");

      // both sides of the start cycle, at a sync marker and at a closing marker
      withdraw_edge(0, 0, want);
      withdraw_edge(1, 0, want);
      withdraw_edge(0, 1, want);
      withdraw_edge(1, 1, want);

      // a plain request still runs
      first = model.points.size();
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(3);
      run_points(3, 8);
      quiesce();
      withdraw_done(first, "after a plain request", want);
      check(sb.points_checked == 23, $sformatf("%0d points delivered, expected 23", sb.points_checked));
    endtask
