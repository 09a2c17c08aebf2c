package lrp_plant_pkg;
  import lrp_tb_common_pkg::*;

  localparam real TDC_LSB_NS = 0.0625;
  localparam real WINDOW_NS = 2047.9;
  localparam real LONG_WINDOW_NS = 4095.9;
  localparam real PI = 3.14159265358979;
  localparam real CODE_BIN_NS = 2.0;

  // Scanner on vif.scan_angle (2^16 per turn): a phase accumulator with 32 bits below the angle's LSB, driven at
  // every falling edge like the other inputs. The plant builds it with start_scanner(vif). set_rate (turns per
  // second, negative for the other way) or set_step (angle LSB per cycle), set_angle (the value driven at the next
  // edge), set_jitter (share of the rate, redrawn every so many cycles) and reverse_at (cycle) may follow at any time.
  // The jitter is drawn in every so many cycles, so it has a generator of its own.
  class lrp_scanner;
    virtual lrp_tb_if vif;
    lrp_rng rng;
    lrp_digest digest;
    bit [47:0] phase = '0;
    longint step = 0;
    longint step_now = 0;
    real jitter = 0.0;
    int jitter_every = 256;
    int jitter_left = 0;
    longint reversals[$];
    longint unsigned wraps = 0;

    function new(virtual lrp_tb_if vif, lrp_digest digest);
      this.vif = vif;
      this.digest = digest;
      rng = new("scanner");
    endfunction

    function void set_step(real lsb_per_cycle);
      step = longint'(lsb_per_cycle * 4294967296.0);
      step_now = step;
      jitter_left = 0;
    endfunction

    function void set_rate(real turns_per_s, real clock_hz = 1.0e9 / CLK_NS);
      set_step(turns_per_s * 65536.0 / clock_hz);
    endfunction

    function void set_angle(bit [15:0] angle);
      phase = {angle, 32'h0};
      digest.add(64'(angle));
    endfunction

    function void set_jitter(real share, int every = 256);
      jitter = share;
      jitter_every = (every < 1) ? 1 : every;
      jitter_left = 0;
      if (share == 0.0) step_now = step;
    endfunction

    function void reverse_at(longint cycle);
      reversals.push_back(cycle);
      reversals.sort();
    endfunction

    function bit [15:0] angle();
      return phase[47:32];
    endfunction

    function void advance();
      bit [47:0] previous;
      real share;
      previous = phase;
      while (reversals.size() > 0 && vif.cycle >= reversals[0]) begin
        void'(reversals.pop_front());
        step = -step;
        step_now = -step_now;
      end
      if (jitter != 0.0 && jitter_left <= 0) begin
        share = jitter * (2.0 * rng.uniform() - 1.0);
        step_now = step + longint'(real'(step) * share);
        digest.add(64'(step_now));
        jitter_left = jitter_every;
      end
      jitter_left--;
      phase = phase + 48'(step_now);
      // a wrap through zero in either direction
      if (step_now > 0 && phase < previous) wraps++;
      if (step_now < 0 && phase > previous) wraps++;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        vif.scan_angle <= angle();
        advance();
      end
    endtask
  endclass

  class lrp_plant;
    // scene, per channel: surfaces as round-trip time and mean detections per shot
    int n_surf[66];
    real surf_ns[66][4];
    real surf_photons[66][4];
    // receive channels that see the surface, 1 for a target of one channel
    int surf_span[66][4];
    real ambient_per_ns[66];

    // optics and detector
    real pulse_sigma_ns = 0.7;
    real jitter_sigma_ns = 0.05;
    real dead_time_ns = 4.0;
    bit first_photon = 0;

    // long range, with 16-bit timestamps to 4.096 us and timestamp bit 15 in bit 31 of the word
    bit long_range = 0;

    // temperature and drift, x = (temp - 25) / 100
    real temp_c = 25.0;
    real off0_ns[66];
    real off1_ns[66];
    real off2_ns[66];
    real gain1[66];
    real gain2[66];

    // cubic and sine terms, zero unless a test draws them with smooth_drift
    real off3_ns[66];
    real wave_ns[66];
    real wave_per_x[66];
    real wave_phase[66];
    real gain3[66];

    // reference path
    real ref_ns = 12.0;
    real ref_photons = 40.0;
    real ref_drift_ns = 0.2;
    bit ref_enable[2];
    real ref_extra_ns[2];
    int ref_double_every = 0;

    int unsigned shots = 0;

    // another lidar firing at our shot rate, seen by receive channels int_lo to int_hi
    bit int_on = 0;
    int int_lo = 0;
    int int_hi = -1;
    // arrival within our shot period, counted from the slot of our undelayed fire
    real int_phase_ns = 1200.0;
    // detections per shot and channel, 0 to 1
    real int_prob = 1.0;
    // a coded interferer fires its shot of our tag T after int_delay[T + int_tag_offset] time bins, a table the test
    // fills from the reference model's code
    bit int_coded = 0;
    int int_delay[256] = '{default: 0};
    bit [7:0] int_seed = 0;
    bit [7:0] int_tag_offset = 0;
    int unsigned int_measured = 0;

    // TDC faults: a dead channel sends nothing, a stuck one repeats one timestamp
    bit dead[66];
    int stuck_ts[66];

    lrp_scanner scanner;
    lrp_rng rng;
    // every shot's tag and event words, and the values driven on the scan angle from draws
    lrp_digest digest;

    function new();
      rng = new("plant");
      digest = new();
      for (int ch = 0; ch < 66; ch++) begin
        n_surf[ch] = 0;
        ambient_per_ns[ch] = 0.0;
        off0_ns[ch] = 0.2 + 1.0 * uniform();
        off1_ns[ch] = 0.6 * (uniform() - 0.5);
        off2_ns[ch] = 0.3 * (uniform() - 0.5);
        gain1[ch] = 200.0e-6 * (uniform() - 0.5);
        gain2[ch] = 100.0e-6 * (uniform() - 0.5);
      end
      ref_enable[0] = 1;
      ref_enable[1] = 1;
      ref_extra_ns[0] = 0.0;
      ref_extra_ns[1] = 0.0;
      foreach (dead[ch]) begin
        dead[ch] = 0;
        stuck_ts[ch] = -1;
      end
    endfunction

    function real uniform();
      return rng.uniform();
    endfunction

    // built on first use, until then the scan angle stays at its reset value
    task start_scanner(virtual lrp_tb_if vif);
      if (scanner != null) return;
      scanner = new(vif, digest);
      fork
        scanner.run();
      join_none
    endtask

    function real gauss();
      real u1 = uniform();
      real u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    endfunction

    function int poisson(real mean);
      real limit;
      real prod;
      int n;
      if (mean <= 0.0) return 0;
      if (mean > 30.0) begin
        n = int'(mean + $sqrt(mean) * gauss() + 0.5);
        return (n < 0) ? 0 : n;
      end
      limit = $exp(-mean);
      prod = uniform();
      n = 0;
      while (prod > limit) begin
        n++;
        prod = prod * uniform();
      end
      return n;
    endfunction

    function void add_surface(int ch, real range_m, real photons, int span = 1);
      if (n_surf[ch] >= 4) return;
      surf_ns[ch][n_surf[ch]] = 2.0 * range_m / 0.299792458;
      surf_photons[ch][n_surf[ch]] = photons;
      surf_span[ch][n_surf[ch]] = span;
      n_surf[ch]++;
    endfunction

    // a flat surface seen by channels ch_lo to ch_hi, tilted so that its range grows by slope_m per channel
    function void add_wall(int ch_lo, int ch_hi, real range_m, real slope_m, real photons);
      for (int ch = ch_lo; ch <= ch_hi; ch++)
      if (ch >= 0 && ch < 64) add_surface(ch, range_m + slope_m * (ch - ch_lo), photons, ch_hi - ch_lo + 1);
    endfunction

    // ambient light of every receive channel
    function void sun(real per_ns);
      for (int ch = 0; ch < 64; ch++) ambient_per_ns[ch] = per_ns;
    endfunction

    // surface of channel ch whose measured time lies within tol_ns of t_ns, -1 for none
    function int surface_at(int ch, real t_ns, real tol_ns);
      int best = -1;
      real best_d = tol_ns;
      for (int s = 0; s < n_surf[ch]; s++) begin
        real d = measured_ns(ch, surf_ns[ch][s]) - t_ns;
        if (d < 0.0) d = -d;
        if (d <= best_d) begin
          best = s;
          best_d = d;
        end
      end
      return best;
    endfunction

    function lrp_plant copy_scene();
      lrp_plant c = new();
      c.n_surf = n_surf;
      c.surf_ns = surf_ns;
      c.surf_photons = surf_photons;
      c.surf_span = surf_span;
      c.ambient_per_ns = ambient_per_ns;
      c.temp_c = temp_c;
      c.off0_ns = off0_ns;
      c.off1_ns = off1_ns;
      c.off2_ns = off2_ns;
      c.off3_ns = off3_ns;
      c.wave_ns = wave_ns;
      c.wave_per_x = wave_per_x;
      c.wave_phase = wave_phase;
      c.gain1 = gain1;
      c.gain2 = gain2;
      c.gain3 = gain3;
      return c;
    endfunction

    function void clear_scene();
      foreach (n_surf[ch]) begin
        n_surf[ch] = 0;
        ambient_per_ns[ch] = 0.0;
      end
    endfunction

    function int temp_code();
      int code = int'((temp_c + 40.0) / 165.0 * 4095.0 + 0.5);
      if (code < 0) code = 0;
      if (code > 4095) code = 4095;
      return code;
    endfunction

    // offset drift of one channel without its constant part
    function real offset_drift_ns(int ch, real x);
      return off1_ns[ch] * x + off2_ns[ch] * x * x + off3_ns[ch] * x * x * x +
          wave_ns[ch] * $sin(wave_per_x[ch] * x + wave_phase[ch]);
    endfunction

    function real gain_drift(int ch, real x);
      return gain1[ch] * x + gain2[ch] * x * x + gain3[ch] * x * x * x;
    endfunction

    // measured time of a true time on one channel
    // The terms are summed from the constant up, as before the cubic and sine terms were added, so that a plant
    // without them measures bit for bit the same times.
    function real measured_ns(int ch, real t);
      real x = (temp_c - 25.0) / 100.0;
      real g = 1.0 + gain1[ch] * x + gain2[ch] * x * x + gain3[ch] * x * x * x;
      real o = off0_ns[ch] + off1_ns[ch] * x + off2_ns[ch] * x * x + off3_ns[ch] * x * x * x +
          wave_ns[ch] * $sin(wave_per_x[ch] * x + wave_phase[ch]);
      if (ch >= 64) o = o + ref_drift_ns * x;
      return t * g + o;
    endfunction

    // peak to peak of a channel's offset (gain = 0) or gain drift (gain = 1) over [x0, x1]
    function real drift_span(int ch, bit gain, real x0, real x1);
      real lo = 1.0e30;
      real hi = -1.0e30;
      for (int i = 0; i <= 1000; i++) begin
        real x = x0 + (x1 - x0) * i / 1000.0;
        real v = gain ? gain_drift(ch, x) : offset_drift_ns(ch, x);
        if (v < lo) lo = v;
        if (v > hi) hi = v;
      end
      return hi - lo;
    endfunction

    function real signed_uniform(real lo, real hi);
      real v = lo + (hi - lo) * uniform();
      return (rng.range(1, 0) == 1) ? v : -v;
    endfunction

    // One smooth drift shape per channel over [x0, x1]: linear, square, cubic and sine terms scaled to
    // offset_pp_ns peak to peak, and linear, square and cubic gain terms scaled to gain_pp. Both reference
    // channels share one path drift of ref_pp_ns, also with a sine term, and keep their gains.
    function void smooth_drift(real x0, real x1, real offset_pp_ns, real gain_pp, real ref_pp_ns);
      for (int ch = 0; ch < 66; ch++) begin
        real scale;
        if (ch == 65) begin
          off1_ns[ch] = off1_ns[64];
          off2_ns[ch] = off2_ns[64];
          off3_ns[ch] = off3_ns[64];
          wave_ns[ch] = wave_ns[64];
          wave_per_x[ch] = wave_per_x[64];
          wave_phase[ch] = wave_phase[64];
          break;
        end
        off1_ns[ch] = signed_uniform(0.0, 1.0);
        off2_ns[ch] = signed_uniform(0.3, 1.0);
        off3_ns[ch] = signed_uniform(0.5, 1.5);
        wave_ns[ch] = 0.2 + 0.2 * uniform();
        wave_per_x[ch] = 2.0 * PI * (0.5 + uniform()) / (x1 - x0);
        wave_phase[ch] = 2.0 * PI * uniform();
        scale = ((ch < 64) ? offset_pp_ns : ref_pp_ns) / drift_span(ch, 0, x0, x1);
        off1_ns[ch] *= scale;
        off2_ns[ch] *= scale;
        off3_ns[ch] *= scale;
        wave_ns[ch] *= scale;
        if (ch < 64) begin
          gain1[ch] = signed_uniform(0.0, 1.0);
          gain2[ch] = signed_uniform(0.3, 1.0);
          gain3[ch] = signed_uniform(0.5, 1.5);
          scale = gain_pp / drift_span(ch, 1, x0, x1);
          gain1[ch] *= scale;
          gain2[ch] *= scale;
          gain3[ch] *= scale;
        end
      end
      ref_drift_ns = 0.0;
    endfunction

    function real window_ns();
      return long_range ? LONG_WINDOW_NS : WINDOW_NS;
    endfunction

    function void channel_arrivals(int ch, real fire_ns, ref real t[$]);
      int n;
      t.delete();
      if (ch < 64) begin
        for (int s = 0; s < n_surf[ch]; s++) begin
          n = poisson(surf_photons[ch][s]);
          repeat (n) t.push_back(fire_ns + surf_ns[ch][s] + pulse_sigma_ns * gauss());
        end
      end else if (ref_enable[ch-64]) begin
        n = poisson(ref_photons);
        repeat (n) t.push_back(fire_ns + ref_ns + ref_extra_ns[ch-64] + 0.4 * gauss());
        if (ref_double_every > 0 && shots % ref_double_every == 0) begin
          repeat (n) t.push_back(fire_ns + ref_ns + 30.0 + 0.4 * gauss());
        end
      end
      n = poisson(ambient_per_ns[ch] * window_ns());
      repeat (n) t.push_back(window_ns() * uniform());
      t.sort();
    endfunction

    // interferer pulse of one shot in our timestamp frame, our fire delayed by delay bins
    function real int_arrival_ns(bit [7:0] tag, int delay);
      real a = int_phase_ns - CODE_BIN_NS * delay + jitter_sigma_ns * gauss();
      if (int_coded) a += CODE_BIN_NS * int_delay[8'(tag + int_tag_offset)];
      return a;
    endfunction

    // Detections outside the frame are dropped here, before the dead time, because the detector is
    // not armed outside its frame.
    function void add_interferer(int ch, real pulse_ns, ref real t[$]);
      real a;
      if (ch < int_lo || ch > int_hi || ch >= 64) return;
      if (uniform() >= int_prob) return;
      a = pulse_ns + pulse_sigma_ns * gauss();
      if (a < 0.0 || a >= window_ns()) return;
      t.push_back(a);
      t.sort();
      int_measured++;
    endfunction

    // one shot: event words of every channel, in timestamp order, our fire delayed by delay time bins
    function void gen_shot(bit [7:0] tag, ref bit [31:0] words[$], input int delay = 0);
      real fire_ns = jitter_sigma_ns * gauss();
      real int_ns = int_on ? int_arrival_ns(tag, delay) : 0.0;
      real t[$];
      bit [31:0] ev[$];
      real last;
      real m;
      int ts;
      real span_ns = long_range ? 4096.0 : 2048.0;
      int ts_max = long_range ? 65535 : 32767;
      words.delete();
      for (int ch = 0; ch < 66; ch++) begin
        channel_arrivals(ch, fire_ns, t);
        if (int_on) add_interferer(ch, int_ns, t);
        last = -1.0e9;
        foreach (t[i]) begin
          if (t[i] < last + dead_time_ns) continue;
          last = t[i];
          m = measured_ns(ch, t[i]);
          if (m < 0.0 || m >= span_ns) continue;
          ts = int'($floor(m / TDC_LSB_NS));
          if (ts > ts_max || dead[ch]) continue;
          if (stuck_ts[ch] >= 0) ts = stuck_ts[ch];
          if (long_range) ev.push_back(ev_word_long(1'b0, tag, 7'(ch), 16'(ts)));
          else ev.push_back(ev_word(2'b00, tag, 7'(ch), 15'(ts)));
          if (first_photon) break;
        end
      end
      // Order by timestamp as a serializer would deliver them, and by the whole word among equal timestamps,
      // because the sort need not be stable and would leave the order of such words to the simulator.
      if (long_range) ev.sort() with ({item[31], item[14:0], item});
      else ev.sort() with ({item[14:0], item});
      words = ev;
      fold_shot(tag, words);
      shots++;
    endfunction

    function void fold_shot(bit [7:0] tag, const ref bit [31:0] words[$]);
      digest.add(64'(tag));
      foreach (words[i]) digest.add(64'(words[i]));
    endfunction
  endclass

endpackage
