    // coordinate accuracy of the transform

    // scan angle of the points taken with the scanner at rest
    localparam bit [15:0] XYZ_ACC_REST = 16'h2a5c;

    // Rows 0 to 31 pair elevations on and beside the quadrant edges and the poles with offsets that put the azimuth
    // on and beside the axes and quadrant edges at rest, in two pairings. The other rows are random.
    function lrp_angle_table xyz_acc_table(int turn);
      lrp_angle_table t;
      int elevation[16] = '{16384, -16384, 8192, -8192, 24576, -24576, -32768, 32767, 0, 8191, -8193, 16383, 16385,
                            -16385, 1, -1};
      int azimuth[16] = '{0, 16384, 32768, 49152, 8192, 24576, 40960, 57344, 1, 16383, 32769, 49151, 8191, 24577,
                          65535, 57343};
      t = new();
      for (int c = 0; c < 64; c++) begin
        int k = (c % 16 + (c / 16) * (5 + 2 * turn)) % 16;
        if (c < 32) t.set_row(c, 16'(elevation[c%16]), 16'(azimuth[k]) - XYZ_ACC_REST);
        else begin
          bit [15:0] elevation_word = 16'(rng.u32());
          t.set_row(c, elevation_word, 16'(rng.u32()));
        end
      end
      return t;
    endfunction

    task xyz_acc_zoom_point(zoom_plan_t z);
      longint m0;
      m0 = stream.sent_markers;
      zoom_apply_plan(z);
      post_points(1);
      arm();
      zoom_sync_shot();
      zoom_plant_shots(z.shots);
      wait_markers(m0 + 2);
      write(REG_CTRL, 0);
      wait_stream_idle();
    endtask

    function void xyz_acc_put_table(int fd, int swaps, lrp_angle_table t);
      $fwrite(fd, "table %0d", swaps);
      for (int c = 0; c < 64; c++) $fwrite(fd, " %0d %0d", $signed(t.eps[c]), $signed(t.delta[c]));
      $fwrite(fd, "\n");
    endfunction

    // a point's long records as written to memory
    function void xyz_acc_put_point(int fd, dv_point p);
      bit [31:0] a;
      $fwrite(fd, "point %0d\n", p.num);
      for (int ch = 0; ch < 64; ch++) begin
        a = p.buf_addr + 128 * ch;
        $fwrite(fd, "rec %0d %0d %0d", ch, {mem.read8(a + 5), mem.read8(a + 4)}, mem.read8(a + 7) & 7);
        for (int e = 0; e < 4; e++) $fwrite(fd, " %0d", $signed(mem.read32(a + 16 + 12 * e)));
        for (int e = 0; e < 4; e++)
        $fwrite(fd, " %0d %0d %0d %0d", $signed(mem.read32(a + 64 + 16 * e)), $signed(mem.read32(a + 68 + 16 * e)),
                $signed(mem.read32(a + 72 + 16 * e)), mem.read32(a + 76 + 16 * e));
        $fwrite(fd, "\n");
      end
      $fwrite(fd, "end\n");
    endfunction

    task t_xyz_accuracy(string test);
      lrp_angle_table tables[2];
      zoom_plan_t plan[$];
      zoom_plan_t z;
      string dir;
      string path;
      int seed;
      int fd;
      int rest_points = 2;
      int moving_points = 3;
      int total;
      longint reverse;
      bit [15:0] start;
      bit [15:0] close;
      int up = 0;
      int down = 0;
      max_cycles = 4000000;
      if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
      check($value$plusargs("seed=%d", seed), "no +seed on the command line");
      path = $sformatf("%s/%s.%0d.xyz", dir, test, seed);
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));

      reset();
      plant.start_scanner(vif);
      plant.scanner.set_angle(XYZ_ACC_REST);
      plant.scanner.set_step(0.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      xyz_config(1);
      tables[0] = xyz_acc_table(0);
      load_angle(tables[0]);
      expect_reg(REG_ANGLE_STATUS, 32'h0000_0002, 32'h0000_ff03, "after the first load");

      // scanner at rest, ranges to 290 m
      zoom_spread_scene(10.0, 290.0, 12.0, 0.5, 4.0, 0.002);
      post_points(rest_points);
      run_points(rest_points, 32);
      quiesce(400000);

      // Moving through zero with a jittered rate of about 4,000 LSB a point, so that one point has its two samples
      // on both sides of zero.
      plant.scanner.set_angle(16'(-6000));
      plant.scanner.set_step(0.1);
      plant.scanner.set_jitter(0.2, 500);
      zoom_spread_scene(10.0, 290.0, 12.0, 0.5, 4.0, 0.002);
      post_points(moving_points);
      run_points(moving_points, 32);
      quiesce(400000);

      // zoom points to 590 m with a second table, scanning back through zero
      tables[1] = xyz_acc_table(1);
      load_angle(tables[1]);
      zoom_config(1, 8, 4);
      zoom_gate(24, 2047);
      shot_rate(200.0);
      zoom_start_watch();
      plant.scanner.set_jitter(0.0);
      z = zoom_plan(32, 0, 0, 0, 8, 4, 24);
      z.taps = '{0, 0, 0, 1, 0, 0, 0, 0};
      plan.push_back(z);
      z = zoom_plan(64, 0, 0, 0, 12, 3, 0);
      plan.push_back(z);
      z = zoom_plan(48, 1, 0, 0, 8, 2, 24, 1900);
      z.taps = '{0, 0, 3, 5, 3, 0, 0, 0};
      plan.push_back(z);
      foreach (plan[i]) begin
        if (plan[i].mode) zoom_spread_scene(20.0, 590.0, 12.0, 0.05, 3.0, 0.0005, 1);
        else zoom_spread_scene(20.0, 590.0, 12.0, 0.5, 4.0, 0.0005);
        plant.first_photon = plan[i].mode;
        // the first point turns back within it, and the second scans down through zero after its guard marker
        if (i == 0) begin
          plant.scanner.set_angle(16'd3000);
          plant.scanner.set_step(0.02);
          reverse = vif.cycle + 40000;
          plant.scanner.reverse_at(reverse);
        end
        if (i == 1) plant.scanner.set_angle(16'd1700);
        xyz_acc_zoom_point(plan[i]);
      end
      quiesce(400000);
      check_counters(0);

      total = rest_points + moving_points + plan.size();
      check(sb.points_checked == total, $sformatf("%0d points checked, expected %0d", sb.points_checked, total));
      check(plant.scanner.wraps >= 2, $sformatf("the scan angle wrapped %0d times, expected twice",
                                                plant.scanner.wraps));
      check(vif.cycle > reverse, "the scanner never turned back");
      foreach (model.points[i]) begin
        start = model.points[i].scan_start;
        close = model.points[i].scan_close;
        if (close != start && close - start < 16'h8000 && close < start) up++;
        if (close != start && close - start >= 16'h8000 && close > start) down++;
      end
      check(up > 0 && down > 0, $sformatf("%0d points scanned up and %0d down through zero, expected one each", up,
                                          down));
      expect_reg(REG_ANGLE_STATUS, 32'h0000_0201, 32'h0000_ff03, "after the second table");
      if (model.points.size() != total) return;

      fd = $fopen(path, "w");
      check(fd != 0, $sformatf("cannot open %s", path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_xyz 1\n");
      foreach (tables[i]) xyz_acc_put_table(fd, i + 1, tables[i]);
      foreach (model.points[i]) begin
        if (model.points[i].state != PT_DONE) continue;
        xyz_acc_put_point(fd, model.points[i]);
      end
      $fclose(fd);
      $display("%s: %0d points written to %s, %0d across zero upwards and %0d downwards, %0d wraps", test, total,
               path, up, down, plant.scanner.wraps);
    endtask
