    // angle table swaps, failed loads and resets of the transform

    task angle_status(output bit active, output bit ready, output int swaps, output bit [31:0] raw);
      apb.read(REG_ANGLE_STATUS, raw);
      active = raw[0];
      ready = raw[1];
      swaps = int'(raw[15:8]);
    endtask

    task expect_angle_status(bit active, bit ready, int swaps, string what);
      bit [31:0] raw;
      bit [31:0] want;
      want = {16'h0, 8'(swaps), 6'h0, ready, active};
      apb.read(REG_ANGLE_STATUS, raw);
      check(raw == want, $sformatf("%s: ANGLE_STATUS %08h, expected %08h (ACTIVE_VALID %0d, SHADOW_READY %0d, SWAPS %0d)",
                                   what, raw, want, active, ready, swaps));
    endtask

    function lrp_angle_table random_angles();
      lrp_angle_table t;
      t = new();
      if (rng.range(1, 0)) begin
        foreach (t.eps[c]) begin
          t.eps[c] = 16'(rng.u32());
          t.delta[c] = 16'(rng.u32());
        end
      end else begin
        int spread = rng.range(600, 1);
        t.fill_fan(spread, rng.range(400, 0));
      end
      return t;
    endfunction

    // The image that the last point with echoes used, against the image expected and the SWAPS of ANGLE_STATUS.
    task expect_image_in_use(int image, int swaps, string what);
      check(model.angle_known == image, $sformatf("%s: the last point used angle image %0d, expected image %0d", what,
                                                  model.angle_known, image));
      check(model.angle_known_swaps[7:0] == 8'(swaps), $sformatf("%s: SWAPS %0d in the records, expected %0d", what,
                                                               model.angle_known_swaps[7:0], swaps));
    endtask

    task xyz_points(int n, int shots = 8, int gap = 0);
      post_points(n);
      run_points(n, shots, gap);
      quiesce();
    endtask

    task xyz_swap_bring_up(int ring = 64);
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(8, 4), gate_reg(24, 1023), ring);
      plant.start_scanner(vif);
      plant.scanner.set_angle(16'(rng.u32()));
      plant.scanner.set_step(0.02 + 0.3 * rng.uniform());
      xyz_config(1);
    endtask

    task wait_halted(string what);
      bit [31:0] d;
      longint t0;
      t0 = vif.cycle;
      do begin
        cycles(8);
        apb.read(REG_DMA_STATUS, d);
      end while (!d[0] && vif.cycle - t0 < 20000);
      check(d[0], $sformatf("%s: the ring never halted", what));
    endtask

    task wait_images(int count, string what);
      longint t0;
      t0 = vif.cycle;
      while (model.angle_images.size() < count && vif.cycle - t0 < 20000) cycles(10);
      check(model.angle_images.size() == count, $sformatf("%s: %0d angle images loaded, expected %0d", what,
                                                         model.angle_images.size(), count));
      cycles(200);
    endtask

    bit polling;
    bit poller_running;
    lrp_rng poll_rng;
    int status_polls;

    // ANGLE_STATUS while tables load and points pass: the active table stays valid, and SWAPS never falls and
    // never runs ahead of the images completed
    task poll_angle_status();
      int last_swaps;
      bit [31:0] raw;
      poller_running = 1;
      last_swaps = int'(model.angle_known_swaps[7:0]);
      while (polling) begin
        cycles(poll_rng.range(3000, 300));
        apb.read(REG_ANGLE_STATUS, raw);
        status_polls++;
        check(raw[0] && int'(raw[15:8]) >= last_swaps && int'(raw[15:8]) <= model.angle_images.size(), $sformatf(
              "ANGLE_STATUS %08h during the loads in flight, SWAPS %0d before it, %0d images completed", raw,
              last_swaps, model.angle_images.size()));
        last_swaps = int'(raw[15:8]);
      end
      poller_running = 0;
    endtask

    task t_xyz_swap();
      lrp_angle_table t;
      string plan;
      int points;
      int angles;
      int no_angle_before;
      int image;
      int swaps;
      int cancelled;
      int loaded;
      bit active;
      bit ready;
      bit [31:0] raw;
      bit [31:0] bad;
      max_cycles = 2500000;
      reset();
      xyz_swap_bring_up();
      expect_angle_status(0, 0, 0, "after reset");

      // NO_ANGLE until a table is loaded
      no_angle_before = sb.no_angle_points;
      xyz_points(2);
      check(sb.no_angle_points == no_angle_before + 2, $sformatf("%0d of 2 points before the first load under NO_ANGLE",
                                                                sb.no_angle_points - no_angle_before));
      expect_angle_status(0, 0, 0, "points without a table");

      // the first table waits in the shadow and is swapped in by the next point
      t = random_angles();
      load_angle(t);
      expect_angle_status(0, 1, 0, "first table loaded");
      xyz_points(2);
      expect_angle_status(1, 0, 1, "first table in use");
      expect_image_in_use(0, 1, "first table");

      // loads while points are in flight, single and back to back, so some cancel a ready shadow
      plan = "PAPAAPPAAAPAPPAP";
      points = 0;
      angles = 0;
      for (int i = 0; i < plan.len(); i++) begin
        if (plan[i] == "P") begin
          fw.post_point();
          points++;
        end else begin
          t = random_angles();
          fw.post_angle(t);
          angles++;
        end
      end
      status_polls = 0;
      polling = 1;
      poll_rng = process_rng("angle_poller");
      fork
        poll_angle_status();
      join_none
      run_points(points, 8, 0);
      quiesce();
      polling = 0;
      wait (!poller_running);
      check(status_polls > 10, $sformatf("only %0d reads of ANGLE_STATUS during the loads in flight", status_polls));
      image = model.angle_images.size() - 1;
      check(image == angles, $sformatf("%0d angle images loaded in flight, expected %0d", image, angles));
      angle_status(active, ready, swaps, raw);
      check(active && !ready && swaps == int'(model.angle_known_swaps[7:0]), $sformatf(
            "after the loads in flight: ANGLE_STATUS %08h, expected ACTIVE_VALID 1, SHADOW_READY 0, SWAPS %0d", raw,
            model.angle_known_swaps[7:0]));
      check(model.angle_known == image, $sformatf("the last point used image %0d, not the last one loaded (%0d)",
                                                  model.angle_known, image));
      cancelled = image - (swaps - 1);
      $display("xyz_swap: %0d images loaded in flight over %0d points, %0d swaps, %0d cancelled in the shadow", angles,
               points, swaps - 1, cancelled);
      check(cancelled > 0, "xyz_swap: no load cancelled a ready shadow");
      check(swaps > 2, $sformatf("xyz_swap: only %0d swaps among the loads in flight", swaps - 1));

      // SHORT and MISALIGNED descriptors cancel a ready shadow and leave the active table
      for (int round = 0; round < 2; round++) begin
        string what;
        what = (round == 0) ? "SHORT angle descriptor" : "MISALIGNED angle descriptor";
        image = model.angle_known;
        swaps = int'(model.angle_known_swaps[7:0]);
        t = random_angles();
        load_angle(t);
        loaded = model.angle_images.size();
        expect_angle_status(1, 1, swaps, {what, ": table loaded before it"});
        t = random_angles();
        if (round == 0) fw.post_angle(t, ANGLE_IMAGE_BYTES - 4 * rng.range(64, 1));
        else fw.post_angle(t, ANGLE_IMAGE_BYTES, 4 * rng.range(3, 1));
        quiesce();
        check(model.angle_images.size() == loaded, $sformatf("%s: %0d images, expected %0d", what,
                                                            model.angle_images.size(), loaded));
        expect_angle_status(1, 0, swaps, {what, ": after its write-back"});
        xyz_points(2);
        expect_angle_status(1, 0, swaps, {what, ": points after it"});
        expect_image_in_use(image, swaps, what);
      end

      // and a good load after them is used
      image = model.angle_images.size();
      swaps = int'(model.angle_known_swaps[7:0]);
      t = random_angles();
      load_angle(t);
      expect_angle_status(1, 1, swaps, "load after the failed descriptors");
      xyz_points(1);
      expect_angle_status(1, 0, (swaps + 1) % 256, "load after the failed descriptors, in use");
      expect_image_in_use(image, (swaps + 1) % 256, "load after the failed descriptors");

      // an AXI error on the image halts the ring, cancels the ready shadow, and after ERR_CLEAR the
      // descriptor runs again
      t = random_angles();
      load_angle(t);
      image = model.angle_images.size() - 1;
      swaps = int'(model.angle_known_swaps[7:0]);
      bad = fw.next_buf;
      axi.err_lo.push_back(bad);
      axi.err_hi.push_back(bad + ANGLE_IMAGE_BYTES - 1);
      axi.err_resp = rng.range(1, 0) ? 2'b10 : 2'b11;
      t = random_angles();
      fw.post_angle(t);
      check(fw.last_angle == bad, $sformatf("angle image placed at 0x%08h, not at 0x%08h", fw.last_angle, bad));
      wait_halted("AXI error on an angle image");
      cycles(100);
      expect_reg(REG_DMA_ERR_ADDR, bad, '1, "after the error on the angle image");
      expect_reg(REG_INT_STATUS, 1 << IRQ_AXI_ERR, 1 << IRQ_AXI_ERR, "after the error on the angle image");
      expect_angle_status(1, 0, swaps, "AXI error on the image");
      check(model.angle_images.size() == image + 1, "an image with an AXI error counted as loaded");
      axi.err_lo.delete();
      axi.err_hi.delete();
      write(REG_INT_STATUS, 1 << IRQ_AXI_ERR);
      write(REG_CTRL, 32'h4);
      wait_images(image + 2, "angle descriptor run again after ERR_CLEAR");
      expect_reg(REG_DMA_STATUS, 0, 1, "after ERR_CLEAR");
      expect_angle_status(1, 1, swaps, "angle descriptor run again after ERR_CLEAR");
      xyz_points(2);
      expect_angle_status(1, 0, (swaps + 1) % 256, "image after ERR_CLEAR in use");
      expect_image_in_use(image + 1, (swaps + 1) % 256, "image after ERR_CLEAR");

      check_counters();
      check(sb.angle_points > 0 && sb.long_records_checked > 0, "xyz_swap: no point checked against an angle image");
    endtask

    // resets of the transform

    longint scan_jump_cycle = -1;

    // The scan angle jumps by a quarter turn or more in cycle c0, the first cycle out of reset.
    task scan_jump_at(longint c0);
      bit [15:0] jump = 16'h4000 + 16'(rng.range(32767, 0));
      scan_jump_cycle = c0;
      fork
        begin
          while (vif.cycle < c0 - 1) @(posedge vif.clk);
          plant.scanner.set_angle(plant.scanner.angle() + jump);
        end
      join_none
    endtask

    // A reset of len cycles from the next cycle on. The access is set up in cycle 0, where the scan angle
    // jumps too, and the pending shots are dropped.
    task xyz_reset_at(int len, bit write, bit [11:0] addr, bit [31:0] data, output apb_done_t done);
      longint a;
      longint c0;
      int id;
      a = vif.cycle + 1;
      c0 = a + len + RESET_LATENCY;
      scan_jump_at(c0);
      reset_begin(len);
      stream.clear();
      id = apb_at(write, addr, data, c0);
      reset_end();
      check(out_of_reset_cycle == c0, $sformatf("reset out in cycle %0d, planned %0d", out_of_reset_cycle, c0));
      apb_wait(id, done);
      check(done.cycle == c0 + 1 && !done.err, $sformatf(
            "access to 0x%03h set up in cycle 0: completed in cycle %0d, PSLVERR %0d", addr, done.cycle - c0,
            done.err));
    endtask

    // ring, calibration table and configuration after a reset, XYZ_CFG left as it is
    task xyz_reset_bring_up();
      scene_surfaces(1, 3, 3.0, 15.0);
      wait_init();
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(8, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
    endtask

    // after a reset: NO_ANGLE until a load, and then the load in use
    task xyz_after_reset(string what);
      int no_angle_before;
      lrp_angle_table t;
      expect_angle_status(0, 0, 0, what);
      no_angle_before = sb.no_angle_points;
      xyz_points(2);
      check(sb.no_angle_points == no_angle_before + 2, $sformatf("%s: %0d of 2 points under NO_ANGLE", what,
                                                                sb.no_angle_points - no_angle_before));
      expect_angle_status(0, 0, 0, {what, ", points without a table"});
      t = random_angles();
      load_angle(t);
      expect_angle_status(0, 1, 0, {what, ", table loaded"});
      xyz_points(2);
      expect_angle_status(1, 0, 1, {what, ", table in use"});
      expect_image_in_use(0, 1, what);
    endtask

    // the first record burst of a point with long records
    task wait_record_burst(longint limit);
      bit seen;
      seen = 0;
      while (!seen && vif.cycle < limit) begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready)
          foreach (model.claim_q[i])
          if (vif.awaddr >= model.claim_q[i].buf_addr &&
              vif.awaddr < model.claim_q[i].buf_addr + LONG_POINT_REC_BYTES)
            seen = 1;
      end
      check(seen, "no record burst before the planned reset");
    endtask

    task t_xyz_reset();
      lrp_angle_table t;
      apb_done_t done;
      bit [31:0] image_addr;
      int started;
      lrp_rng reset_rng = new("one_cycle_reset");
      longint markers;
      max_cycles = 2500000;
      reset();
      xyz_swap_bring_up(16);
      expect_angle_status(0, 0, 0, "after the first reset");
      xyz_after_reset("after the first reset");

      // reset while a point with long records goes through the transform, ANGLE_STATUS read in cycle 0
      post_points(3);
      arm();
      sync_shot();
      plant_shots(3 * 8, 0);
      wait_markers(1 + 8 + 2);
      wait_record_burst(vif.cycle + 200000);
      cycles(rng.range(40, 0));
      xyz_reset_at(rng.range(4, 2), 0, REG_ANGLE_STATUS, 0, done);
      check(done.rdata == 0, $sformatf("ANGLE_STATUS %08h in cycle 0 after a reset in traffic", done.rdata));
      xyz_reset_bring_up();
      expect_reg(REG_XYZ_CFG, 0, '1, "after a reset in traffic");
      xyz_config(1);
      xyz_after_reset("after a reset in traffic");

      // the same with a reset of one cycle at the pin
      post_points(3);
      arm();
      markers = stream.sent_markers;
      sync_shot();
      plant_shots(3 * 8, 0);
      wait_markers(markers + 1 + 8 + 2);
      wait_record_burst(vif.cycle + 200000);
      cycles(reset_rng.range(40, 0));
      xyz_reset_at(1, 0, REG_ANGLE_STATUS, 0, done);
      check(done.rdata == 0, $sformatf("ANGLE_STATUS %08h in cycle 0 after a one-cycle reset in traffic", done.rdata));
      xyz_reset_bring_up();
      expect_reg(REG_XYZ_CFG, 0, '1, "after a one-cycle reset in traffic");
      xyz_config(1);
      xyz_after_reset("after a one-cycle reset in traffic");

      // reset in the middle of an angle load, XYZ_CFG written in cycle 0
      t = random_angles();
      load_angle(t);
      expect_angle_status(1, 1, 1, "table waiting before the load cut by the reset");
      image_addr = fw.next_buf;
      axi.hold_lo.push_back(image_addr + ANGLE_IMAGE_BYTES / 2);
      axi.hold_hi.push_back(image_addr + ANGLE_IMAGE_BYTES - 1);
      axi.hold_hit = 0;
      started = model.angle_start_cycle.size();
      t = random_angles();
      fw.post_angle(t);
      while (!axi.hold_hit && vif.cycle < max_cycles - 1000) @(posedge vif.clk);
      check(model.angle_start_cycle.size() == started + 1 && model.angle_images.size() == 2,
            "the angle load did not start, or completed before the reset");
      cycles(rng.range(20, 0));
      xyz_reset_at(rng.range(20, 2), 1, REG_XYZ_CFG, 1, done);
      axi.hold_lo.delete();
      axi.hold_hi.delete();
      expect_reg(REG_XYZ_CFG, 1, '1, "written in cycle 0 after a reset in a load");
      xyz_reset_bring_up();
      xyz_after_reset("after a reset in an angle load");

      // a reset of one cycle while idle, with XYZ_CFG read in cycle 0, then the block works on
      xyz_reset_at(1, 0, REG_XYZ_CFG, 0, done);
      check(done.rdata == 0, $sformatf("XYZ_CFG %08h in cycle 0 after reset", done.rdata));
      xyz_reset_bring_up();
      xyz_config(1);
      xyz_after_reset("after an idle reset");
      check_counters();
    endtask
