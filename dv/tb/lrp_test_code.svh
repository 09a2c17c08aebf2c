    // shot code port

    localparam real CODE_ECHO_TOL_NS = 3.0;
    localparam int CODE_COUNTS_MIN = 200;
    localparam int CODE_BLOCK_BINS = 64;
    localparam int CODE_SPAN = 7;
    localparam bit [7:0] CODE_K_RESET = 8'h50;
    // a run takes the smallest K whose predicted chance of a false echo in a lit channel is below this
    localparam real CODE_FALSE_CHANCE = 0.01;

    string code_lights[] = '{"dark", "sunlight"};
    real code_ambient[] = '{0.0, 0.008};
    int code_shots[] = '{32, 256};

    function bit [31:0] code_value(bit enable, int span, bit [7:0] seed);
      return 32'(enable) | (32'(span) << 8) | (32'(seed) << 16);
    endfunction

    task code_write(bit [31:0] v);
      apb_done_t d;
      apb.transfer(1, REG_CODE_CFG, v, d);
      check(!d.err && code_cfg() == v, $sformatf("CODE_CFG %08h refused", v));
    endtask

    function void code_ask_all(bit [7:0] first);
      for (int i = 0; i < 256; i++) void'(code.ask(first + 8'(i)));
    endfunction

    task code_wait_idle(int limit = 20000);
      longint t0 = vif.cycle;
      while (!code.idle() && vif.cycle - t0 < limit) cycles(1);
      check(code.idle(), $sformatf("code port: %0d requests never transferred, %0d never answered", code.todo.size(),
                                   code.flight.size()));
    endtask

    task t_code_port();
      int spans[] = '{7, 1, 4, 2, 7, 6, 3, 5};
      int writes_inside = 0;
      longint unsigned asked = 0;
      max_cycles = 200000;
      code_port_on();
      reset();
      cycles(4);
      wait_init();
      expect_reg(REG_CODE_CFG, 32'h0000_0700, '1, "after reset");

      // every tag with ENABLE clear, then several seeds and spans, back to back and with gaps
      code_ask_all(8'($urandom));
      asked += 256;
      code_wait_idle();
      foreach (spans[i]) begin
        bit [7:0] seed = (i == 0) ? 8'h00 : 8'($urandom);
        code_write(code_value(1, spans[i], seed));
        code.gap_pct = (i % 2) ? 40 : 0;
        code_ask_all(8'($urandom));
        asked += 256;
        code_wait_idle();
      end
      code.gap_pct = 0;

      // a SPAN of 0 is refused and the value stays
      begin
        bit [31:0] keep = code_cfg();
        apb_done_t d;
        apb.transfer(1, REG_CODE_CFG, code_value(1, 0, 8'h5a), d);
        check(d.err, "CODE_CFG write with SPAN 0 accepted");
        expect_reg(REG_CODE_CFG, keep, '1, "after a refused write");
        code_ask_all(8'($urandom));
        asked += 256;
        code_wait_idle();
      end

      // writes while requests transfer in every cycle, so each write meets a request in its access cycle and the next
      for (int i = 0; i < 6; i++) begin
        apb_done_t d;
        bit [31:0] v = code_value(i % 3 != 2, $urandom_range(7, 1), 8'($urandom));
        code_ask_all(8'($urandom));
        asked += 256;
        cycles($urandom_range(120, 20));
        apb.transfer(1, REG_CODE_CFG, v, d);
        check(!d.err, $sformatf("CODE_CFG %08h refused", v));
        code_wait_idle();
        if (code.sent_at.exists(d.cycle) && code.sent_at.exists(d.cycle + 1)) writes_inside++;
      end

      $display("code_port: %0d requests, %0d answered, %0d CODE_CFG writes met back-to-back requests", code.sent,
               code.answered, writes_inside);
      check(code.sent == asked && code.answered == asked,
            $sformatf("code_port: %0d asked, %0d transferred, %0d answered", asked, code.sent, code.answered));
      check(writes_inside == 6, $sformatf("code_port: only %0d of 6 writes met the request stream", writes_inside));
    endtask

    // reset with code requests in flight and events on the lanes

    task t_code_reset();
      code_ask first;
      longint ready_cycle;
      longint unsigned lost0;
      max_cycles = 500000;
      code_port_on();
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      code_write(code_value(1, 7, 8'h3c));
      coded = 1;
      post_points(4);
      arm();
      sync_shot();
      plant_shots(64, 100);
      wait_markers(1 + 32 + 9);

      // requests in every cycle until and through the reset
      for (int i = 0; i < 8; i++) code_ask_all(8'($urandom));
      cycles($urandom_range(60, 8));
      lost0 = code.lost;
      reset_begin(7);
      stream.clear();
      reset_end();
      check(code.lost > lost0, "code_reset: no request was in flight at the reset");
      check(code.todo.size() > 0, "code_reset: no request left to send after the reset");
      first = code.todo[0];
      ready_cycle = out_of_reset_cycle + CLEAR_CYCLES + 1;

      // the first request after the initial clear sees a CODE_CFG written during it
      code_write(code_value(1, 6, 8'ha7));
      wait_init();
      while (vif.cycle < ready_cycle + CODE_LATENCY + 2) cycles(1);
      check(first.sent && first.sent_cycle == ready_cycle,
            $sformatf("code_reset: first request after the reset transferred in cycle %0d, ready expected in cycle %0d",
                      first.sent ? first.sent_cycle - out_of_reset_cycle : -1, ready_cycle - out_of_reset_cycle));
      check(first.answered, "code_reset: first request after the reset not answered");
      code_wait_idle(5000);
      $display("code_reset: %0d requests lost to the reset, first request after it in cycle %0d, tag %0d delay %0d",
               code.lost, first.sent_cycle - out_of_reset_cycle, first.tag, first.delay);

      // the block runs coded points again, some shots fired before their answer
      scene_surfaces(1, 3, 3.0, 15.0);
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(16, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
      late_pct = 15;
      post_points(4);
      run_points(2, 16, 100);
      quiesce();
      check_counters();
      $display("code_reset: %0d coded shots after the reset, %0d fired late with delay 0", stream.coded_fired,
               stream.late_fired);
      check(stream.late_fired > 0, "code_reset: no shot was fired late");
      check(sb.points_checked >= 2, $sformatf("%0d points delivered after reset", sb.points_checked));
    endtask

    // interference

    typedef struct {
      string light;
      int shots;
      bit coded;
      bit int_coded;
      bit [7:0] int_seed;
      bit [7:0] int_offset;
      bit [7:0] k;
      bit enforce;
      // predicted chance of a false echo in a lit channel of the coded scene at this K
      real chance;
      lrp_plant scene;
      int first;
      int count;
    } code_run_t;

    code_run_t code_runs[$];

    // receive channels 20 to 43 see the interferer, every channel a near surface and most a far one, both at least
    // two blocks from any stretch the interferer can fill
    function void code_interferer_scene(real ambient);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        plant.add_surface(ch, 10.0 + 80.0 * plant.uniform(), 0.3 + 2.7 * plant.uniform());
        if (plant.uniform() < 0.7) plant.add_surface(ch, 268.0 + 25.0 * plant.uniform(), 0.5 + 2.5 * plant.uniform());
        plant.ambient_per_ns[ch] = ambient;
      end
      plant.int_on = 1;
      plant.int_coded = 0;
      plant.int_lo = 20;
      plant.int_hi = 43;
      plant.int_phase_ns = 1200.0;
      plant.int_prob = 1.0;
    endfunction

    function void code_interferer_code(bit [7:0] seed, bit [7:0] offset);
      code_cfg_t cfg = code_cfg_of_word(code_value(1, CODE_SPAN, seed));
      int delay[256];
      for (int t = 0; t < 256; t++) delay[t] = int'(code_delay(cfg, 8'(t)));
      plant.int_coded = 1;
      plant.int_seed = seed;
      plant.int_tag_offset = offset;
      plant.int_delay = delay;
    endfunction

    // Poisson probabilities of 0 to n - 1 counts
    function void code_poisson_pmf(real mean, int n, ref real pmf[]);
      pmf = new[n];
      pmf[0] = $exp(-mean);
      for (int i = 1; i < n; i++) pmf[i] = pmf[i-1] * mean / i;
    endfunction

    function int code_poisson_top(real mean);
      return int'(mean + 12.0 * $sqrt(mean)) + 40;
    endfunction

    // hits a bin needs to pass, from its level in hits per block, with 16 per hit in c and f = c at the single tap
    function int code_need(longint level, bit [7:0] k);
      longint level_c = 16 * level;
      longint thr = level_c + ((longint'(k) * model.isqrt(1024 * level_c)) >> 4);
      int need = int'((thr + 1023) / 1024);
      return need < 1 ? 1 : need;
    endfunction

    // Chance that a bin of the given mean passes, its level the larger of B and the hits of its two neighbour
    // blocks, each a Poisson count of its mean (0 for a block that is missing or not included).
    function real code_bin_chance(real mean, real left, real right, longint lowest, bit [7:0] k);
      real pmf_left[];
      real pmf_right[];
      real pmf_bin[];
      real tail[];
      real cdf_left = 0.0;
      real cdf_right = 0.0;
      real below = 0.0;
      real chance = 0.0;
      int top = code_poisson_top(left > right ? left : right);
      int need_top;
      if (top < lowest) top = int'(lowest);
      code_poisson_pmf(left, top + 1, pmf_left);
      code_poisson_pmf(right, top + 1, pmf_right);
      need_top = code_need(top, k) + 1;
      code_poisson_pmf(mean, need_top + code_poisson_top(mean), pmf_bin);
      tail = new[pmf_bin.size() + 1];
      tail[pmf_bin.size()] = 0.0;
      for (int n = pmf_bin.size() - 1; n >= 0; n--) tail[n] = tail[n+1] + pmf_bin[n];
      for (int l = 0; l <= top; l++) begin
        real at_most;
        cdf_left += pmf_left[l];
        cdf_right += pmf_right[l];
        if (l < lowest) continue;
        at_most = cdf_left * cdf_right;
        chance += (at_most - below) * tail[code_need(l, k)];
        below = at_most;
      end
      return chance;
    endfunction

    // Predicted chance that a lit channel of our coded scene has a bin at or above its local threshold, a false
    // echo. The expected hits per bin hold the ambient light and the interferer spread by our code, uniform over
    // 2^SPAN bins, or with a coded interferer by the difference of the two codes, a triangle over 2^(SPAN+1) - 1
    // bins. B is taken as the expected smallest block. Bins are taken as independent Poisson counts and the
    // candidate list is not modelled, so the chance is an upper bound.
    function real code_false_chance(real ambient, int shots, bit int_coded, bit [7:0] k);
      real mean[1024];
      real block[16];
      bit incl[16];
      real cache[string];
      real none = 1.0;
      real expected_lowest = 0.0;
      longint lowest;
      int gate_lo = model.regs[REG_FRAME_GATE][10:0];
      int gate_hi = model.regs[REG_FRAME_GATE][26:16];
      int width = 1 << CODE_SPAN;
      int centre = int'(plant.int_phase_ns / CODE_BIN_NS);
      real peak = plant.int_prob * shots / width;

      foreach (mean[b]) mean[b] = (b >= gate_lo && b <= gate_hi) ? ambient * CODE_BIN_NS * shots : 0.0;
      for (int x = -(width - 1); x < width; x++) begin
        int b = centre + x;
        if (int_coded) mean[b] += peak * (width - (x < 0 ? -x : x)) / width;
        else if (x <= 0) mean[b] += peak;
      end

      for (int j = 0; j < 16; j++) begin
        block[j] = 0.0;
        for (int b = CODE_BLOCK_BINS * j; b < CODE_BLOCK_BINS * (j + 1); b++) block[j] += mean[b];
        incl[j] = CODE_BLOCK_BINS * j >= gate_lo && CODE_BLOCK_BINS * j + CODE_BLOCK_BINS - 1 <= gate_hi;
      end

      // expected smallest block, the sum over v of the chance that every included block holds v or more
      begin
        int top = code_poisson_top(ambient * CODE_BIN_NS * shots * CODE_BLOCK_BINS);
        real cdf[16][];
        for (int j = 0; j < 16; j++) begin
          if (!incl[j]) continue;
          code_poisson_pmf(block[j], top, cdf[j]);
          for (int i = 1; i < top; i++) cdf[j][i] += cdf[j][i-1];
        end
        for (int v = 1; v < top; v++) begin
          real all = 1.0;
          for (int j = 0; j < 16; j++) if (incl[j]) all *= 1.0 - cdf[j][v-1];
          expected_lowest += all;
        end
      end
      lowest = longint'($floor(expected_lowest));

      foreach (mean[b]) begin
        int j = b / CODE_BLOCK_BINS;
        real left = (j > 0 && incl[j-1]) ? block[j-1] : 0.0;
        real right = (j < 15 && incl[j+1]) ? block[j+1] : 0.0;
        string key;
        if (mean[b] == 0.0) continue;
        key = $sformatf("%0.9f %0.9f %0.9f", mean[b], left, right);
        if (!cache.exists(key)) cache[key] = code_bin_chance(mean[b], left, right, lowest, k);
        none *= 1.0 - cache[key];
      end
      return 1.0 - none;
    endfunction

    // The smallest Q4.4 K whose predicted chance is below CODE_FALSE_CHANCE, by bisection, because the chance
    // never rises with K.
    function bit [7:0] code_choose_k(string light, real ambient, int shots, bit int_coded);
      bit [31:0] taps0 = model.regs[REG_DET_TAPS0];
      bit [31:0] taps1 = model.regs[REG_DET_TAPS1];
      int lo = 1;
      int hi = 255;
      real chance;
      check(taps0 == 32'h0100_0000 && taps1 == 0,
            $sformatf("code K: taps %08h %08h, the rule is written for TAP_3 = 1 alone", taps0, taps1));
      if (code_false_chance(ambient, shots, int_coded, 8'(hi)) >= CODE_FALSE_CHANCE) begin
        fail($sformatf("code K: %s SHOTS %0d, no K meets a false echo chance of %0.2f", light, shots,
                       CODE_FALSE_CHANCE));
        return 8'(hi);
      end
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (code_false_chance(ambient, shots, int_coded, 8'(mid)) < CODE_FALSE_CHANCE) hi = mid;
        else lo = mid + 1;
      end
      chance = code_false_chance(ambient, shots, int_coded, 8'(lo));
      $display("code K: %s SHOTS %0d %s interferer, K %0.4f (0x%02h), predicted false echo chance %0.4f per lit channel, %0.4f at K 5",
               light, shots, int_coded ? "coded" : "fixed", lo / 16.0, lo, chance,
               code_false_chance(ambient, shots, int_coded, CODE_K_RESET));
      return 8'(lo);
    endfunction

    task code_interferer_run(string light, int shots, bit coded, int npoints, bit [7:0] seed, bit [7:0] k,
                             bit enforce);
      code_run_t r;
      write(REG_FRAME_CFG, frame(shots, 4));
      write(REG_DET_CFG, 32'h0000_2200 | 32'(k) | (32'(coded) << 16));
      code_write(code_value(coded, CODE_SPAN, seed));
      r.light = light;
      r.shots = shots;
      r.coded = coded;
      r.int_coded = plant.int_coded;
      r.int_seed = plant.int_seed;
      r.int_offset = plant.int_tag_offset;
      r.k = k;
      r.enforce = enforce;
      r.chance = code_false_chance(plant.ambient_per_ns[plant.int_lo], shots, plant.int_coded, k);
      r.scene = plant.copy_scene();
      r.first = model.points.size();
      run_points(npoints, shots);
      r.count = model.points.size() - r.first;
      code_runs.push_back(r);
    endtask

    // histogram counts of a surface, over its bin and three on either side
    function int code_surface_counts(dv_point p, int ch, real t_ns);
      int b = int'($floor(t_ns / 2.0));
      int n = 0;
      for (int k = b - 3; k <= b + 3; k++) if (k >= 0 && k < 1024) n += p.h[ch][k];
      return n;
    endfunction

    // times of the echoes in the record of a channel as written to memory
    function void code_echo_times(dv_point p, int ch, ref real times[$]);
      bit [31:0] a = p.buf_addr + 64 * ch;
      times.delete();
      for (int e = 0; e < (mem.read8(a + 7) & 7); e++) times.push_back(real'(mem.read32(a + 20 + 12 * e) & 32'h001f_ffff) * TDC_LSB_NS / 16.0);
    endfunction

    function bit code_reported_at(real times[$], real t_ns);
      foreach (times[k]) begin
        real d = times[k] - t_ns;
        if (d < 0.0) d = -d;
        if (d <= CODE_ECHO_TOL_NS) return 1;
      end
      return 0;
    endfunction

    // a false echo with its bins, the block sums around it and the nearest surface
    function void code_false_detail(string name, dv_point p, lrp_plant scene, int ch, real t_ns);
      int b = int'($floor(t_ns / 2.0));
      int j = b / CODE_BLOCK_BINS;
      string counts = "";
      string blocks = "";
      real nearest = 1.0e9;
      for (int k = b - 3; k <= b + 3; k++) if (k >= 0 && k < 1024) counts = {counts, $sformatf(" %0d", p.h[ch][k])};
      for (int k = j - 1; k <= j + 1; k++) begin
        int sum = 0;
        if (k < 0 || k > 15) continue;
        for (int x = 0; x < CODE_BLOCK_BINS; x++) sum += p.h[ch][CODE_BLOCK_BINS * k + x];
        blocks = {blocks, $sformatf(" %0d:%0d", k, sum)};
      end
      for (int s = 0; s < scene.n_surf[ch]; s++) begin
        real d = scene.measured_ns(ch, scene.surf_ns[ch][s]) - t_ns;
        if ((d < 0.0 ? -d : d) < (nearest < 0.0 ? -nearest : nearest)) nearest = d;
      end
      $display("%s: point %0d channel %0d false echo at %0.1f ns (bin %0d), counts%s, blocks%s, nearest surface %0.1f ns off",
               name, p.num, ch, t_ns, b, counts, blocks, nearest);
    endfunction

    // judge every run and print its figures, the limits are enforced only in runs marked so
    function void code_interferer_judge(string name);
      foreach (code_runs[i]) begin
        code_run_t r = code_runs[i];
        lrp_plant scene = r.scene;
        int lit = 0;
        int at_phase = 0;
        int false_ch = 0;
        int false_echoes = 0;
        int heavy = 0;
        int found = 0;
        int rejects = 0;
        string tag = $sformatf("%s: %s SHOTS %0d %s K %0.4f", name, r.light, r.shots, r.coded ? "coded" : "uncoded",
                               r.k / 16.0);
        real lo_ns = plant.int_phase_ns - (r.coded ? CODE_BIN_NS * 127.0 : 0.0) - CODE_ECHO_TOL_NS;
        real hi_ns = plant.int_phase_ns + (r.int_coded ? CODE_BIN_NS * 127.0 : 0.0) + CODE_ECHO_TOL_NS;
        check(r.count > 0, $sformatf("%s: no point in run %0d", name, i));
        for (int n = r.first; n < r.first + r.count; n++) begin
          dv_point p = model.points[n];
          check(p.state == PT_DONE, $sformatf("%s: point %0d not checked", name, p.num));
          rejects += p.local_rejects;
          for (int ch = 0; ch < 64; ch++) begin
            bit lit_ch = ch >= plant.int_lo && ch <= plant.int_hi;
            real times[$];
            code_echo_times(p, ch, times);
            if (lit_ch) begin
              bit wrong = 0;
              lit++;
              if (code_reported_at(times, scene.measured_ns(ch, plant.int_phase_ns))) at_phase++;
              foreach (times[k]) begin
                if (scene.surface_at(ch, times[k], CODE_ECHO_TOL_NS) >= 0) continue;
                if (r.coded && r.enforce) code_false_detail(name, p, scene, ch, times[k]);
                wrong = 1;
                false_echoes++;
              end
              false_ch += wrong;
            end
            for (int s = 0; s < scene.n_surf[ch]; s++) begin
              real t = scene.measured_ns(ch, scene.surf_ns[ch][s]);
              real margin = CODE_BIN_NS * 2 * CODE_BLOCK_BINS;
              if (lit_ch && t > scene.measured_ns(ch, lo_ns) - margin && t < scene.measured_ns(ch, hi_ns) + margin)
                continue;
              if (code_surface_counts(p, ch, t) < CODE_COUNTS_MIN) continue;
              heavy++;
              if (code_reported_at(times, t)) found++;
              else $display("%s: point %0d channel %0d misses the surface at %0.1f ns with %0d counts", name, p.num,
                            ch, t, code_surface_counts(p, ch, t));
            end
          end
        end
        $display("%s: %-8s SHOTS %3d %-7s K %7.4f %-8s interferer %s points %0d: %0d of %0d lit channels at the phase, %0d with false echoes (%0d echoes, predicted chance %0.4f per channel), %0d local rejects, %0d of %0d surfaces of %0d counts found",
                 name, r.light, r.shots, r.coded ? "coded" : "uncoded", r.k / 16.0,
                 r.enforce ? "enforced" : "shown", r.int_coded ? $sformatf("seed %02h offset %0d", r.int_seed,
                 r.int_offset) : "fixed", r.count, at_phase, lit, false_ch, false_echoes, r.chance, rejects, found,
                 heavy, CODE_COUNTS_MIN);
        if (!r.enforce) continue;
        if (!r.coded && !r.int_coded)
          check(10 * at_phase >= 9 * lit, $sformatf("%s, %0d of %0d lit channels report the interferer", tag,
                                                   at_phase, lit));
        if (r.coded)
          check(20 * false_ch <= lit, $sformatf("%s, %0d of %0d lit channels report false echoes", tag, false_ch,
                                               lit));
        check(found == heavy, $sformatf("%s, %0d of %0d surfaces of %0d counts reported", tag, found, heavy,
                                        CODE_COUNTS_MIN));
        // a point of 32 shots holds no surface of 200 counts, so the surface limit is met only at 256 shots
        if (r.shots >= 256)
          check(heavy > 0, $sformatf("%s, no surface of %0d counts to judge", tag, CODE_COUNTS_MIN));
      end
    endfunction

    task code_interferer_bring_up(int points);
      max_cycles = 10000000;
      code_port_on();
      coded = 1;
      code_runs.delete();
      reset();
      code_interferer_scene(0.0);
      bring_up(frame(32, 4), gate_reg(24, 1023));
      post_points(points);
    endtask

    // Each scene runs at the K chosen for its shot count and coded scene, the uncoded run at the same K, and
    // again at the reset K for comparison.
    task t_code_interferer();
      bit [7:0] seed = 8'($urandom);
      int expected = 0;
      code_interferer_bring_up(24);
      foreach (code_lights[l]) begin
        code_interferer_scene(code_ambient[l]);
        foreach (code_shots[s]) begin
          int npoints = (code_shots[s] == 32) ? 2 : 1;
          bit [7:0] k = code_choose_k(code_lights[l], code_ambient[l], code_shots[s], 0);
          for (int coded = 0; coded < 2; coded++) begin
            code_interferer_run(code_lights[l], code_shots[s], coded, npoints, seed, k, 1);
            expected += npoints;
          end
          if (k != CODE_K_RESET)
          for (int coded = 0; coded < 2; coded++) begin
            code_interferer_run(code_lights[l], code_shots[s], coded, npoints, seed, CODE_K_RESET, 0);
            expected += npoints;
          end
        end
      end
      quiesce(400000);
      check_counters();
      code_interferer_judge("code_interferer");
      check(sb.points_checked == model.points.size() && sb.points_checked == expected,
            $sformatf("%0d points delivered of %0d, expected %0d", sb.points_checked, model.points.size(), expected));
    endtask

    // the interferer codes its own shots with another SEED, once with SEED xor 0x80 and tags 128 ahead
    task t_code_interferer_coded();
      bit [7:0] seed = 8'($urandom);
      bit [7:0] other = seed ^ 8'($urandom_range(255, 1));
      int expected = 0;
      if (other == (seed ^ 8'h80)) other = seed ^ 8'h01;
      code_interferer_bring_up(24);
      foreach (code_lights[l]) begin
        code_interferer_scene(code_ambient[l]);
        foreach (code_shots[s]) begin
          int npoints = (code_shots[s] == 32) ? 2 : 1;
          bit [7:0] k = code_choose_k(code_lights[l], code_ambient[l], code_shots[s], 1);
          for (int variant = 0; variant < 2; variant++) begin
            code_interferer_code(variant ? seed ^ 8'h80 : other, variant ? 8'd128 : 8'($urandom));
            code_interferer_run(code_lights[l], code_shots[s], 1, npoints, seed, k, 1);
            expected += npoints;
            if (k != CODE_K_RESET) begin
              code_interferer_run(code_lights[l], code_shots[s], 1, npoints, seed, CODE_K_RESET, 0);
              expected += npoints;
            end
          end
        end
      end
      quiesce(400000);
      check_counters();
      code_interferer_judge("code_interferer_coded");
      check(sb.points_checked == model.points.size() && sb.points_checked == expected,
            $sformatf("%0d points delivered of %0d, expected %0d", sb.points_checked, model.points.size(), expected));
    endtask
