    // shot code port

    localparam real CODE_ECHO_TOL_NS = 3.0;
    // counts a surface needs to be judged, per 256 shots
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
      reset();
      cycles(4);
      wait_init();
      expect_reg(REG_CODE_CFG, 32'h0000_0700, '1, "after reset");

      // every tag with ENABLE clear, then several seeds and spans, back to back and with gaps
      code_ask_all(8'(rng.u32()));
      asked += 256;
      code_wait_idle();
      foreach (spans[i]) begin
        bit [7:0] seed = (i == 0) ? 8'h00 : 8'(rng.u32());
        code_write(code_value(1, spans[i], seed));
        code.gap_pct = (i % 2) ? 40 : 0;
        code_ask_all(8'(rng.u32()));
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
        code_ask_all(8'(rng.u32()));
        asked += 256;
        code_wait_idle();
      end

      // writes while requests transfer in every cycle, so each write meets a request in its access cycle and the next
      for (int i = 0; i < 6; i++) begin
        apb_done_t d;
        int spacing = rng.range(7, 1);
        bit [31:0] v = code_value(i % 3 != 2, spacing, 8'(rng.u32()));
        code_ask_all(8'(rng.u32()));
        asked += 256;
        cycles(rng.range(120, 20));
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
      for (int i = 0; i < 8; i++) code_ask_all(8'(rng.u32()));
      cycles(rng.range(60, 8));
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

    localparam real CODE_PHASE_MID_NS = 1200.0;
    // Our fire is delayed by up to 127 bins, so at this phase the stretch of a fixed interferer starts exactly at
    // GATE_LO = 24 and the triangle of a coded one spans bins 24 to 278.
    localparam real CODE_PHASE_EDGE_NS = 302.0;
    localparam int CODE_GATE_LO = 24;
    // the K rule spreads each hit of a fixed interferer over the bins around its delay by the pulse width
    localparam bit CODE_K_PULSE_SPREAD = 1;

    typedef struct {
      string light;
      int shots;
      bit coded;
      bit int_coded;
      bit [7:0] int_seed;
      bit [7:0] int_offset;
      real phase_ns;
      bit [7:0] k;
      bit enforce;
      // predicted chance of a false echo in a lit channel of the coded scene at this K
      real chance;
      lrp_plant scene;
      int first;
      int count;
    } code_run_t;

    code_run_t code_runs[$];

    typedef struct {
      int base;
      real p[];
    } code_dist_t;

    function int code_counts_min(int shots);
      return CODE_COUNTS_MIN * shots / 256;
    endfunction

    // receive channels 20 to 43 see the interferer, every channel a near surface and most a far one, all at least
    // two blocks from any stretch the interferer can fill
    function void code_interferer_scene(real ambient, real phase_ns);
      plant.clear_scene();
      for (int ch = 0; ch < 64; ch++) begin
        real r;
        if (phase_ns < CODE_PHASE_MID_NS) begin
          r = 130.0 + 70.0 * rng.uniform();
          plant.add_surface(ch, r, 0.8 + 2.2 * rng.uniform());
        end else begin
          r = 10.0 + 80.0 * rng.uniform();
          plant.add_surface(ch, r, 0.3 + 2.7 * rng.uniform());
        end
        if (rng.uniform() < 0.7) begin
          r = 268.0 + 25.0 * rng.uniform();
          plant.add_surface(ch, r, 0.5 + 2.5 * rng.uniform());
        end
        plant.ambient_per_ns[ch] = ambient;
      end
      plant.int_on = 1;
      plant.int_coded = 0;
      plant.int_lo = 20;
      plant.int_hi = 43;
      plant.int_phase_ns = phase_ns;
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

    // standard normal distribution, erf after Abramowitz and Stegun 7.1.26
    function real code_phi(real x);
      real z = (x < 0.0 ? -x : x) / $sqrt(2.0);
      real t = 1.0 / (1.0 + 0.3275911 * z);
      real erf = 1.0 - t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
                 t * 1.061405429)))) * $exp(-z * z);
      return x < 0.0 ? 0.5 * (1.0 - erf) : 0.5 * (1.0 + erf);
    endfunction

    // Hits of independent shots, each with its own chance. Shots that are certain to hit are counted in base, so
    // the array stays short where the interferer fills whole bins.
    function void code_shots_pmf(real chances[$], output code_dist_t d);
      d.base = 0;
      d.p = new[1];
      d.p[0] = 1.0;
      foreach (chances[s]) begin
        real c = chances[s];
        real next[];
        if (c <= 1.0e-12) continue;
        if (c >= 1.0 - 1.0e-12) begin
          d.base++;
          continue;
        end
        next = new[d.p.size() + 1];
        foreach (next[i]) next[i] = 0.0;
        foreach (d.p[i]) begin
          next[i] += d.p[i] * (1.0 - c);
          next[i+1] += d.p[i] * c;
        end
        d.p = next;
      end
    endfunction

    // the same with a Poisson count of the given mean added
    function void code_add_poisson(code_dist_t shots, real mean, output code_dist_t d);
      real pois[];
      d.base = shots.base;
      if (mean <= 0.0) begin
        d.p = shots.p;
        return;
      end
      code_poisson_pmf(mean, code_poisson_top(mean), pois);
      d.p = new[shots.p.size() + pois.size() - 1];
      foreach (d.p[i]) d.p[i] = 0.0;
      foreach (shots.p[i]) foreach (pois[m]) d.p[i+m] += shots.p[i] * pois[m];
    endfunction

    function void code_to_cdf(ref code_dist_t d);
      for (int i = 1; i < d.p.size(); i++) d.p[i] += d.p[i-1];
    endfunction


    // threshold of a level in c per block, 1/1024 count per bin
    function longint code_te(longint level, bit [7:0] k);
      return level + ((longint'(k) * model.isqrt(1024 * level)) >> 4);
    endfunction

    // local sum of a block of v valid bins holding the given hits, 16 per hit in c
    function longint code_local_sum(longint hits, int v);
      longint r = 524288 / v;
      return (16 * hits * r + 4096) >> 13;
    endfunction

    // most hits a block of v valid bins can hold with its local sum still at a threshold of at most x
    function longint code_block_most(int v, longint x, longint top, bit [7:0] k);
      longint lo = -1;
      longint hi = top;
      while (lo < hi) begin
        longint mid = (lo + hi + 1) / 2;
        if (code_te(code_local_sum(mid, v), k) <= x) lo = mid;
        else hi = mid - 1;
      end
      return lo;
    endfunction

    // floor of the lit channels, grouped by where the interferer's pulse falls within its bin
    localparam int CODE_GROUPS = 8;
    localparam real CODE_GROUP_NS = 0.2;
    int code_groups;
    real code_group_weight[CODE_GROUPS];
    int code_fl_valid[16];
    longint code_fl_lowest[CODE_GROUPS];
    // block CDF, bin PMF, and the PMF of the interferer's shots in the rest of the bin's block
    code_dist_t code_fl_block[CODE_GROUPS][16];
    code_dist_t code_fl_bin[CODE_GROUPS][1024];
    code_dist_t code_fl_rest[CODE_GROUPS][1024];
    // Poisson CDF of the rest of the bin's block, an index into code_pois_cdf
    int code_fl_rest_pois[CODE_GROUPS][1024];
    code_dist_t code_pois_cdf[$];
    int code_pois_of[string];

    function int code_pois_index(real mean);
      string key = $sformatf("%0.9f", mean);
      code_dist_t d;
      real pmf[];
      if (code_pois_of.exists(key)) return code_pois_of[key];
      d.base = 0;
      code_poisson_pmf(mean, code_poisson_top(mean), pmf);
      d.p = pmf;
      code_to_cdf(d);
      code_pois_cdf.push_back(d);
      code_pois_of[key] = code_pois_cdf.size() - 1;
      return code_pois_cdf.size() - 1;
    endfunction

    // chance that block j of group g holds at most n hits
    function real code_block_cdf(int g, int j, longint n);
      longint i = n - code_fl_block[g][j].base;
      if (i < 0) return 0.0;
      if (i >= code_fl_block[g][j].p.size()) return 1.0;
      return code_fl_block[g][j].p[i];
    endfunction

    // chance that the rest of the block of bin b holds at most n hits
    function real code_rest_cdf(int g, int b, longint n);
      real sum = 0.0;
      int pois = code_fl_rest_pois[g][b];
      int size = code_pois_cdf[pois].p.size();
      for (int i = 0; i < code_fl_rest[g][b].p.size(); i++) begin
        longint m = n - code_fl_rest[g][b].base - i;
        if (m < 0) break;
        sum += code_fl_rest[g][b].p[i] * (m >= size ? 1.0 : code_pois_cdf[pois].p[m]);
      end
      return sum;
    endfunction

    // One group of lit channels, the interferer's pulse measured at centre_ns. A fixed interferer hits once per
    // detected shot at centre_ns less twice the shot's delay, from the code model over the point's own tags, and
    // the hit falls into the bins around it by the pulse spread sigma_ns (all in one bin at 0). A coded one spreads
    // its shots over the triangle of 255 bins, taken as Poisson counts like the ambient light.
    function void code_floor_build(int g, real centre_ns, real sigma_ns, real ambient, int shots, bit int_coded,
                                   bit [7:0] seed, bit [7:0] first_tag);
      int gate_lo = model.regs[REG_FRAME_GATE][10:0];
      int gate_hi = model.regs[REG_FRAME_GATE][26:16];
      int width = 1 << CODE_SPAN;
      int base = int'($floor(centre_ns / CODE_BIN_NS));
      real p = plant.int_prob;
      code_cfg_t cfg = code_cfg_of_word(code_value(1, CODE_SPAN, seed));
      real mean[1024];
      real block_mean[16];
      int shot_lo[];
      real shot_q[][7];
      real bin_chances[1024][$];
      int block_shots[16][$];
      real expected_lowest = 0.0;
      int top = 0;
      if (gate_hi > 1023) gate_hi = 1023;

      // ambient light and a coded interferer
      foreach (mean[b]) begin
        bit in_gate = b >= gate_lo && b <= gate_hi;
        mean[b] = in_gate ? ambient * CODE_BIN_NS * shots : 0.0;
        if (int_coded && in_gate && b - base > -width && b - base < width) begin
          int x = (b > base) ? b - base : base - b;
          mean[b] += p * shots * (width - x) / (width * width);
        end
      end

      // landing bins of a fixed interferer's shots
      shot_lo = new[int_coded ? 0 : shots];
      shot_q = new[int_coded ? 0 : shots];
      foreach (shot_lo[s]) begin
        int delay_bins;
        real pulse_ns;
        int at;
        delay_bins = int'(code_delay(cfg, first_tag + 8'(s)));
        pulse_ns = centre_ns - CODE_BIN_NS * delay_bins;
        at = int'($floor(pulse_ns / CODE_BIN_NS));
        shot_lo[s] = at - 3;
        for (int i = 0; i < 7; i++) begin
          int b = at - 3 + i;
          real q;
          if (sigma_ns <= 0.0) q = (i == 3) ? 1.0 : 0.0;
          else q = code_phi((CODE_BIN_NS * (b + 1) - pulse_ns) / sigma_ns) - code_phi((CODE_BIN_NS * b - pulse_ns) / sigma_ns);
          if (b < gate_lo || b > gate_hi) q = 0.0;
          shot_q[s][i] = q;
          if (q > 0.0) begin
            bin_chances[b].push_back(p * q);
            if (block_shots[b/CODE_BLOCK_BINS].size() == 0 || block_shots[b/CODE_BLOCK_BINS][$] != s)
              block_shots[b/CODE_BLOCK_BINS].push_back(s);
          end
        end
      end

      // blocks
      for (int j = 0; j < 16; j++) begin
        real chances[$];
        code_dist_t hits;
        code_dist_t sum;
        code_fl_valid[j] = 0;
        block_mean[j] = 0.0;
        for (int b = CODE_BLOCK_BINS * j; b < CODE_BLOCK_BINS * (j + 1); b++) begin
          code_fl_valid[j] += (b >= gate_lo && b <= gate_hi);
          block_mean[j] += mean[b];
        end
        foreach (block_shots[j][n]) begin
          int s = block_shots[j][n];
          real q = 0.0;
          for (int i = 0; i < 7; i++) if ((shot_lo[s] + i) / CODE_BLOCK_BINS == j && shot_lo[s] + i >= 0) q += shot_q[s][i];
          chances.push_back(p * q);
        end
        code_shots_pmf(chances, hits);
        code_add_poisson(hits, block_mean[j], sum);
        code_to_cdf(sum);
        code_fl_block[g][j] = sum;
        if (code_fl_block[g][j].base + code_fl_block[g][j].p.size() > top)
          top = code_fl_block[g][j].base + code_fl_block[g][j].p.size();
      end

      // B as the expected smallest included block, the sum over v of the chance that every one holds v or more
      for (int v = 1; v < top; v++) begin
        real all = 1.0;
        for (int j = 0; j < 16; j++)
        if (CODE_BLOCK_BINS * j >= gate_lo && CODE_BLOCK_BINS * j + CODE_BLOCK_BINS - 1 <= gate_hi)
          all *= 1.0 - code_block_cdf(g, j, v - 1);
        expected_lowest += all;
      end
      code_fl_lowest[g] = longint'($floor(expected_lowest));

      // each bin, and the rest of its block beside it
      foreach (mean[b]) begin
        int j = b / CODE_BLOCK_BINS;
        real chances[$];
        code_dist_t hits;
        code_dist_t sum;
        code_shots_pmf(bin_chances[b], hits);
        code_add_poisson(hits, mean[b], sum);
        code_fl_bin[g][b] = sum;
        foreach (block_shots[j][n]) begin
          int s = block_shots[j][n];
          real q = 0.0;
          for (int i = 0; i < 7; i++)
          if ((shot_lo[s] + i) / CODE_BLOCK_BINS == j && shot_lo[s] + i >= 0 && shot_lo[s] + i != b)
            q += shot_q[s][i];
          chances.push_back(p * q);
        end
        code_shots_pmf(chances, hits);
        code_fl_rest[g][b] = hits;
        code_fl_rest_pois[g][b] = code_pois_index(block_mean[j] - mean[b]);
      end
    endfunction

    // Chance that group g gives a false echo. A bin of h hits passes when B and the local sums of blocks j - 1,
    // j and j + 1 (its own block holding h) all have a threshold of at most 1024 h. Bins are taken as independent
    // and the candidate list is not modelled, which overstates the chance.
    function real code_floor_chance(int g, bit [7:0] k);
      real none = 1.0;
      int hits_top = 0;
      longint most[16][];
      bit b_passes[];
      for (int b = 0; b < 1024; b++)
        if (code_fl_bin[g][b].base + code_fl_bin[g][b].p.size() > hits_top)
          hits_top = code_fl_bin[g][b].base + code_fl_bin[g][b].p.size();
      b_passes = new[hits_top];
      foreach (b_passes[h]) b_passes[h] = code_te(16 * code_fl_lowest[g], k) <= 1024 * h;
      for (int j = 0; j < 16; j++) begin
        most[j] = new[hits_top];
        if (code_fl_valid[j] < 16) continue;
        foreach (most[j][h])
          most[j][h] = code_block_most(code_fl_valid[j], 1024 * h,
                                       code_fl_block[g][j].base + code_fl_block[g][j].p.size() + hits_top, k);
      end
      for (int b = 0; b < 1024; b++) begin
        int j = b / CODE_BLOCK_BINS;
        real chance = 0.0;
        for (int i = 0; i < code_fl_bin[g][b].p.size(); i++) begin
          int h = code_fl_bin[g][b].base + i;
          real pass = code_fl_bin[g][b].p[i];
          if (h == 0 || pass < 1.0e-15 || !b_passes[h]) continue;
          if (j > 0 && code_fl_valid[j-1] >= 16) pass *= code_block_cdf(g, j - 1, most[j-1][h]);
          if (j < 15 && code_fl_valid[j+1] >= 16) pass *= code_block_cdf(g, j + 1, most[j+1][h]);
          if (code_fl_valid[j] >= 16) pass *= code_rest_cdf(g, b, most[j][h] - h);
          chance += pass;
        end
        none *= 1.0 - chance;
      end
      return 1.0 - none;
    endfunction

    // mean over the groups of lit channels
    function real code_lit_chance(bit [7:0] k);
      real chance = 0.0;
      for (int g = 0; g < code_groups; g++) chance += code_group_weight[g] * code_floor_chance(g, k);
      return chance;
    endfunction

    // The smallest Q4.4 K whose predicted chance is below CODE_FALSE_CHANCE, by bisection, because the chance
    // never rises with K. first_tag is the first tag of the point that will run at this K.
    function bit [7:0] code_choose_k(string light, real ambient, int shots, bit int_coded, bit [7:0] seed,
                                     bit [7:0] first_tag, output real chance);
      bit [31:0] taps0 = model.regs[REG_DET_TAPS0];
      bit [31:0] taps1 = model.regs[REG_DET_TAPS1];
      real sigma_ns = (CODE_K_PULSE_SPREAD && !int_coded) ?
          $sqrt(plant.pulse_sigma_ns ** 2 + plant.jitter_sigma_ns ** 2) : 0.0;
      int member[int];
      int lit = plant.int_hi - plant.int_lo + 1;
      int lo = 1;
      int hi = 255;
      check(taps0 == 32'h0100_0000 && taps1 == 0,
            $sformatf("code K: taps %08h %08h, the rule is written for TAP_3 = 1 alone", taps0, taps1));

      // lit channels by the measured time of the pulse, without spread all of one bin count as one
      for (int ch = plant.int_lo; ch <= plant.int_hi; ch++) begin
        real at = plant.measured_ns(ch, plant.int_phase_ns);
        int key = (sigma_ns > 0.0) ? int'($floor(at / CODE_GROUP_NS)) : int'($floor(at / CODE_BIN_NS)) * 1000;
        if (member.exists(key)) member[key]++;
        else member[key] = 1;
      end
      check(member.num() <= CODE_GROUPS, $sformatf("code K: %0d groups of lit channels", member.num()));
      code_groups = 0;
      code_pois_cdf.delete();
      code_pois_of.delete();
      foreach (member[key]) begin
        real centre = (sigma_ns > 0.0) ? CODE_GROUP_NS * (key + 0.5) : CODE_BIN_NS * (key / 1000) + 1.0;
        if (code_groups == CODE_GROUPS) break;
        code_group_weight[code_groups] = real'(member[key]) / lit;
        code_floor_build(code_groups, centre, sigma_ns, ambient, shots, int_coded, seed, first_tag);
        code_groups++;
      end

      chance = code_lit_chance(8'(hi));
      if (chance >= CODE_FALSE_CHANCE) begin
        fail($sformatf("code K: %s SHOTS %0d, no K meets a false echo chance of %0.2f", light, shots,
                       CODE_FALSE_CHANCE));
        return 8'(hi);
      end
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (code_lit_chance(8'(mid)) < CODE_FALSE_CHANCE) hi = mid;
        else lo = mid + 1;
      end
      chance = code_lit_chance(8'(lo));
      $display("code K: %s SHOTS %0d %s interferer at %0.1f ns, tags from %0d, spread %0.2f ns, %0d groups, B %0d hits: K %0.4f (0x%02h), predicted false echo chance %0.4f per lit channel, %0.4f at K 5",
               light, shots, int_coded ? "coded" : "fixed", plant.int_phase_ns, first_tag, sigma_ns, code_groups,
               code_fl_lowest[0], lo / 16.0, lo, chance, code_lit_chance(CODE_K_RESET));
      return 8'(lo);
    endfunction

    task code_interferer_run(string light, int shots, bit coded, int npoints, bit [7:0] seed, bit [7:0] k,
                             bit enforce, real chance);
      code_run_t r;
      bit [7:0] first_tag = tag;
      write(REG_FRAME_CFG, frame(shots, 4));
      write(REG_DET_CFG, 32'h0000_2200 | 32'(k) | (32'(coded) << 16));
      code_write(code_value(coded, CODE_SPAN, seed));
      r.light = light;
      r.shots = shots;
      r.coded = coded;
      r.int_coded = plant.int_coded;
      r.int_seed = plant.int_seed;
      r.int_offset = plant.int_tag_offset;
      r.phase_ns = plant.int_phase_ns;
      r.k = k;
      r.enforce = enforce;
      r.chance = chance;
      r.scene = plant.copy_scene();
      r.first = model.points.size();
      run_points(npoints, shots);
      // one sync shot, then the points, so the K chosen from first_tag + 1 is that of the first point
      check(tag == first_tag + 8'(1 + npoints * shots),
            $sformatf("code interferer: tags %0d to %0d used, expected %0d", first_tag, tag, npoints * shots + 1));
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
        int counts_min = code_counts_min(r.shots);
        string tag = $sformatf("%s: %s SHOTS %0d %s K %0.4f at %0.1f ns", name, r.light, r.shots,
                               r.coded ? "coded" : "uncoded", r.k / 16.0, r.phase_ns);
        real lo_ns = r.phase_ns - (r.coded ? CODE_BIN_NS * 127.0 : 0.0) - CODE_ECHO_TOL_NS;
        real hi_ns = r.phase_ns + (r.int_coded ? CODE_BIN_NS * 127.0 : 0.0) + CODE_ECHO_TOL_NS;
        check(r.count > 0, $sformatf("%s: no point in run %0d", name, i));
        for (int n = r.first; n < r.first + r.count; n++) begin
          dv_point p = model.points[n];
          check(p.state == PT_DONE, $sformatf("%s: point %0d not checked", name, p.num));
          rejects += p.local_rejects;
          if (r.coded) begin
            string blocks = "";
            int j0 = int'(r.phase_ns / CODE_BIN_NS) / CODE_BLOCK_BINS - 3;
            for (int j = (j0 < 0 ? 0 : j0); j <= j0 + 6 && j < 16; j++) begin
              int sum = 0;
              for (int x = 0; x < CODE_BLOCK_BINS; x++) sum += p.h[plant.int_lo][CODE_BLOCK_BINS * j + x];
              blocks = {blocks, $sformatf(" %0d:%0d", j, sum)};
            end
            $display("%s: point %0d K %0.4f, blocks of channel %0d%s", name, p.num, r.k / 16.0, plant.int_lo, blocks);
          end
          for (int ch = 0; ch < 64; ch++) begin
            bit lit_ch = ch >= plant.int_lo && ch <= plant.int_hi;
            real times[$];
            code_echo_times(p, ch, times);
            if (lit_ch) begin
              bit wrong = 0;
              lit++;
              if (code_reported_at(times, scene.measured_ns(ch, r.phase_ns))) at_phase++;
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
              if (code_surface_counts(p, ch, t) < counts_min) continue;
              heavy++;
              if (code_reported_at(times, t)) found++;
              else $display("%s: point %0d channel %0d misses the surface at %0.1f ns with %0d counts", name, p.num,
                            ch, t, code_surface_counts(p, ch, t));
            end
          end
        end
        $display("%s: %-8s SHOTS %3d %-7s K %7.4f %-8s interferer %s at %6.1f ns, points %0d: %0d of %0d lit channels at the phase, %0d with false echoes (%0d echoes, predicted chance %0.4f per channel), %0d local rejects, %0d of %0d surfaces of %0d counts found",
                 name, r.light, r.shots, r.coded ? "coded" : "uncoded", r.k / 16.0,
                 r.enforce ? "enforced" : "shown", r.int_coded ? $sformatf("seed %02h offset %0d", r.int_seed,
                 r.int_offset) : "fixed", r.phase_ns, r.count, at_phase, lit, false_ch, false_echoes, r.chance,
                 rejects, found, heavy, counts_min);
        if (!r.enforce) continue;
        if (!r.coded && !r.int_coded)
          check(10 * at_phase >= 9 * lit, $sformatf("%s, %0d of %0d lit channels report the interferer", tag,
                                                   at_phase, lit));
        if (r.coded)
          check(20 * false_ch <= lit, $sformatf("%s, %0d of %0d lit channels report false echoes", tag, false_ch,
                                               lit));
        check(heavy > 0, $sformatf("%s, no surface of %0d counts to judge", tag, counts_min));
        check(found == heavy, $sformatf("%s, %0d of %0d surfaces of %0d counts reported", tag, found, heavy,
                                        counts_min));
      end
    endfunction

    task code_interferer_bring_up(int points);
      max_cycles = 10000000;
      coded = 1;
      code_runs.delete();
      reset();
      code_interferer_scene(0.0, CODE_PHASE_MID_NS);
      bring_up(frame(32, 4), gate_reg(CODE_GATE_LO, 1023));
      post_points(points);
    endtask

    // One part of the interference tests, one light and shot count, with the interferer at mid range and at the
    // gate edge. A fixed interferer is met by a coded point at the K chosen from that point's tags and an uncoded
    // point at the same K. A coded one codes its shots under another SEED, once with SEED xor 0x80 and tags 128
    // ahead, and the K is chosen from its triangle. Every run is shown again at the reset K, not enforced.
    task t_code_interferer_part(string name, bit int_coded, int light, int shots);
      bit [7:0] seed = 8'(rng.u32());
      bit [7:0] other = seed ^ 8'(rng.range(255, 1));
      real phases[] = '{CODE_PHASE_MID_NS, CODE_PHASE_EDGE_NS};
      int npoints = (shots == 32) ? 2 : 1;
      int expected = 0;
      longint start = vif.cycle;
      if (other == (seed ^ 8'h80)) other = seed ^ 8'h01;
      code_interferer_bring_up(24);
      foreach (phases[f]) begin
        code_interferer_scene(code_ambient[light], phases[f]);
        if (!int_coded)
          for (int n = 0; n < npoints; n++) begin
            real chance;
            bit [7:0] k = code_choose_k(code_lights[light], code_ambient[light], shots, 0, seed, tag + 8'd1, chance);
            code_interferer_run(code_lights[light], shots, 1, 1, seed, k, 1, chance);
            code_interferer_run(code_lights[light], shots, 0, 1, seed, k, 1, chance);
            expected += 2;
            if (k != CODE_K_RESET) begin
              code_interferer_run(code_lights[light], shots, 1, 1, seed, CODE_K_RESET, 0, -1.0);
              code_interferer_run(code_lights[light], shots, 0, 1, seed, CODE_K_RESET, 0, -1.0);
              expected += 2;
            end
          end
        else
          for (int variant = 0; variant < 2; variant++) begin
            real chance;
            bit [7:0] k;
            code_interferer_code(variant ? seed ^ 8'h80 : other, variant ? 8'd128 : 8'(rng.u32()));
            k = code_choose_k(code_lights[light], code_ambient[light], shots, 1, seed, tag + 8'd1, chance);
            code_interferer_run(code_lights[light], shots, 1, npoints, seed, k, 1, chance);
            expected += npoints;
            if (k != CODE_K_RESET) begin
              code_interferer_run(code_lights[light], shots, 1, npoints, seed, CODE_K_RESET, 0, -1.0);
              expected += npoints;
            end
          end
      end
      quiesce(400000);
      check_counters();
      code_interferer_judge(name);
      check(sb.points_checked == model.points.size() && sb.points_checked == expected,
            $sformatf("%0d points delivered of %0d, expected %0d", sb.points_checked, model.points.size(), expected));
      $display("%s: %0d cycles simulated", name, vif.cycle - start);
    endtask
