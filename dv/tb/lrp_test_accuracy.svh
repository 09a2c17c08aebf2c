    // echo accuracy against the double-precision model

    // The records are checked against the reference model as in every test. The dump file written here is
    // compared with the double-precision model by the post-check of the test (dv/post/).
    localparam int ACCURACY_MULTI_POINTS = 8;
    localparam int ACCURACY_COATES_POINTS = 8;
    localparam real ACCURACY_RANGE_MIN_M = 9.0;
    localparam real ACCURACY_RANGE_MAX_M = 285.0;
    localparam real ACCURACY_SPACING_M = 6.0;

    typedef struct {
      int shots;
      bit coates;
      int echoes;
      int gate_lo;
      int gate_hi;
      int taps[8];
      int k;
      int pulse_width;
      int window;
      int ns_floor;
      real ambient_per_ns;
      real photons_min;
      real photons_max;
    } accuracy_point_t;

    // 1 to 4 surfaces per channel, strengths spread evenly on a log scale, ambient light around the point's level
    function void accuracy_scene(accuracy_point_t a);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        int n = rng.range(4, 1);
        real r[$];
        while (r.size() < n) begin
          real x = ACCURACY_RANGE_MIN_M + (ACCURACY_RANGE_MAX_M - ACCURACY_RANGE_MIN_M) * rng.uniform();
          bit apart = 1;
          foreach (r[i]) if (x > r[i] - ACCURACY_SPACING_M && x < r[i] + ACCURACY_SPACING_M) apart = 0;
          if (apart) r.push_back(x);
        end
        r.sort();
        foreach (r[i])
        plant.add_surface(ch, r[i], a.photons_min * $pow(a.photons_max / a.photons_min, rng.uniform()));
        plant.ambient_per_ns[ch] = a.ambient_per_ns * (0.5 + rng.uniform());
      end
      plant.first_photon = a.coates;
    endfunction

    function accuracy_point_t accuracy_config(int index, bit coates);
      int tap_sets[4][8] = '{'{0, 0, 0, 1, 0, 0, 0, 0}, '{0, 1, 2, 4, 2, 1, 0, 0}, '{0, 0, 3, 5, 3, 0, 0, 0},
                             '{1, 2, 3, 4, 4, 3, 2, 1}};
      int gates[4][2] = '{'{24, 1023}, '{0, 1023}, '{64, 1000}, '{24, 959}};
      int k_values[3] = '{48, 80, 128};
      int multi_shots[4] = '{32, 64, 128, 256};
      real multi_ambient[4] = '{0.0005, 0.002, 0.006, 0.012};
      int coates_shots[6] = '{32, 64, 128, 256, 48, 200};
      real coates_ambient[6] = '{0.0005, 0.0015, 0.003, 0.005, 0.001, 0.004};
      int floors[6] = '{1, 4, 16, 2, 8, 1};
      accuracy_point_t a;
      a.coates = coates;
      a.echoes = (index % 3 == 2) ? rng.range(3, 2) : 4;
      a.gate_lo = gates[index % 4][0];
      a.gate_hi = gates[index % 4][1];
      a.taps = tap_sets[(index + coates) % 4];
      a.k = k_values[rng.range(2, 0)];
      a.pulse_width = rng.range(4, 1);
      a.window = rng.range(3, 1);
      if (coates) begin
        a.shots = coates_shots[index % 6];
        a.ns_floor = floors[index % 6];
        a.ambient_per_ns = coates_ambient[index % 6];
        a.photons_min = 0.03;
        a.photons_max = 1.5;
      end else begin
        a.shots = multi_shots[index % 4];
        a.ns_floor = 1;
        a.ambient_per_ns = multi_ambient[index % 4];
        a.photons_min = 0.05;
        a.photons_max = 4.0;
      end
      return a;
    endfunction

    task accuracy_write_cfg(accuracy_point_t a);
      bit [31:0] taps0 = 0;
      bit [31:0] taps1 = 0;
      for (int k = 0; k < 4; k++) begin
        taps0[8*k+:8] = 8'(a.taps[k]);
        taps1[8*k+:8] = 8'(a.taps[k+4]);
      end
      write(REG_FRAME_CFG, frame(a.shots, a.echoes, a.coates, 1) | (32'(a.coates) << 13));
      write(REG_FRAME_GATE, gate_reg(a.gate_lo, a.gate_hi));
      write(REG_DET_TAPS0, taps0);
      write(REG_DET_TAPS1, taps1);
      write(REG_DET_CFG, 32'(a.k) | (32'(a.pulse_width) << 8) | (32'(a.window) << 12));
      write(REG_PILEUP_CFG, a.ns_floor);
    endtask

    function string accuracy_dir(string path);
      for (int i = path.len() - 1; i >= 0; i--) if (path[i] == "/") return path.substr(0, i - 1);
      return ".";
    endfunction

    // one point in the dump file format of dv/numpy/README.rst, from the memory as written back
    function void accuracy_put_point(int fd, dv_point p, string extra = "");
      dv_cfg_t c = p.cfg;
      $fwrite(fd, "point %0d\n", p.num);
      $fwrite(fd, "cfg shots %0d mode %0d pileup %0d gate_lo %0d gate_hi %0d echoes %0d taps", c.shots, c.mode,
              c.pileup, c.gate_lo, c.gate_hi, c.echoes);
      foreach (c.taps[k]) $fwrite(fd, " %0d", c.taps[k]);
      $fwrite(fd, " k %0d pulse_width %0d window %0d ns_floor %0d local %0d\n", c.k, c.pulse_width, c.window,
              c.ns_floor, p.local_thr);
      for (int ch = 0; ch < 66; ch++) begin
        $fwrite(fd, "hist %0d", ch);
        for (int b = 0; b < 1024; b++) $fwrite(fd, " %08h", mem.read32(p.buf_addr + 4096 + 4096 * ch + 4 * b));
        $fwrite(fd, "\n");
      end
      for (int ch = 0; ch < 64; ch++) begin
        $fwrite(fd, "rec %0d %0d %0d %0d", ch, rec_u16(p, ch, 4), mem.read8(p.buf_addr + 64 * ch + 7) & 7,
                rec_u16(p, ch, 10));
        for (int e = 0; e < 4; e++)
        $fwrite(fd, " %0d %0d %0d", mem.read32(p.buf_addr + 64 * ch + 20 + 12 * e), rec_u16(p, ch, 24 + 12 * e),
                rec_u16(p, ch, 26 + 12 * e));
        $fwrite(fd, "\n");
      end
      $fwrite(fd, "%send\n", extra);
    endfunction

    task t_accuracy(string test, bit multi_only);
      accuracy_point_t plan[$];
      string path;
      string dir;
      int fd;
      int seed;
      int written = 0;
      max_cycles = 6000000;
      for (int i = 0; i < ACCURACY_MULTI_POINTS; i++) plan.push_back(accuracy_config(i, 0));
      if (!multi_only) for (int i = 0; i < ACCURACY_COATES_POINTS; i++) plan.push_back(accuracy_config(i, 1));

      // dump file from +dump, else NAME.SEED.dump in +out_dir or build/test
      if (!$value$plusargs("dump=%s", path)) begin
        if (!$value$plusargs("out_dir=%s", dir)) dir = "build/test";
        check($value$plusargs("seed=%d", seed), "no +seed on the command line");
        path = $sformatf("%s/%s.%0d.dump", dir, test, seed);
      end
      dir = accuracy_dir(path);
      check($system($sformatf("mkdir -p '%s'", dir)) == 0, $sformatf("cannot create the folder %s", dir));

      reset();
      bring_up(frame(32, 4, 0, 1), gate_reg(24, 1023));
      foreach (plan[i]) begin
        accuracy_scene(plan[i]);
        accuracy_write_cfg(plan[i]);
        post_points(1, 1);
        run_points(1, plan[i].shots);
      end
      quiesce(400000);
      check_counters(0);
      check(sb.points_checked == plan.size() && sb.dumps_checked == plan.size(),
            $sformatf("%0d points and %0d dumps checked, expected %0d", sb.points_checked, sb.dumps_checked,
                      plan.size()));
      check(model.points.size() == plan.size(), $sformatf("model has %0d points, expected %0d",
                                                          model.points.size(), plan.size()));
      if (model.points.size() != plan.size()) return;

      fd = $fopen(path, "w");
      check(fd != 0, $sformatf("cannot open the dump file %s", path));
      if (fd == 0) return;
      $fwrite(fd, "lrp_dump 1\n");
      foreach (plan[i]) begin
        dv_point p = model.points[i];
        accuracy_point_t a = plan[i];
        check(p.state == PT_DONE && p.cfg.dump, $sformatf("point %0d not written back as a dump point", p.num));
        check(p.cfg.shots == a.shots && p.cfg.mode == a.coates && p.cfg.pileup == a.coates &&
              p.cfg.echoes == a.echoes && p.cfg.k == a.k && p.cfg.ns_floor == a.ns_floor &&
              p.cfg.window == a.window && p.cfg.gate_lo == a.gate_lo,
              $sformatf("point %0d latched another configuration than the one written", p.num));
        if (p.state != PT_DONE) continue;
        accuracy_put_point(fd, p);
        written++;
      end
      $fclose(fd);
      $display("accuracy: %0d points (%0d MULTI_EVENT, %0d COATES) written to %s", written,
               ACCURACY_MULTI_POINTS, multi_only ? 0 : ACCURACY_COATES_POINTS, path);
    endtask
