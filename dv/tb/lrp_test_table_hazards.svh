    // table loads against queued snapshots and factory runs

    // a POINT descriptor written to the ring without moving DESC_HEAD
    function void put_point();
      bit [31:0] a = fw.alloc(POINT_REC_BYTES);
      for (int i = 0; i < POINT_REC_BYTES; i += 16) mem.write16(a + i, {4{32'hcccc_cccc}}, '1);
      fw.put(a, POINT_REC_BYTES, DESC_TYPE_POINT);
    endfunction

    function bit [31:0] put_table(lrp_table t);
      bit [31:0] a = fw.alloc(TBL_IMAGE_BYTES);
      for (int i = 0; i < TABLE_WORDS; i++) mem.write32(a + 4 * i, t.w[i]);
      fw.put(a, TBL_IMAGE_BYTES, DESC_TYPE_TABLE);
      return a;
    endfunction

    // eight echo channels in banks and slots apart, and both reference channels
    function void race_shot(int gap);
      w.delete();
      for (int i = 0; i < 8; i++) add_echo(9 * i, 100 + 50 * i, 3);
      add_ref();
      new_shot(w, gap);
    endfunction

    task hold_until_markers(longint n, int extra = 0);
      while (stream.sent_markers < n) @(posedge vif.clk);
      cycles(extra);
    endtask

    // one round: P0 is short, so the snapshot of P1 queues behind it. The first table lands inside P0 and is
    // swapped in by P1. The second starts right after P1 (late) or inside P0 (early).
    task race_round(bit early, lrp_table t0, output lrp_table t1, output lrp_table t2);
      bit [31:0] a1;
      bit [31:0] a2;
      bit [31:0] d2;
      longint m0 = stream.sent_markers;
      int first = model.points.size();
      dv_point p[3];
      t1 = fw.random_table();
      t2 = fw.random_table();
      a1 = put_table(t1);
      d2 = fw.ring_base + 16 * fw.head;
      a2 = put_table(t2);
      repeat (4) put_point();
      axi.hold_lo.push_back(a1 + TBL_IMAGE_BYTES - 16);
      axi.hold_hi.push_back(a1 + TBL_IMAGE_BYTES - 1);
      axi.hold_lo.push_back(d2);
      axi.hold_hi.push_back(d2 + 15);
      axi.hold_hit = 0;
      write(REG_DESC_HEAD, fw.head);
      while (!axi.hold_hit && vif.cycle < max_cycles) cycles(10);
      cycles(20);

      stream.shot_period = 0;
      stream.idle_pct = 0;
      stream.sparse_lanes = 0;
      arm();
      sync_shot();
      for (int s = 0; s < 8; s++) race_shot(4);
      for (int s = 0; s < 3 * 8; s++) race_shot(1800);

      // the end of the first load, one shot into P0
      hold_until_markers(m0 + 2);
      axi.hold_lo.delete(0);
      axi.hold_hi.delete(0);
      // the second load, after the start of P1 or inside P0
      if (early) hold_until_markers(m0 + 5);
      else hold_until_markers(m0 + 1 + 8, 2);
      axi.hold_lo.delete(0);
      axi.hold_hi.delete(0);
      $display("table_snapshot_race: %s round, second load released at cycle %0d", early ? "early" : "late",
               vif.cycle);

      hold_until_markers(m0 + 1 + 3 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(model.points.size() == first + 4, $sformatf("table_snapshot_race: %0d points in the round, expected 4",
                                                        model.points.size() - first));
      if (model.points.size() < first + 4) return;
      for (int i = 0; i < 3; i++) begin
        p[i] = model.points[first+i];
        $display("table_snapshot_race: P%0d started at cycle %0d with table %s", i, p[i].start_cycle,
                 p[i].tbl.same(t0) ? "0" : p[i].tbl.same(t1) ? "1" : p[i].tbl.same(t2) ? "2" : "other");
      end
      check(p[1].start_cycle - p[0].start_cycle < 150, $sformatf(
            "table_snapshot_race: P1 started %0d cycles after P0, not within a snapshot",
            p[1].start_cycle - p[0].start_cycle));
      check(p[0].tbl.same(t0), "model: P0 should use the table active before the round");
      if (early) check(p[1].tbl.same(t0), "model: the early second load should cancel the swap at P1");
      else check(p[1].tbl.same(t1), "model: P1 should swap in the first table");
      check(p[2].tbl.same(t2), "model: P2 should swap in the second table");
    endtask

    task t_table_snapshot_race();
      lrp_table t0;
      lrp_table t1;
      lrp_table t2;
      max_cycles = 400000;
      reset();
      bring_up(frame(8, 4), gate_reg(24, 1023), 64);
      t0 = fw.random_table();
      load_table(t0);
      race_round(0, t0, t1, t2);
      t0 = t2;
      race_round(1, t0, t1, t2);
      check(sb.points_checked == 8, $sformatf("%0d points delivered, expected 8", sb.points_checked));
    endtask

    task wait_tail(int idx, longint limit = 20000);
      bit [31:0] d;
      longint t0 = vif.cycle;
      do begin
        cycles(50);
        apb.read(REG_DESC_TAIL, d);
      end while (d != idx && vif.cycle - t0 < limit);
      check(d == idx, $sformatf("DESC_TAIL %0d, expected %0d", d, idx));
    endtask

    // TABLE descriptors taken while a factory run is requested or busy are refused with CAL_BUSY
    task t_table_during_factory();
      lrp_table t;
      int starts0;
      int loads0;
      bit [31:0] d;
      max_cycles = 400000;
      reset();
      scene_surfaces(1, 1, 8.0, 12.0, 0.001);
      bring_up(frame(8, 4), gate_reg(24, 1023), 32);
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 16);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      starts0 = table_starts;
      loads0 = table_loads;

      // requested: a good TABLE is refused, a misaligned one keeps its own code
      expect_reg(REG_CAL_CTRL, 32'h0000_0341, '1, "with a run requested");
      void'(put_table(fw.random_table()));
      t = fw.random_table();
      begin
        bit [31:0] a = fw.alloc(TBL_IMAGE_BYTES + 64);
        fw.put(a + 8, TBL_IMAGE_BYTES, DESC_TYPE_TABLE);
      end
      write(REG_DESC_HEAD, fw.head);
      wait_tail(fw.head);
      check(model.seen("table_code_4") == 1 && model.seen("table_code_3") == 1,
            "model: the requested run did not refuse the table descriptors");

      // busy: a TABLE behind the points of the run, and one posted while the last point of the run is swept
      put_point();
      put_point();
      void'(put_table(fw.random_table()));
      write(REG_DESC_HEAD, fw.head);
      arm();
      sync_shot();
      plant_shots(4 * 8);
      hold_until_markers(1 + 2 * 8, 500);
      expect_reg(REG_CAL_CTRL, 32'h0000_0341, '1, "with the run busy");
      expect_reg(REG_CAL_STATUS, 1, 1, "FACTORY_BUSY in the run");
      void'(put_table(fw.random_table()));
      write(REG_DESC_HEAD, fw.head);
      cycles(300);
      check(model.seen("table_code_4") == 3, $sformatf("model: %0d table descriptors refused, expected 3",
                                                       model.seen("table_code_4")));
      post_points(2);

      // the run ends with its results in the active copy, and a table posted now is loaded
      while (model.fact_done_cycle < 0 && vif.cycle < max_cycles) cycles(50);
      check(model.int_must[IRQ_CAL_DONE], "table_during_factory: the factory run never ended");
      check(table_starts == starts0, $sformatf("table_during_factory: %0d refused table images were read",
                                               table_starts - starts0));
      factory_results("after a run with refused table descriptors");
      expect_reg(REG_CAL_CTRL, 32'h0000_0340, '1, "after the run");
      fw.post_table(t);
      hold_until_markers(1 + 3 * 8 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce();
      check_counters();
      check(sb.points_checked == 4, $sformatf("%0d points delivered, expected 4", sb.points_checked));
      check(table_loads == loads0 + 1 && model.seen("table_code_0") == 2,
            "table_during_factory: the table posted after the run was not loaded");
      foreach (t.w[i])
      if (i % 61 == 0 || i == TABLE_WORDS - 1) begin
        write(REG_TBL_ADDR, i);
        apb.read(REG_TBL_DATA, d);
        check(d == t.w[i], $sformatf("TBL_DATA word %0d after the late load: %08h, expected %08h", i, d, t.w[i]));
      end
    endtask
