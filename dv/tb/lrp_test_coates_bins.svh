    // Coates-corrected bins at the lane outputs against the double-precision estimate

    // The lane monitor (lrp_pileup_mon.sv) writes every corrected bin to NAME.SEED.lanes and the points go to
    // NAME.SEED.dump with their raw histograms. The post-check of the test compares the two.
    localparam int COATES_BINS_POINTS = 6;

    task t_coates_bins(string test);
      int shots[COATES_BINS_POINTS] = '{32, 64, 128, 256, 48, 200};
      real ambient[COATES_BINS_POINTS] = '{0.004, 0.002, 0.006, 0.001, 0.003, 0.0015};
      int floors[COATES_BINS_POINTS] = '{4, 1, 8, 0, 16, 2};
      int gate_lo[COATES_BINS_POINTS] = '{0, 24, 0, 24, 64, 0};
      string dir;
      string dump_path;
      string lanes_path;
      int fd;
      int seed;
      max_cycles = 3000000;
      if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
      check($value$plusargs("seed=%d", seed), "no +seed on the command line");
      dump_path = $sformatf("%s/%s.%0d.dump", dir, test, seed);
      lanes_path = $sformatf("%s/%s.%0d.lanes", dir, test, seed);
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));

      reset();
      plant.first_photon = 1;
      bring_up(frame(32, 4, 1, 1) | (1 << 13), gate_reg(0, 1023));
      lane_bins_channels = 0;
      lane_bins_fd = $fopen(lanes_path, "w");
      check(lane_bins_fd != 0, $sformatf("cannot open the lane file %s", lanes_path));

      // bright sun at several SHOTS, floors and gates, 1 to 4 surfaces per channel
      for (int i = 0; i < COATES_BINS_POINTS; i++) begin
        accuracy_point_t a;
        a.shots = shots[i];
        a.coates = 1;
        a.echoes = 4;
        a.gate_lo = gate_lo[i];
        a.gate_hi = 1023;
        a.taps = '{0, 1, 2, 4, 2, 1, 0, 0};
        a.k = 80;
        a.pulse_width = 2;
        a.window = 2;
        a.ns_floor = floors[i];
        a.ambient_per_ns = ambient[i];
        a.photons_min = 0.03;
        a.photons_max = 1.5;
        accuracy_scene(a);
        accuracy_write_cfg(a);
        post_points(1, 1);
        run_points(1, a.shots);
      end
      quiesce(400000);
      if (lane_bins_fd != 0) $fclose(lane_bins_fd);
      lane_bins_fd = 0;
      check_counters(0);
      check(sb.points_checked == COATES_BINS_POINTS && sb.dumps_checked == COATES_BINS_POINTS, $sformatf(
            "%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked,
            COATES_BINS_POINTS));
      check(lane_bins_channels == 64 * COATES_BINS_POINTS, $sformatf(
            "the lane monitor wrote %0d channels, expected %0d (lrp_pileup_mon.sv must be built in)",
            lane_bins_channels, 64 * COATES_BINS_POINTS));

      fd = $fopen(dump_path, "w");
      check(fd != 0, $sformatf("cannot open the dump file %s", dump_path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        check(p.state == PT_DONE && p.cfg.dump && p.cfg.pileup && p.cfg.mode, $sformatf(
              "point %0d not written back as a COATES dump point", p.num));
        if (p.state == PT_DONE) accuracy_put_point(fd, p);
      end
      $fclose(fd);
      $display("coates_bins: %0d points, %0d channels from the lanes in %s, histograms in %s", COATES_BINS_POINTS,
               lane_bins_channels, lanes_path, dump_path);
    endtask
