    // factory run and coded points with the Cartesian transform

    localparam int XYZ_FACTORY_SHOTS = 32;
    // 80 shots end the run at the third point of 32
    localparam int XYZ_FACTORY_CAL_SHOTS = 80;
    localparam int XYZ_FACTORY_POINTS = 3;
    localparam int XYZ_FACTORY_ZOOM_SHOTS = 24;

    typedef struct {
      string what;
      int shots;
      bit factory;
      bit first_photon;
      bit local_thr;
      bit zoom;
      // the marker that starts the point, in the marker log of its kind
      int start;
    } xyz_factory_point_t;

    xyz_factory_point_t xyz_factory_plan[$];

    // scenes

    function lrp_xyz_model_pkg::lrp_angle_table xyz_factory_table(lrp_rng scene);
      lrp_xyz_model_pkg::lrp_angle_table t;
      t = new();
      for (int c = 0; c < 64; c++) t.set_word(c, scene.u32());
      // straight up and down, and an azimuth on a quadrant edge
      t.eps[9] = 16'h4000;
      t.eps[41] = 16'hc000;
      t.delta[22] = 16'h4000;
      return t;
    endfunction

    // every receive channel sees the fixture at one range
    function void xyz_factory_fixture(lrp_rng scene, real fixture_ns);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = fixture_ns;
        plant.surf_photons[ch][0] = 6.0 + 4.0 * scene.uniform();
        plant.n_surf[ch] = 1;
        plant.ambient_per_ns[ch] = 0.001;
      end
    endfunction

    function void xyz_factory_scene(lrp_rng scene, real photons_lo, real photons_hi, real ambient);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        int n = scene.range(3, 1);
        real r = 8.0 + 20.0 * scene.uniform();
        for (int s = 0; s < n; s++) begin
          plant.add_surface(ch, r, photons_lo + (photons_hi - photons_lo) * scene.uniform());
          r = r + 12.0 + 50.0 * scene.uniform();
        end
        plant.ambient_per_ns[ch] = ambient * (0.5 + scene.uniform());
      end
    endfunction

    // three surfaces from 20 to 560 m, the last beyond the range of a point without zoom
    function void xyz_factory_zoom_scene(lrp_rng scene);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.add_surface(ch, 20.0 + 120.0 * scene.uniform(), 2.0 + 4.0 * scene.uniform());
        plant.add_surface(ch, 180.0 + 120.0 * scene.uniform(), 2.0 + 4.0 * scene.uniform());
        plant.add_surface(ch, 400.0 + 160.0 * scene.uniform(), 3.0 + 3.0 * scene.uniform());
        plant.ambient_per_ns[ch] = 0.0005 * (0.5 + scene.uniform());
      end
    endfunction

    // points

    // n points without zoom in one arming, each noted with the marker that starts it
    task xyz_factory_run(int n, int shots, bit factory, bit first_photon, bit local_thr, string what);
      int base = xyz_markers.size();
      for (int i = 0; i < n; i++) begin
        xyz_factory_point_t q;
        q.what = what;
        q.shots = shots;
        q.factory = factory;
        q.first_photon = first_photon;
        q.local_thr = local_thr;
        q.zoom = 0;
        q.start = base + i * shots;
        xyz_factory_plan.push_back(q);
      end
      write(REG_DET_CFG, 32'h0000_2250 | (local_thr ? DET_CFG_LOCAL : 0));
      post_points(n);
      run_points(n, shots);
      if (coded) code_wait_idle();
      quiesce(300000);
    endtask

    task xyz_factory_zoom(int shots);
      xyz_factory_point_t q;
      longint m0;
      q.what = "zoom";
      q.shots = shots;
      q.factory = 0;
      q.first_photon = 0;
      q.local_thr = 1;
      q.zoom = 1;
      plant.first_photon = 0;
      write(REG_FRAME_CFG, frame(shots, 4));
      zoom_config(1, 8, 4);
      zoom_gate(24, 2047);
      write(REG_DET_CFG, 32'h0000_2250 | DET_CFG_LOCAL);
      shot_rate(200.0);
      zoom_start_watch();
      q.start = zoom_markers.size();
      xyz_factory_plan.push_back(q);
      post_points(1);
      m0 = stream.sent_markers;
      arm();
      zoom_sync_shot();
      repeat (shots) begin
        new_coded_shot();
        zoom_queued.push_back(stream.shots[$]);
      end
      wait_markers(m0 + 2);
      write(REG_CTRL, 0);
      wait_stream_idle();
      code_wait_idle();
      quiesce(300000);
    endtask

    // the scan angle of a point from the markers logged at the port
    function bit xyz_factory_alpha(xyz_factory_point_t q, output bit [15:0] alpha);
      bit [15:0] a_start;
      bit [15:0] a_close;
      if (!q.zoom) begin
        if (q.start + q.shots >= xyz_markers.size()) return 0;
        a_start = xyz_angle(xyz_markers[q.start]);
        a_close = xyz_angle(xyz_markers[q.start+q.shots]);
      end else begin
        zoom_plan_t z;
        int m;
        z = zoom_plan(q.shots, 0, 0, 0, 8, 4, 24);
        z.first = q.start;
        m = zoom_guard_shot(z);
        if (m < 0) return 0;
        a_close = xyz_angle(zoom_markers[z.first+q.shots]);
        a_start = (m > q.shots) ? a_close : xyz_angle(zoom_markers[z.first+m]);
      end
      alpha = xyz_alpha(a_start, a_close);
      return 1;
    endfunction

    task t_xyz_factory_code();
      lrp_rng scene = new("xyz_factory_code");
      lrp_xyz_model_pkg::lrp_angle_table t;
      real fixture_ns;
      real step;
      int temp_code;
      int k;
      int span[2];
      bit [7:0] seed[2];
      int coords = 0;
      int factory_flags = 0;
      int echoes[string];
      max_cycles = 2500000;
      xyz_factory_plan.delete();
      reset();

      // fixture, temperature and breakpoint
      fixture_ns = 80.0 + 120.0 * scene.uniform();
      xyz_factory_fixture(scene, fixture_ns);
      temp_code = scene.range(13 * 256, 2 * 256);
      plant.temp_c = real'(temp_code) / 4095.0 * 165.0 - 40.0;
      bring_up(frame(XYZ_FACTORY_SHOTS, 4), gate_reg(24, 1023));
      k = (temp.code + 128) >> 8;
      if (k > 15) k = 15;

      // scanner, angle table and transform
      plant.start_scanner(vif);
      plant.scanner.set_angle(16'(scene.u32()));
      step = (scene.range(1, 0) ? 1.0 : -1.0) * (0.03 + 0.04 * scene.uniform());
      plant.scanner.set_step(step);
      xyz_start_watch();
      t = xyz_factory_table(scene);
      xyz_load(t);
      xyz_enable(1);

      // factory run
      write(REG_CAL_TARGET, int'(fixture_ns / TDC_LSB_NS + 0.5));
      write(REG_CAL_SHOTS, XYZ_FACTORY_CAL_SHOTS);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      xyz_factory_run(XYZ_FACTORY_POINTS, XYZ_FACTORY_SHOTS, 1, 0, 0, "factory");
      check_counters();
      check(model.int_must[IRQ_CAL_DONE] && !model.int_must[IRQ_CAL_ERR],
            "xyz_factory_code: the factory run never ended, or ended in error");
      check(model.fact_k == k, $sformatf("model: factory breakpoint %0d, temperature code %0d gives %0d", model.fact_k,
                                         temp.code, k));
      check(model.fact_n == XYZ_FACTORY_POINTS, $sformatf("model: %0d factory points with a reference, expected %0d",
                                                          model.fact_n, XYZ_FACTORY_POINTS));
      check(model.fact_fail == 0, $sformatf("model: channels %017h not written, with a fixture in every channel",
                                            model.fact_fail));
      expect_reg(REG_CAL_STATUS, 32'h0, 32'h5, "after the factory run");
      factory_results("after a factory run with the transform on");

      // coded points, multi-event with and without the local threshold
      for (int i = 0; i < 2; i++) begin
        span[i] = scene.range(7, 3);
        seed[i] = 8'(scene.u32());
      end
      code_write(code_value(1, span[0], seed[0]));
      coded = 1;
      // the scan angle passes zero about 30,000 cycles on, within the first coded point
      plant.scanner.set_angle(16'(longint'(-step * 30000.0)));
      xyz_factory_scene(scene, 0.5, 8.0, 0.004);
      xyz_factory_run(2, XYZ_FACTORY_SHOTS, 0, 0, 0, "multi-event");
      xyz_factory_scene(scene, 0.5, 8.0, 0.008);
      xyz_factory_run(2, XYZ_FACTORY_SHOTS, 0, 0, 1, "multi-event local");

      // coded points, first photon with Coates
      code_write(code_value(1, span[1], seed[1]));
      plant.first_photon = 1;
      write(REG_FRAME_CFG, frame(48, 4, 1) | (1 << 13));
      xyz_factory_scene(scene, 0.05, 1.5, 0.003);
      xyz_factory_run(2, 48, 0, 1, 1, "first-photon Coates");

      // coded zoom point
      xyz_factory_zoom_scene(scene);
      xyz_factory_zoom(XYZ_FACTORY_ZOOM_SHOTS);
      check_counters(0);

      // every point against the plan and the markers
      check(sb.points_checked == xyz_factory_plan.size(), $sformatf("%0d points delivered, expected %0d",
                                                                   sb.points_checked, xyz_factory_plan.size()));
      check(model.points.size() == xyz_factory_plan.size(), $sformatf("model closed %0d points, expected %0d",
                                                                       model.points.size(), xyz_factory_plan.size()));
      for (int i = 0; i < xyz_factory_plan.size() && i < model.points.size(); i++) begin
        xyz_factory_point_t q = xyz_factory_plan[i];
        dv_point p = model.points[i];
        bit [15:0] alpha;
        int bad_flags = 0;
        check(p.cfg.xyz && p.factory == q.factory && p.cfg.mode == q.first_photon && p.cfg.pileup == q.first_photon &&
              p.local_thr == q.local_thr && p.zoom == q.zoom && p.cfg.shots == q.shots, $sformatf(
              "model: point %0d (%s) latched ENABLE %0d, factory %0d, MODE %0d, PILEUP %0d, LOCAL %0d, zoom %0d, %s",
              i, q.what, p.cfg.xyz, p.factory, p.cfg.mode, p.cfg.pileup, p.local_thr, p.zoom,
              $sformatf("SHOTS %0d", p.cfg.shots)));
        if (!xyz_factory_alpha(q, alpha)) begin
          fail($sformatf("xyz_factory_code: the markers of point %0d (%s) were not all seen", i, q.what));
          continue;
        end
        check(p.alpha == alpha, $sformatf("model: point %0d (%s) has scan angle %04h, the markers give %04h", i,
                                          q.what, p.alpha, alpha));
        if (q.zoom) begin
          zoom_plan_t z;
          z = zoom_plan(q.shots, 0, 0, 0, 8, 4, 24);
          z.first = q.start;
          check(p.n_fine == zoom_fine_shots(z) && p.n_fine > 0, $sformatf(
                "xyz_factory_code: zoom point %0d has N_f = %0d in the model, %0d by its markers", i, p.n_fine,
                zoom_fine_shots(z)));
        end
        coords += xyz_check_point(p, t, alpha, 1, {"xyz_factory_code ", q.what});
        if (p.state != PT_DONE) continue;
        for (int ch = 0; ch < 64; ch++) begin
          bit [31:0] head;
          head = xyz_word(p, ch, 4);
          if (head[12] != q.factory || head[15]) bad_flags++;
          if (head[12]) factory_flags++;
        end
        check(bad_flags == 0, $sformatf(
              "xyz_factory_code: point %0d (%s): %0d records with NO_ANGLE or with FACTORY other than %0d", i, q.what,
              bad_flags, q.factory));
        if (!echoes.exists(q.what)) echoes[q.what] = 0;
        echoes[q.what] += xyz_echoes(p);
      end

      // tallies
      expect_reg(REG_ANGLE_STATUS, 32'h0000_0101, '1, "at the end");
      check(sb.long_records_checked == 64 * xyz_factory_plan.size(), $sformatf(
            "xyz_factory_code: %0d long records checked, expected %0d", sb.long_records_checked,
            64 * xyz_factory_plan.size()));
      check(sb.angle_points == xyz_factory_plan.size() && sb.no_angle_points == 0, $sformatf(
            "xyz_factory_code: %0d points with the angle table and %0d under NO_ANGLE, expected %0d and 0",
            sb.angle_points, sb.no_angle_points, xyz_factory_plan.size()));
      check(factory_flags == 64 * XYZ_FACTORY_POINTS, $sformatf(
            "xyz_factory_code: %0d records with FACTORY, expected %0d", factory_flags, 64 * XYZ_FACTORY_POINTS));
      check(plant.scanner.wraps > 0, "xyz_factory_code: the scan angle never wrapped through zero");
      check(stream.late_fired == 0 && code.sent == code.answered, $sformatf(
            "xyz_factory_code: %0d code requests, %0d answered, %0d shots fired before their answer", code.sent,
            code.answered, stream.late_fired));
      foreach (echoes[what]) begin
        $display("xyz_factory_code: %s points, %0d echoes with coordinates", what, echoes[what]);
        check(echoes[what] >= 64, $sformatf("xyz_factory_code: only %0d echoes in the %s points", echoes[what], what));
      end
      $display("xyz_factory_code: breakpoint %0d at temperature code %0d, fixture %0.2f ns, scan step %0.4f, %0d wraps",
               k, temp.code, fixture_ns, step, plant.scanner.wraps);
      $display("xyz_factory_code: CODE_CFG SPAN %0d SEED %0d, then SPAN %0d SEED %0d", span[0], seed[0], span[1],
               seed[1]);
      $display("xyz_factory_code: %0d points, %0d long records, %0d coordinates against the records' own ranges",
               xyz_factory_plan.size(), sb.long_records_checked, coords);
      $display("xyz_factory_code: %0d scene draws", scene.count());
    endtask
