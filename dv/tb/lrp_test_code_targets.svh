    // factory run under the coincidence filter

    // channels with a strong lone return, the last of them without the common surface
    int factory_lone[] = '{10, 30, 40};

    task t_coinc_factory();
      bit [31:0] d;
      int moved = 0;
      max_cycles = 2500000;
      reset();
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.surf_ns[ch][0] = 100.0;
        plant.surf_photons[ch][0] = 6.0;
        plant.n_surf[ch] = 1;
      end
      // No ambient light is sent, because its counts would form candidates that can support a lone return.
      // A lone return 30 ns before the common surface has no support from either neighbour, so the filter
      // removes it, while the factory sums must still take it as the strongest echo of its channel. It comes
      // first because the dead time caps the counts of a channel at one per shot.
      foreach (factory_lone[i]) begin
        int ch = factory_lone[i];
        int s = (ch == 40) ? 0 : 1;
        plant.surf_ns[ch][s] = 70.0;
        plant.surf_photons[ch][s] = 16.0;
        plant.n_surf[ch] = s + 1;
      end

      coinc_bring_up(32, 4);
      coinc_write(coinc_value(1, 1, 1, 1, 0, 0, 64));
      write(REG_CAL_TARGET, 1600);
      write(REG_CAL_SHOTS, 6 * 32);
      write(REG_INT_ENABLE, (1 << IRQ_CAL_DONE) | (1 << IRQ_CAL_ERR));
      write(REG_CAL_CTRL, 32'h0000_0341);
      post_points(8);
      arm();
      sync_shot();
      plant_shots(6 * 32);
      wait_markers(1 + 5 * 32 + 1);
      write(REG_CTRL, 0);
      wait_stream_idle();
      quiesce(200000);
      check_counters();
      check(sb.points_checked == 6, $sformatf("%0d points delivered, expected 6", sb.points_checked));
      check(model.int_must[IRQ_CAL_DONE], "the factory run never ended");
      check(model.fact_n == 6, $sformatf("model: %0d points with a reference, expected 6", model.fact_n));
      coinc_rules_all();
      factory_results("after a run with the filter on");

      // the model must show the lone returns removed from the records but taken by the run
      check(model.coinc_drops >= 6 * factory_lone.size(), $sformatf(
            "model: %0d candidates removed, expected at least %0d", model.coinc_drops, 6 * factory_lone.size()));
      foreach (model.points[i]) begin
        dv_point p = model.points[i];
        check(p.factory && p.cfg.coinc_en && p.cfg.coinc_drop, $sformatf(
              "model: point %0d is not a factory point with the filter on", i));
        foreach (factory_lone[j]) begin
          int ch = factory_lone[j];
          foreach (p.reported[ch][k])
          check(coinc_ns(p.reported[ch][k]) > 85.0, $sformatf(
                "model: point %0d channel %0d reports the lone return at %0.2f ns", i, ch,
                coinc_ns(p.reported[ch][k])));
        end
      end
      foreach (factory_lone[j]) begin
        int ch = factory_lone[j];
        int left = ch - 1;
        check(!model.fact_fail[ch], $sformatf("model: channel %0d failed the run", ch));
        // 30 ns is 7,680 in 1/16 LSB, and the neighbour differs by its own offset of at most 1.2 ns
        if (model.fact_offset[left] - model.fact_offset[ch] > 7000) moved++;
        $display("coinc_factory: channel %0d offset %0d, channel %0d offset %0d", ch, model.fact_offset[ch], left,
                 model.fact_offset[left]);
      end
      check(moved == factory_lone.size(), $sformatf("model: %0d of %0d lone channels averaged the lone return",
                                                    moved, factory_lone.size()));
      apb.read(REG_CAL_FAIL1, d);
      check(d[40-32] == 0, $sformatf("CAL_FAIL1 %08h: channel 40 has no echo after the filter but must be written",
                                     d));
    endtask
