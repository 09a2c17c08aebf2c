module tb_cal;
  import lrp_pkg::*;

  localparam int POINTS = 64;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SNAP_CYCLES = 160;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  ctx_t          [  CONTEXTS-1:0] ctx;
  logic                           point_start;
  logic          [     CTX_W-1:0] point_ctx;
  logic                           running;
  logic                           ref_valid;
  ref_res_t                       ref_res;
  logic                           meas_valid;
  echo_meas_t                     meas;
  logic                           rec_valid;
  cand_rec_t                      rec;
  logic                           tbl_load_start;
  logic                           tbl_wr_valid;
  tbl_wr_t                        tbl_wr;
  logic                           tbl_load_done;
  logic                           tbl_rd_req;
  logic          [TBL_ADDR_W-1:0] tbl_rd_addr;
  logic                           tbl_rd_shadow;
  logic                           tbl_rd_valid;
  logic          [          31:0] tbl_rd_data;
  logic                           shadow_ready;
  logic                           factory_busy;
  logic                           cal_done;
  logic                           cal_err;
  logic          [  CHANNELS-1:0] cal_fail;
  logic                           drift_pulse;
  logic                           tbl_hold;
  logic                           factory_start;
  logic                           ref_ecc;
  ecc_cfg_t                       ecc_cfg;
  ecc_inj_t                       ecc_inj;
  ecc_ev_t                        ev_table;
  ecc_ev_t                        ev_coef;
  ecc_inj_done_t                  inj_done_table;
  ecc_inj_done_t                  inj_done_coef;
  logic                           clear_done;

  always #1 clk = !clk;

  lrp_cal dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ctx           (ctx),
      .i_point_start   (point_start),
      .i_point_ctx     (point_ctx),
      .i_running       (running),
      .i_ref_valid     (ref_valid),
      .i_ref           (ref_res),
      .i_ref_ecc       (ref_ecc),
      .i_meas_valid    (meas_valid),
      .i_meas          (meas),
      .o_rec_valid     (rec_valid),
      .o_rec           (rec),
      .i_tbl_load_start(tbl_load_start),
      .i_tbl_wr_valid  (tbl_wr_valid),
      .i_tbl_wr        (tbl_wr),
      .i_tbl_load_done (tbl_load_done),
      .o_tbl_hold      (tbl_hold),
      .i_tbl_rd_req    (tbl_rd_req),
      .i_tbl_rd_addr   (tbl_rd_addr),
      .i_tbl_rd_shadow (tbl_rd_shadow),
      .o_tbl_rd_valid  (tbl_rd_valid),
      .o_tbl_rd_data   (tbl_rd_data),
      .i_factory_start (factory_start),
      .i_target_t      (tgt),
      .o_shadow_ready  (shadow_ready),
      .o_factory_busy  (factory_busy),
      .o_cal_done      (cal_done),
      .o_cal_err       (cal_err),
      .o_cal_fail      (cal_fail),
      .o_drift         (drift_pulse),
      .i_ecc_cfg       (ecc_cfg),
      .i_ecc_inj       (ecc_inj),
      .o_tbl_ecc_ev    (ev_table),
      .o_tbl_inj_done  (inj_done_table),
      .o_coef_ecc_ev   (ev_coef),
      .o_coef_inj_done (inj_done_coef),
      .o_tbl_clear_done(clear_done)
  );

  int unsigned        errors = 0;
  int unsigned        checks = 0;
  int unsigned        echo_checks = 0;
  int unsigned        drift_points = 0;
  int unsigned        drift_pulses = 0;
  int unsigned        clamped_points = 0;
  int unsigned        lost_points = 0;
  int unsigned        lone_points = 0;
  int unsigned        zoom_points = 0;
  int unsigned        short_points = 0;
  int unsigned        zoom_echoes = 0;
  int unsigned        zoom_wide = 0;
  int unsigned        dt_sat             [       2] = '{0, 0};
  int                 cycles = 0;
  int                 load_words = 0;
  int                 held_loads = 0;

  // table model: two copies, index of the active one, shadow ready
  logic        [31:0] table_model        [       2]           [   TBL_WORDS];
  int                 active = 0;
  bit                 ready = 0;
  bit                 loaded             [       2] = '{0, 0};

  // snapshot model per context
  longint             snap_off           [CONTEXTS]           [    CHANNELS];
  longint             snap_gain          [CONTEXTS]           [    CHANNELS];
  longint             snap_walk          [CONTEXTS]           [WALK_ENTRIES];
  bit                 snap_clamped       [CONTEXTS];

  // point results per context
  longint             pt_t_use           [CONTEXTS];
  bit                 pt_lost            [CONTEXTS];
  bit                 pt_fault           [CONTEXTS];
  bit                 pt_drift           [CONTEXTS];
  int                 pt_missing         [CONTEXTS];
  int                 pt_double          [CONTEXTS];

  // drift filter model, with the table epoch of every set and of the filter's last update
  longint             filt = 0;
  bit                 filt_valid = 0;
  int                 tbl_epoch = 0;
  int                 snap_epoch         [CONTEXTS];
  int                 filt_epoch = 0;
  int                 epoch_restarts = 0;
  int                 force_have = -1;
  // kind of the next points: -1 random, 0 without zoom, 1 zoom, 2 ZOOM_SHORT
  int                 force_zoom = -1;
  bit                 low_nominal = 0;
  bit                 tail_point = 0;

  cand_rec_t          expect_q           [       $];

  localparam logic [ECC_CODE_MAX-1:0] TABLE_SINGLE = ECC_CODE_MAX'(1) << 3;
  // a double flip of two check bits leaves the data bits as written
  localparam logic [ECC_CODE_MAX-1:0] TABLE_DOUBLE = ECC_CODE_MAX'(3) << 32;
  localparam logic [ECC_CODE_MAX-1:0] COEF_DOUBLE = ECC_CODE_MAX'(3) << OFFS_I_W;

  // memory protection model: words of each copy that read as uncorrectable, injections to take in the next
  // load, the snapshot's channel marks, coefficient words with a double flip, and the events seen
  bit                          tbl_ue              [       2] [  TBL_WORDS];
  logic     [ECC_CODE_MAX-1:0] load_inj            [int];
  bit                          snap_ecc_chan       [CONTEXTS] [RX_CHANNELS];
  bit                          snap_ecc_all        [CONTEXTS];
  bit                          coef_ue             [CONTEXTS] [RX_CHANNELS];
  bit                          pt_ecc              [CONTEXTS];
  bit                          ref_ecc_next = 0;
  longint                      ev_table_ce = 0;
  longint                      ev_table_ue = 0;
  longint                      ev_coef_ce = 0;
  longint                      ev_coef_ue = 0;
  longint                      coef_ue_reads = 0;
  int                          last_ev_cycle = 0;
  int                          last_req_cycle = 0;
  int                          last_ue_inst = -1;
  int                          last_ue_word = -1;
  int                          ecc_points = 0;
  int                          ecc_channels = 0;
  int                          scrub_cancels = 0;
  int                          e4_chan = -1;
  int                          force_k = -1;
  int                          fac_ref_ecc_p = -1;
  bit                          e4_pending = 0;
  bit                          load_slow = 0;
  int                          echo_chan = -1;
  bit                          coef_inj_run = 0;

  // factory run model
  longint                      last_uncal;
  ref_res_t                    last_ref;
  logic     [            15:0] tgt = '0;
  int                          factory_written = 0;
  bit                          factory_on = 0;
  bit                          fixed_temp = 0;
  int                          fixed_base;
  int                          fixed_shift;
  int                          fixed_value;
  bit                          factory_last = 0;
  bit                          factory_first = 0;
  longint                      fac_sum             [CHANNELS];
  int                          fac_count           [CHANNELS];
  int                          fac_points;
  bit                          best_valid;
  int                          best_sig;
  longint                      best_value;
  int                          done_pulses = 0;
  int                          err_pulses = 0;
  int                          fac_ranked_out = 0;
  int                          fac_dropped_out = 0;
  int                          fac_ties = 0;
  int                          fac_eight = 0;

  function automatic longint sext16(logic [15:0] v);
    return longint'($signed(v));
  endfunction

  // arithmetic shift right of a signed value, floor
  function automatic longint asr(longint v, int s);
    return v >>> s;
  endfunction

  task automatic model_snapshot(int c);
    longint d;
    int s;
    longint top;
    int k;
    longint w;
    snap_ecc_all[c] = 0;
    for (int ch = 0; ch < RX_CHANNELS; ch++) begin
      snap_ecc_chan[c][ch] = 0;
      coef_ue[c][ch] = 0;
    end
    for (int i = 0; i < WALK_ENTRIES / 2; i++) if (tbl_ue[active][TBL_ROWS+i]) snap_ecc_all[c] = 1;
    s   = ctx[c].cfg.t_shift;
    d   = longint'(ctx[c].temp) - longint'(ctx[c].cfg.t_base);
    top = 15 << s;
    if (d < 0) begin
      k = 0;
      w = 0;
      snap_clamped[c] = 1;
    end else if (d >= top) begin
      k = 15;
      w = 0;
      snap_clamped[c] = d > top;
    end else begin
      k = int'(d >> s);
      w = d & ((1 << s) - 1);
      snap_clamped[c] = 0;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [31:0] lo_word;
      logic [31:0] hi_word;
      lo_word = table_model[active][ch*16+k];
      hi_word = table_model[active][ch*16+(k<15?k+1 : 15)];
      snap_off[c][ch] = 16 * sext16(lo_word[15:0]) +
          asr(16 * (sext16(hi_word[15:0]) - sext16(lo_word[15:0])) * w, s);
      snap_gain[c][ch] = 16 * sext16(lo_word[31:16]) +
          asr(16 * (sext16(hi_word[31:16]) - sext16(lo_word[31:16])) * w, s);
      if (tbl_ue[active][ch*16+k] || tbl_ue[active][ch*16+(k<15?k+1 : 15)]) begin
        if (ch < RX_CHANNELS) snap_ecc_chan[c][ch] = 1;
        else snap_ecc_all[c] = 1;
      end
    end
    for (int j = 0; j < WALK_ENTRIES; j++) begin
      logic [31:0] word;
      word = table_model[active][TBL_ROWS+j/2];
      snap_walk[c][j] = sext16(j % 2 ? word[31:16] : word[15:0]);
    end
    if (snap_clamped[c]) clamped_points++;
  endtask

  task automatic model_reference(ref_res_t r);
    int c;
    longint nom64, nom65, t_ref, t_nom, t_use, margin, e, d;
    bit track_on;
    c = r.ctx;
    nom64 = snap_off[c][64];
    nom65 = snap_off[c][65];
    t_nom = asr(nom64 + nom65, 5);
    case (r.have)
      2'b11:   t_ref = (longint'(r.ch_time[0]) + longint'(r.ch_time[1])) >> 1;
      2'b01:   t_ref = longint'(r.ch_time[0]) + asr(nom65 - nom64, 5);
      2'b10:   t_ref = longint'(r.ch_time[1]) + asr(nom64 - nom65, 5);
      default: t_ref = t_nom;
    endcase
    if (r.have == 2'b00) lost_points++;
    if (r.have == 2'b01 || r.have == 2'b10) lone_points++;
    track_on = ctx[c].cfg.track && !ctx[c].factory;
    pt_drift[c] = 0;
    // an all-channel ECC point leaves the filter alone, as a point without a reference does
    pt_ecc[c] = snap_ecc_all[c] || ref_ecc_next;
    if (pt_ecc[c]) ecc_points++;
    if (!track_on) begin
      filt_valid = 0;
      t_use = t_ref;
    end else if (r.have == 2'b00 || pt_ecc[c]) begin
      t_use = t_ref;
    end else begin
      // the filter follows the deviation from the nominal of the point's own set
      e = t_ref - t_nom;
      if (filt_valid && snap_epoch[c] != filt_epoch) epoch_restarts++;
      if (!filt_valid || snap_epoch[c] != filt_epoch) begin
        filt = e * 4096;
        filt_valid = 1;
      end else begin
        filt = filt + asr(e * 4096 - filt, ctx[c].cfg.track_shift);
      end
      filt_epoch = snap_epoch[c];
      d = asr(filt + 2048, 12);
      t_use = t_nom + d;
      margin = longint'(ctx[c].cfg.track_margin);
      pt_drift[c] = d > margin || -d > margin;
    end
    if (pt_drift[c]) drift_points++;
    pt_t_use[c] = t_use;
    pt_lost[c] = r.have == 2'b00;
    pt_missing[c] = r.missing;
    pt_double[c] = r.double_pulse;
    pt_fault[c] = r.missing != 0 || r.double_pulse != 0;
  endtask

  function automatic cand_rec_t model_item(echo_meas_t m);
    cand_rec_t e;
    int c;
    longint u, j, w, walk_i, dt, x, ws, n, lim;
    c = m.ctx;
    e = '0;
    e.ctx = m.ctx;
    e.chan = m.chan;
    e.last = m.last;
    e.has_echo = m.has_echo;
    e.dropped = m.dropped;
    e.rank = m.rank;
    e.flags.ref_lost = pt_lost[c];
    e.flags.ref_fault = pt_fault[c];
    e.flags.temp_clamped = snap_clamped[c];
    e.flags.drift = pt_drift[c];
    e.flags.saturated = m.flags.saturated;
    e.flags.no_block = m.flags.no_block;
    e.flags.tag_err = ctx[c].flags.tag_err;
    e.flags.marker_err = ctx[c].flags.marker_err;
    e.flags.event_err = ctx[c].flags.event_err;
    e.flags.pileup_sat = m.flags.pileup_sat;
    e.flags.floor_hit = m.flags.floor_hit;
    e.flags.factory = ctx[c].factory;
    e.flags.zoom_short = ctx[c].zoom_short;
    e.flags.cal_ecc = snap_ecc_all[c] || snap_ecc_chan[c][m.chan];
    if (m.has_echo && !m.dropped && coef_ue[c][m.chan]) begin
      e.flags.cal_ecc = 1;
      coef_ue_reads++;
    end
    e.bsum = m.bsum;
    e.ref_missing = 8'(pt_missing[c]);
    e.ref_double = 8'(pt_double[c]);
    e.time16 = m.time16;
    e.sig = m.sig;
    e.width = m.width;
    if (!m.has_echo || m.dropped) return e;
    ws = ctx[c].cfg.walk_shift;
    // N is the fine-shot count in a zoom point
    n  = ctx[c].cfg.zoom ? longint'(ctx[c].n_fine) : longint'(ctx[c].cfg.shots);
    u  = (16 * longint'(m.sig)) / n;
    j  = u >> ws;
    w  = u & ((1 << ws) - 1);
    if (j >= 31) begin
      walk_i = 16 * snap_walk[c][31];
    end else begin
      walk_i = 16 * snap_walk[c][j] + asr(16 * (snap_walk[c][j+1] - snap_walk[c][j]) * w, int'(ws));
    end
    dt  = longint'(m.time16) - pt_t_use[c];
    lim = ctx[c].cfg.zoom ? 1 << 21 : 1 << 20;
    if (dt > lim - 1 || dt < -lim) dt_sat[ctx[c].cfg.zoom]++;
    else if (ctx[c].cfg.zoom && (dt >= 1 << 20 || dt < -(1 << 20))) zoom_wide++;
    if (dt > lim - 1) dt = lim - 1;
    if (dt < -lim) dt = -lim;
    if (ctx[c].cfg.zoom) zoom_echoes++;
    x = 16 * dt + asr(snap_gain[c][m.chan] * dt, 19) - snap_off[c][m.chan] - walk_i;
    e.range16 = RANGE_W'(asr(x + 8, 4));
    last_uncal = asr(x + snap_off[c][m.chan] + 8, 4);
    return e;
  endfunction

  // table image generation
  task automatic random_image(output logic [31:0] image[TBL_WORDS]);
    int base_off;
    int base_gain;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      base_off = $urandom_range(0, 4) == 0 ? int'($urandom_range(0, 65535)) - 32768 :
          int'($urandom_range(0, 4000)) - 2000;
      base_gain = $urandom_range(0, 4) == 0 ? int'($urandom_range(0, 65535)) - 32768 :
          int'($urandom_range(0, 2000)) - 1000;
      if (ch >= RX_CHANNELS) base_off = 16000 + int'($urandom_range(0, 4000));
      if (ch >= RX_CHANNELS && low_nominal) base_off = -32000 + int'($urandom_range(0, 200));
      for (int k = 0; k < BREAKPOINTS; k++) begin
        int off;
        int gain;
        off  = base_off + k * (int'($urandom_range(0, 60)) - 30);
        gain = base_gain + k * (int'($urandom_range(0, 200)) - 100);
        // the nominal reference times of a low table stay low at every breakpoint
        if ($urandom_range(0, 20) == 0 && !(ch >= RX_CHANNELS && low_nominal))
          off = int'($urandom_range(0, 65535)) - 32768;
        if ($urandom_range(0, 20) == 0) gain = int'($urandom_range(0, 65535)) - 32768;
        if (off > 32767) off = 32767;
        if (off < -32768) off = -32768;
        if (gain > 32767) gain = 32767;
        if (gain < -32768) gain = -32768;
        image[ch*16+k] = {16'(gain), 16'(off)};
      end
    end
    for (int j = 0; j < WALK_ENTRIES / 2; j++) begin
      image[TBL_ROWS+j] = {
        16'(int'($urandom_range(0, 3000)) - 1500), 16'(int'($urandom_range(0, 3000)) - 1500)
      };
      if ($urandom_range(0, 8) == 0) image[TBL_ROWS+j] = $urandom();
    end
  endtask

  // table load through the load port; the model follows the swap rules
  task automatic load_table();
    logic [31:0] image[TBL_WORDS];
    random_image(image);
    if (load_inj.exists(0)) ecc_inj <= '{arm: 1'b1, cls: ECC_TABLE, mask: load_inj[0]};
    tbl_load_start <= 1'b1;
    load_words = 0;
    @(posedge clk);
    tbl_load_start <= 1'b0;
    ready = 0;
    // the first word waits for the snapshots that were in flight at the start
    @(posedge clk);
    if (tbl_hold) held_loads++;
    while (tbl_hold) @(posedge clk);
    for (int i = 0; i < TBL_WORDS; i++) begin
      tbl_ue[1-active][i] = load_inj.exists(i) && $countones(load_inj[i]) == 2;
      // a slow load leaves three cycles of four free
      while ($urandom_range(
          0, 3
      ) < (load_slow ? 3 : 1)) begin
        tbl_wr_valid <= 1'b0;
        @(posedge clk);
      end
      // an injection is armed with the write ahead of its word, since the table registers the arming
      if (load_inj.exists(i + 1)) ecc_inj <= '{arm: 1'b1, cls: ECC_TABLE, mask: load_inj[i+1]};
      else if (load_inj.exists(i - 1)) ecc_inj <= '0;
      tbl_wr_valid <= 1'b1;
      tbl_wr.addr  <= TBL_ADDR_W'(i);
      tbl_wr.data  <= image[i];
      table_model[1-active][i] = image[i];
      load_words = i + 1;
      @(posedge clk);
    end
    tbl_wr_valid  <= 1'b0;
    tbl_load_done <= 1'b1;
    ecc_inj       <= '0;
    load_inj.delete();
    @(posedge clk);
    tbl_load_done <= 1'b0;
    ready = 1;
    loaded[1-active] = 1;
  endtask

  // table clear: both copies read as zero from cycle 1,072, and a read-back asked for during the clear waits
  task automatic check_clear();
    int n;
    int rb_cycle;
    n = 0;
    rb_cycle = 0;
    tbl_rd_req <= 1'b0;
    forever begin
      @(negedge clk);
      n++;
      if (clear_done) break;
      if (n == 100) begin
        tbl_rd_req <= 1'b1;
        tbl_rd_addr <= TBL_ADDR_W'(TBL_WORDS - 1);
        tbl_rd_shadow <= 1'b1;
      end else begin
        tbl_rd_req <= 1'b0;
      end
      if (tbl_rd_valid && rb_cycle == 0) rb_cycle = n;
    end
    checks++;
    if (n != TBL_WORDS) begin
      errors++;
      $error("table clear ended in cycle %0d, expected %0d", n, TBL_WORDS);
    end
    while (!tbl_rd_valid) begin
      @(negedge clk);
      n++;
    end
    checks++;
    if (rb_cycle != 0 || n < TBL_WORDS + 4 || tbl_rd_data !== '0) begin
      errors++;
      $error("read-back during the clear: data %h in cycle %0d", tbl_rd_data,
             rb_cycle != 0 ? rb_cycle : n);
    end
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < TBL_WORDS; w++) table_model[b][w] = '0;
      loaded[b] = 1;
    end
    read_back(20);
  endtask

  task automatic read_back(int n);
    for (int i = 0; i < n; i++) begin
      int addr;
      bit shadow;
      logic [31:0] want;
      addr   = $urandom_range(0, TBL_WORDS - 1);
      shadow = 1'($urandom_range(0, 1));
      want   = table_model[shadow?1-active : active][addr];
      tbl_rd_req <= 1'b1;
      tbl_rd_addr <= TBL_ADDR_W'(addr);
      tbl_rd_shadow <= shadow;
      @(posedge clk);
      tbl_rd_req <= 1'b0;
      while (!tbl_rd_valid) @(posedge clk);
      if (!loaded[shadow?1-active : active]) continue;
      checks++;
      if (tbl_rd_data !== want) begin
        errors++;
        $error("read-back word %0d shadow %0d: got %h, expected %h", addr, shadow, tbl_rd_data,
               want);
      end
      @(posedge clk);
    end
  endtask

  task automatic start_point(int c, int p);
    int base;
    int shift;
    int span;
    int temp;
    int shots;
    int fine;
    bit zoom;
    // configuration of the context as latched at the point start
    shots = $urandom_range(8, 256);
    ctx[c].cfg.walk_shift <= 3'($urandom_range(0, 7));
    ctx[c].cfg.echoes <= 3'($urandom_range(1, MAX_ECHOES));
    // mostly inside the table, sometimes on or beyond its ends
    base  = $urandom_range(0, 2000);
    shift = $urandom_range(0, 8);
    span  = 15 << shift;
    case ($urandom_range(
        0, 5
    ))
      0: temp = base - $urandom_range(1, 40);
      1: temp = base + span + $urandom_range(0, 1);
      2: temp = base + span + $urandom_range(2, 300);
      default: temp = base + $urandom_range(0, span - 1);
    endcase
    if (temp < 0) temp = 0;
    if (temp > 4095) temp = 4095;
    if (fixed_temp) begin
      base  = fixed_base;
      shift = fixed_shift;
      temp  = fixed_value;
    end
    ctx[c].cfg.t_base <= TEMP_W'(base);
    ctx[c].cfg.t_shift <= 4'(shift);
    ctx[c].temp <= TEMP_W'(temp);
    ctx[c].cfg.track <= p % 16 < 12;
    ctx[c].cfg.track_shift <= 4'($urandom_range(0, 12));
    ctx[c].cfg.track_margin <= 16'($urandom_range(
        0, 3
    ) == 0 ? $urandom_range(
        0, 65535
    ) : $urandom_range(
        0, 400
    ));
    ctx[c].flags <= pt_flags_t'($urandom_range(0, 7));
    // a zoom point has at least four coarse shots and one guard shot, its fine-shot count is known at the close
    zoom = force_zoom < 0 ? $urandom_range(0, 2) == 0 : force_zoom != 0;
    fine = force_zoom == 2 ? 0 :
        force_zoom < 0 && $urandom_range(0, 5) == 0 ? 0 : $urandom_range(1, shots - 5);
    if (!zoom) fine = 0;
    ctx[c].cfg.shots <= SHOTS_W'(shots);
    ctx[c].cfg.zoom <= zoom;
    ctx[c].n_fine <= SHOTS_W'(fine);
    ctx[c].zoom_short <= zoom && fine == 0;
    if (zoom) zoom_points++;
    if (zoom && fine == 0) short_points++;
    ctx[c].factory <= factory_on;
    ctx[c].factory_last <= factory_last;
    point_start <= 1'b1;
    point_ctx <= CTX_W'(c);
    factory_start <= factory_first;
    @(posedge clk);
    point_start   <= 1'b0;
    factory_start <= 1'b0;
    if (ready) begin
      active = 1 - active;
      ready  = 0;
      tbl_epoch++;
    end
    snap_epoch[c] = tbl_epoch;
    model_snapshot(c);
  endtask

  task automatic send_reference(int c, int p);
    ref_res_t r;
    longint nom64, nom65, drift;
    nom64 = snap_off[c][64] >>> 4;
    nom65 = snap_off[c][65] >>> 4;
    drift = (p * 37) % 700 - 100;
    r = '0;
    r.ctx = CTX_W'(c);
    r.have = 2'($urandom_range(0, 7) == 0 ? $urandom_range(0, 2) : 3);
    if (force_have >= 0) r.have = 2'(force_have);
    r.ch_time[0] = TIME_W'(nom64 + drift + $urandom_range(0, 40));
    r.ch_time[1] = TIME_W'(nom65 + drift + $urandom_range(0, 40));
    if ($urandom_range(0, 15) == 0) r.ch_time[0] = TIME_W'($urandom());
    // reference times are those of a point without zoom, below 2^20
    r.ch_time[0][TIME_W-1] = 1'b0;
    r.ch_time[1][TIME_W-1] = 1'b0;
    if (!r.have[0]) r.ch_time[0] = '0;
    if (!r.have[1]) r.ch_time[1] = '0;
    r.missing = 8'($urandom_range(0, 2) == 0 ? $urandom_range(0, 255) : 0);
    r.double_pulse = 8'($urandom_range(0, 2) == 0 ? $urandom_range(0, 255) : 0);
    ref_valid <= 1'b1;
    ref_res   <= r;
    ref_ecc   <= ref_ecc_next;
    @(posedge clk);
    ref_valid <= 1'b0;
    ref_ecc   <= 1'b0;
    model_reference(r);
    last_ref = r;
  endtask

  // Every channel sends up to eight candidates in time order with their ranks in any order. The
  // channel's echo is the strongest of the candidates with rank < ECHOES that were not dropped, the
  // first in time order on a tie.
  task automatic send_factory_items(int c, bit lost);
    int echoes;
    echoes = int'(ctx[c].cfg.echoes);
    for (int ch = 0; ch < RX_CHANNELS; ch++) begin
      int n;
      int ranks[$];
      int strongest_out;
      bit chan_ecc;
      chan_ecc = 0;
      n = $urandom_range(0, 1) == 0 ? $urandom_range(0, CANDIDATES) : $urandom_range(0, 3);
      if (ctx[c].zoom_short) n = 0;
      // a chosen channel has an echo in every point that can have one
      if (ch == echo_chan && n == 0 && !ctx[c].zoom_short) n = 1;
      if (n == CANDIDATES) fac_eight++;
      for (int i = 0; i < n; i++) ranks.push_back(i);
      ranks.shuffle();
      best_valid = 0;
      strongest_out = -1;
      for (int i = 0; i < (n == 0 ? 1 : n); i++) begin
        echo_meas_t m;
        cand_rec_t  e;
        bit         eligible;
        m = '0;
        m.ctx = CTX_W'(c);
        m.chan = CH_W'(ch);
        m.last = i == (n == 0 ? 1 : n) - 1;
        m.has_echo = n != 0;
        m.rank = n == 0 ? '0 : CAND_RANK_W'(ranks[i]);
        m.dropped = m.has_echo && $urandom_range(0, 7) == 0 && ch != echo_chan;
        m.bsum = BSUM_W'($urandom());
        if (m.has_echo && !m.dropped) begin
          m.time16 = echo_time(
              c,
              pt_t_use[c] + (ctx[c].cfg.zoom ? 30000 : 5000) * ch + 30 * i + $urandom_range(
                  0, 20)
          );
          m.sig =
              SIG_W'(best_valid && $urandom_range(0, 3) == 0 ? best_sig : $urandom_range(0, 4000));
          m.width = WIDTH_W'($urandom_range(0, 4000));
        end
        e = model_item(m);
        chan_ecc = chan_ecc || e.flags.cal_ecc || e.flags.hist_ecc;
        eligible = m.has_echo && !m.dropped && int'(m.rank) < echoes;
        if (!lost && m.has_echo && !eligible && (m.dropped || int'(m.sig) > strongest_out)) begin
          if (m.dropped) fac_dropped_out++;
          else strongest_out = int'(m.sig);
        end
        if (!lost && eligible && best_valid && int'(m.sig) == best_sig) fac_ties++;
        if (!lost && eligible && (!best_valid || int'(m.sig) > best_sig)) begin
          best_valid = 1;
          best_sig   = m.sig;
          best_value = last_uncal;
        end
        while ($urandom_range(
            0, 3
        ) == 0) begin
          meas_valid <= 1'b0;
          @(posedge clk);
        end
        meas_valid <= 1'b1;
        meas <= m;
        expect_q.push_back(e);
        @(posedge clk);
      end
      // a candidate beyond ECHOES stronger than the channel's echo, which the sum must not take
      if (best_valid && strongest_out > best_sig) fac_ranked_out++;
      if (best_valid && chan_ecc) ecc_channels++;
      if (best_valid && !chan_ecc) begin
        fac_sum[ch] += best_value;
        fac_count[ch]++;
      end
    end
    meas_valid <= 1'b0;
  endtask

  // one factory run, then the breakpoint's rows are read back and compared
  task automatic factory_run(int first_p, int points, bit move);
    int base;
    int shift;
    int k;
    int c;
    longint target;
    base = $urandom_range(0, 1000);
    shift = $urandom_range(1, 6);
    k = force_k >= 0 ? force_k : $urandom_range(0, 15);
    target = $urandom_range(0, 2000);
    tgt = 16'(target);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      fac_sum[ch]   = 0;
      fac_count[ch] = 0;
    end
    fac_points  = 0;
    done_pulses = 0;
    err_pulses  = 0;
    for (int p = 0; p < points; p++) begin
      ref_res_t r;
      int temp;
      c = (first_p + p) % CONTEXTS;
      // every point of the run near breakpoint k, or one point moved away
      temp = base + (k << shift) + $urandom_range(0, (1 << shift) - 1) - (1 << (shift - 1));
      if (move && p == points / 2) temp = base + (((k + 8) % 16) << shift);
      if (temp < 0) temp = 0;
      factory_on    = 1;
      factory_first = p == 0;
      factory_last  = p == points - 1;
      fixed_temp   = 1;
      fixed_base   = base;
      fixed_shift  = shift;
      fixed_value  = temp;
      // the second point of every run is a ZOOM_SHORT point, which counts in N without an echo
      force_zoom   = p == 1 ? 2 : echo_chan >= 0 ? 0 : -1;
      if (coef_inj_run) ecc_inj <= '{arm: 1'b1, cls: ECC_COEF, mask: COEF_DOUBLE};
      start_point(c, first_p + p);
      if (coef_inj_run) begin
        while (!inj_done_coef.done) @(posedge clk);
        ecc_inj <= '0;
        coef_ue[c][0] = 1;
      end
      force_zoom    = -1;
      fixed_temp    = 0;
      factory_on    = 0;
      factory_first = 0;
      factory_last  = 0;
      repeat (SNAP_CYCLES) @(posedge clk);
      ref_ecc_next = p == fac_ref_ecc_p;
      send_reference(c, first_p + p);
      ref_ecc_next = 0;
      r = last_ref;
      if (r.have != 0 && !pt_ecc[c]) begin
        fac_points++;
        for (int j = 0; j < 2; j++) begin
          if (r.have[j]) begin
            fac_sum[RX_CHANNELS+j] += longint'(r.ch_time[j]);
            fac_count[RX_CHANNELS+j]++;
          end
        end
      end
      repeat (10) @(posedge clk);
      // a tracked point whose snapshot comes before the result group
      if (tail_point && p == points - 1) begin
        start_point((c + 1) % CONTEXTS, 16 * (first_p + p + 1));
        repeat (SNAP_CYCLES) @(posedge clk);
        force_have = 3;
        send_reference((c + 1) % CONTEXTS, first_p + p + 1);
        force_have = -1;
      end
      // the offset word of channel e4_chan takes a double flip from a scrub write-back before the results
      if (e4_pending && p == points - 1) scrub_double_flip(e4_chan * 16 + k);
      send_factory_items(c, r.have == 0 || pt_ecc[c]);
    end
    // results
    for (int n = 0; n < 3000 && done_pulses + err_pulses == 0; n++) @(posedge clk);
    @(negedge clk);
    checks++;
    if (move) begin
      if (err_pulses != 1 || done_pulses != 0 || cal_fail !== '1) begin
        errors++;
        $error("factory run with a moved breakpoint: done %0d err %0d fail %h", done_pulses,
               err_pulses, cal_fail);
      end
    end else begin
      logic [CHANNELS-1:0] fail;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        fail[ch] = fac_count[ch] == 0 || 2 * fac_count[ch] < fac_points;
        if (e4_pending && ch == e4_chan) begin
          checks++;
          if (fail[ch]) begin
            errors++;
            $error("channel %0d of the late double flip fails on its counts already (%0d of %0d)",
                   ch, fac_count[ch], fac_points);
          end
          fail[ch] = 1;
        end
        if (!fail[ch]) begin
          longint mean;
          longint off;
          mean = fac_sum[ch] / fac_count[ch];
          if (fac_sum[ch] < 0 && mean * fac_count[ch] != fac_sum[ch]) mean = mean - 1;
          off = ch < RX_CHANNELS ? mean - 16 * target : mean;
          if (off > 32767) off = 32767;
          if (off < -32768) off = -32768;
          table_model[active][ch*16+k][15:0] = 16'(off);
        end
      end
      if (!(&fail)) tbl_epoch++;
      if (done_pulses != 1 || err_pulses != 0 || cal_fail !== fail) begin
        errors++;
        $error("factory run: done %0d err %0d fail %h, expected %h", done_pulses, err_pulses,
               cal_fail, fail);
      end
      factory_written += CHANNELS - $countones(fail);
    end
    // every row of the breakpoint in the active copy
    for (int ch = 0; ch < CHANNELS; ch++) begin
      tbl_rd_req <= 1'b1;
      tbl_rd_addr <= TBL_ADDR_W'(ch * 16 + k);
      tbl_rd_shadow <= 1'b0;
      @(posedge clk);
      tbl_rd_req <= 1'b0;
      while (!tbl_rd_valid) @(posedge clk);
      checks++;
      if (tbl_rd_data !== table_model[active][ch*16+k]) begin
        errors++;
        $error("factory row %0d: got %h, expected %h", ch, tbl_rd_data,
               table_model[active][ch*16+k]);
      end
      @(posedge clk);
    end
  endtask


  // ECC checks

  // the next table write after the arming takes the flip; it must be a scrub write-back of the word
  task automatic scrub_double_flip(int word);
    int n;
    ecc_cfg <= '{table_scrub: 1'b1, hist_scrub: 1'b0, interval: '0};
    ecc_inj <= '{arm: 1'b1, cls: ECC_TABLE, mask: TABLE_DOUBLE};
    n = 0;
    while (!inj_done_table.done && n < 20000) begin
      @(posedge clk);
      n++;
    end
    ecc_inj <= '0;
    ecc_cfg <= '{table_scrub: 1'b0, hist_scrub: 1'b0, interval: '0};
    checks++;
    if (!inj_done_table.done || int'(inj_done_table.inst) != active || int'(inj_done_table.word) != word) begin
      errors++;
      $error("scrub write-back injection: done %0d copy %0d word %0d, expected copy %0d word %0d",
             inj_done_table.done, inj_done_table.inst, inj_done_table.word, active, word);
    end
    tbl_ue[active][word] = 1;
    repeat (8) @(posedge clk);
  endtask

  // one read-back, returning the cycle of its request and the table events of its read
  task automatic read_word(input int addr, input bit shadow, output logic [31:0] data,
                           output int ce, output int ue, output int ev_delay);
    longint ce_before;
    longint ue_before;
    int req_cycle;
    ce_before = ev_table_ce;
    ue_before = ev_table_ue;
    tbl_rd_req <= 1'b1;
    tbl_rd_addr <= TBL_ADDR_W'(addr);
    tbl_rd_shadow <= shadow;
    @(posedge clk);
    req_cycle = cycles;
    tbl_rd_req <= 1'b0;
    while (!tbl_rd_valid) @(posedge clk);
    data = tbl_rd_data;
    repeat (8) @(posedge clk);
    ce = int'(ev_table_ce - ce_before);
    ue = int'(ev_table_ue - ue_before);
    ev_delay = last_ev_cycle - last_req_cycle;
  endtask

  task automatic expect_word(int addr, bit shadow, int want_ce, int want_ue, string what);
    logic [31:0] data;
    int ce;
    int ue;
    int delay;
    read_word(addr, shadow, data, ce, ue, delay);
    checks++;
    if (data !== table_model[shadow?1-active : active][addr] || ce != want_ce || ue != want_ue
        || (ce + ue != 0 && delay != 1 + ECC_EV_LAT)
        || (ue != 0 && (last_ue_inst != (shadow ? 1 - active : active) || last_ue_word != addr))) begin
      errors++;
      $error(
          "%s: word %0d shadow %0d data %h ce %0d ue %0d event %0d cycles after the request, expected %h ce %0d ue %0d %0d cycles",
          what, addr, shadow, data, ce, ue, delay, table_model[shadow?1-active : active][addr],
          want_ce, want_ue, 1 + ECC_EV_LAT);
    end
  endtask

  // points run one after another, each with its items after its reference
  task automatic run_points(int first_p, int n);
    for (int p = 0; p < n; p++) begin
      int c;
      c = (first_p + p) % CONTEXTS;
      start_point(c, first_p + p);
      repeat (SNAP_CYCLES) @(posedge clk);
      send_reference(c, first_p + p);
      repeat (10) @(posedge clk);
      send_items(c);
      repeat (40) @(posedge clk);
    end
  endtask

  task automatic ecc_checks(int first_p);
    int copy;
    int delay;
    logic [31:0] data;
    int ce;
    int ue;
    longint ce_before;

    // a corrected word reads as written, counts once per read, and is rewritten by the scrubber
    load_inj[0]   = TABLE_SINGLE;
    load_inj[500] = TABLE_DOUBLE;
    load_table();
    copy = 1 - active;
    expect_word(0, 1, 1, 0, "single flip before the scrub");
    expect_word(500, 1, 0, 1, "double flip before the scrub");
    expect_word(1, 1, 0, 0, "clean word");
    ce_before = ev_table_ce;
    ecc_cfg <= '{table_scrub: 1'b1, hist_scrub: 1'b0, interval: ECC_INTERVAL_W'(1)};
    // two passes of both copies at one read every four cycles at most
    repeat (4 * 4 * TBL_WORDS + 200) @(posedge clk);
    ecc_cfg <= '{table_scrub: 1'b0, hist_scrub: 1'b0, interval: ECC_INTERVAL_W'(1)};
    repeat (10) @(posedge clk);
    checks++;
    if (ev_table_ce - ce_before != 1) begin
      errors++;
      $error("scrub passes counted %0d corrected reads, expected 1", ev_table_ce - ce_before);
    end
    expect_word(0, 1, 0, 0, "single flip after the scrub");
    expect_word(500, 1, 0, 1, "double flip after the scrub");

    // a load into the copy under the scrubber: the scrubber waits at the end of the other copy, the copy
    // takes an image with many flipped words, and a slow load writes a new image from just behind the
    // scrubber at about its pace; no write-back may put old data over a new word
    copy = 1 - active;
    ecc_cfg <= '{table_scrub: 1'b1, hist_scrub: 1'b0, interval: '0};
    while (!(dut.u_table.scrub_copy_r != copy[0] && dut.u_table.scrub_word_r >= TBL_WORDS - 4))
      @(posedge clk);
    ecc_cfg <= '{table_scrub: 1'b0, hist_scrub: 1'b0, interval: '0};
    fork
      load_table();
      begin
        while (!tbl_load_done) begin
          ecc_inj <= '{arm: !ecc_inj.arm, cls: ECC_TABLE, mask: TABLE_SINGLE};
          @(posedge clk);
        end
        ecc_inj <= '0;
      end
    join
    ecc_cfg <= '{table_scrub: 1'b1, hist_scrub: 1'b0, interval: '0};
    while (!(dut.u_table.scrub_copy_r == copy[0] && dut.u_table.scrub_word_r >= 3)) @(posedge clk);
    load_slow = 1;
    load_table();
    load_slow = 0;
    repeat (20) @(posedge clk);
    ecc_cfg <= '{table_scrub: 1'b0, hist_scrub: 1'b0, interval: '0};
    repeat (20) @(posedge clk);
    ce_before = ev_table_ce;
    for (int w = 0; w < TBL_WORDS; w++) begin
      read_word(w, 1, data, ce, ue, delay);
      checks++;
      if (data !== table_model[1-active][w] || ce != 0 || ue != 0) begin
        errors++;
        $error("word %0d after a load under the scrubber: %h ce %0d ue %0d, expected %h", w, data,
               ce, ue, table_model[1-active][w]);
      end
    end
    checks++;
    if (scrub_cancels == 0) begin
      errors++;
      $error("no scrub write-back was cancelled by the load");
    end

    // an uncorrectable coefficient read flags the echoes of its channel, counted in the coefficient class
    ecc_inj <= '{arm: 1'b1, cls: ECC_COEF, mask: COEF_DOUBLE};
    start_point(first_p % CONTEXTS, first_p);
    while (!inj_done_coef.done) @(posedge clk);
    ecc_inj <= '0;
    checks++;
    if (int'(inj_done_coef.inst) != 2 * (first_p % CONTEXTS) || inj_done_coef.word != '0) begin
      errors++;
      $error("coefficient injection in set %0d word %0d, expected set %0d word 0",
             inj_done_coef.inst, inj_done_coef.word, 2 * (first_p % CONTEXTS));
    end
    coef_ue[first_p%CONTEXTS][0] = 1;
    repeat (SNAP_CYCLES) @(posedge clk);
    send_reference(first_p % CONTEXTS, first_p);
    repeat (10) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      echo_meas_t m;
      m = '0;
      m.ctx = CTX_W'(first_p % CONTEXTS);
      m.chan = '0;
      m.last = i == 3;
      m.has_echo = !ctx[first_p%CONTEXTS].zoom_short;
      m.rank = CAND_RANK_W'(i);
      m.time16 = echo_time(first_p % CONTEXTS, pt_t_use[first_p%CONTEXTS] + 1000 * i);
      m.sig = SIG_W'(100 + i);
      meas_valid <= 1'b1;
      meas <= m;
      expect_q.push_back(model_item(m));
      @(posedge clk);
    end
    meas_valid <= 1'b0;
    send_items(first_p % CONTEXTS);
    repeat (60) @(posedge clk);

    // every row of channel 12 uncorrectable: its records carry CAL_ECC and a factory run fails it
    running <= 1'b1;
    for (int k = 0; k < BREAKPOINTS; k += 3) load_inj[12*16+k] = TABLE_DOUBLE;
    load_table();
    run_points(first_p + 1, 4);
    force_k   = 6;
    echo_chan = 12;
    factory_run(first_p + 5, 4, 0);
    echo_chan = -1;
    force_k   = -1;
    checks++;
    if (!cal_fail[12]) begin
      errors++;
      $error("channel 12 with uncorrectable rows did not fail the factory run");
    end

    // an uncorrectable coefficient read of channel 0 in every point of a run: channel 0 counts no echo
    echo_chan = 0;
    coef_inj_run = 1;
    factory_run(first_p + 50, 4, 0);
    coef_inj_run = 0;
    echo_chan = -1;
    checks++;
    if (!cal_fail[0]) begin
      errors++;
      $error("channel 0 with uncorrectable coefficient reads did not fail the factory run");
    end

    // a marked reference channel in one point of a run leaves that point out of N and the sums
    ref_ecc_next = 1;
    run_points(first_p + 9, 1);
    ref_ecc_next  = 0;
    fac_ref_ecc_p = 2;
    factory_run(first_p + 10, 5, 0);
    fac_ref_ecc_p = -1;

    // a walk word uncorrectable: every point is an all-channel ECC point
    load_inj[TBL_ROWS+5] = TABLE_DOUBLE;
    load_table();
    run_points(first_p + 20, 4);

    // the factory read of an offset word that became uncorrectable after the run's snapshots
    e4_chan = 7;
    force_k = 3;
    load_inj[e4_chan*16+force_k] = TABLE_SINGLE;
    load_table();
    e4_pending = 1;
    echo_chan  = e4_chan;
    factory_run(first_p + 30, 3, 0);
    echo_chan = -1;
    e4_pending = 0;
    force_k = -1;
    expect_word(e4_chan * 16 + 3, 0, 0, 1, "offset word left by the factory");

    // a clean table again
    load_table();
    run_points(first_p + 40, 2);
  endtask

  // three starts queue their snapshots on one copy, a fourth start swaps in a new table, and the next load
  // begins at once; its first write must wait until all four snapshots have ended
  task automatic snapshot_race(int first_p);
    fork
      load_table();
      begin
        while (load_words < TBL_WORDS - 40) @(posedge clk);
        for (int i = 0; i < 3; i++) begin
          start_point(i, first_p + i);
          repeat ($urandom_range(0, 4)) @(posedge clk);
        end
      end
    join
    start_point(3, first_p + 3);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    load_table();
    for (int c = 0; c < CONTEXTS; c++) begin
      send_reference(c, first_p + c);
      repeat (10) @(posedge clk);
      send_items(c);
    end
  endtask

  // echo times of a point lie below 2^20, or below 2^21 in a zoom point
  function automatic longint time_end(int c);
    return ctx[c].cfg.zoom ? 2 ** 21 : 2 ** 20;
  endfunction

  function automatic logic [TIME_W-1:0] echo_time(int c, longint t);
    return TIME_W'(t & (time_end(c) - 1));
  endfunction

  // nominal reference times far below zero and points without a reference, so that echo times at the top of
  // either range saturate the time difference
  task automatic saturation_points(int first_p);
    low_nominal = 1;
    load_table();
    low_nominal = 0;
    for (int i = 0; i < 4; i++) begin
      int c;
      c = (first_p + i) % CONTEXTS;
      force_zoom = i % 2;
      start_point(c, first_p + i);
      force_zoom = -1;
      repeat (SNAP_CYCLES) @(posedge clk);
      force_have = 0;
      send_reference(c, first_p + i);
      force_have = -1;
      repeat (10) @(posedge clk);
      send_items(c);
    end
  endtask

  task automatic send_items(int c);
    int n;
    int kind;
    n = $urandom_range(20, 120);
    for (int i = 0; i < n; i++) begin
      echo_meas_t m;
      m = '0;
      m.ctx = CTX_W'(c);
      m.chan = CH_W'($urandom_range(0, 63));
      m.last = 1'($urandom_range(0, 1));
      m.has_echo = $urandom_range(0, 5) != 0 && !ctx[c].zoom_short;
      m.rank = CAND_RANK_W'($urandom_range(0, CANDIDATES - 1));
      m.dropped = m.has_echo && $urandom_range(0, 9) == 0;
      m.flags = ch_flags_t'($urandom_range(0, 15));
      m.bsum = BSUM_W'($urandom());
      if (m.has_echo && !m.dropped) begin
        // anywhere, at the top or the bottom of the point's range, or after the reference
        kind = $urandom_range(0, 7);
        case (kind)
          0, 1: m.time16 = echo_time(c, $urandom());
          2: m.time16 = echo_time(c, time_end(c) - $urandom_range(1, 3000));
          3: m.time16 = echo_time(c, $urandom_range(0, 3000));
          default: m.time16 = echo_time(c, pt_t_use[c] + $urandom_range(0, 200000));
        endcase
        m.sig   = SIG_W'($urandom_range(0, 2) == 0 ? $urandom() : $urandom_range(0, 3000));
        m.width = WIDTH_W'($urandom_range(0, 4000));
      end
      while ($urandom_range(
          0, 2
      ) == 0) begin
        meas_valid <= 1'b0;
        @(posedge clk);
      end
      meas_valid <= 1'b1;
      meas <= m;
      expect_q.push_back(model_item(m));
      @(posedge clk);
    end
    meas_valid <= 1'b0;
  endtask

  // event model: error weight of every stored word from the flips written at the macro ports, and the
  // events the reads of the last ECC_EV_LAT cycles should give
  localparam int TABLE_DEPTH = 2 ** TBL_ADDR_W;
  localparam int COEF_DEPTH = 256;
  localparam int COEF_MACROS = 2 * CONTEXTS;

  logic    [            1:0] table_en;
  logic    [            1:0] table_we;
  int                        table_addr          [          2];
  int                        table_flips         [          2];
  logic    [COEF_MACROS-1:0] coef_en;
  logic    [COEF_MACROS-1:0] coef_we;
  int                        coef_addr           [COEF_MACROS];
  int                        coef_flips          [COEF_MACROS];
  int                        table_weight        [          2] [TABLE_DEPTH];
  int                        coef_weight         [COEF_MACROS] [ COEF_DEPTH];
  ecc_ev_t [ ECC_EV_LAT-1:0] table_want;
  ecc_ev_t [ ECC_EV_LAT-1:0] coef_want;
  longint                    ev_cycle_checks = 0;
  longint                    table_ue_cycles = 0;
  longint                    coef_ue_cycles = 0;
  longint                    copy1_ce_cycles = 0;

  for (genvar b = 0; b < 2; b++) begin : g_table_port
    assign table_en[b]    = dut.u_table.g_copy[b].u_ram.i_en;
    assign table_we[b]    = dut.u_table.g_copy[b].u_ram.i_we;
    assign table_addr[b]  = int'(dut.u_table.g_copy[b].u_ram.i_addr);
    assign table_flips[b] = $countones(dut.u_table.g_copy[b].u_ram.i_flip);
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_coef_port
    assign coef_en[2*c]      = dut.u_coef.g_set[c].u_offset.i_en;
    assign coef_we[2*c]      = dut.u_coef.g_set[c].u_offset.i_we;
    assign coef_addr[2*c]    = int'(dut.u_coef.g_set[c].u_offset.i_addr);
    assign coef_flips[2*c]   = $countones(dut.u_coef.g_set[c].u_offset.i_flip);
    assign coef_en[2*c+1]    = dut.u_coef.g_set[c].u_gain.i_en;
    assign coef_we[2*c+1]    = dut.u_coef.g_set[c].u_gain.i_we;
    assign coef_addr[2*c+1]  = int'(dut.u_coef.g_set[c].u_gain.i_addr);
    assign coef_flips[2*c+1] = $countones(dut.u_coef.g_set[c].u_gain.i_flip);
  end

  initial begin
    foreach (table_weight[b, w]) table_weight[b][w] = 0;
    foreach (coef_weight[m, w]) coef_weight[m][w] = 0;
  end

  // one read: one corrected flip is counted as corrected, two as uncorrectable, and the lowest instance
  // with an uncorrectable read gives the instance and word
  function automatic void count_read(inout ecc_ev_t ev, input int weight, input int inst,
                                     input int word);
    if (weight == 1) ev.ce = ev.ce + 1'b1;
    if (weight >= 2) begin
      if (ev.ue == 0) begin
        ev.ue_inst = ECC_INST_W'(inst);
        ev.ue_word = ECC_WORD_W'(word);
      end
      ev.ue = ev.ue + 1'b1;
    end
  endfunction

  // every cycle both events must equal the model, zero instance and word included when no read of the
  // cycle was uncorrectable
  always @(posedge clk) begin
    ecc_ev_t table_now;
    ecc_ev_t coef_now;

    table_now = '0;
    coef_now  = '0;
    if (!rst_n) begin
      table_want <= '0;
      coef_want  <= '0;
    end else begin
      ev_cycle_checks++;
      if (ev_table !== table_want[ECC_EV_LAT-1] || ev_coef !== coef_want[ECC_EV_LAT-1]) begin
        errors++;
        if (errors < 20) begin
          $error(
              "events: table ce %0d ue %0d inst %0d word %0d, coefficients ce %0d ue %0d inst %0d word %0d; expected %0d %0d %0d %0d and %0d %0d %0d %0d",
              ev_table.ce, ev_table.ue, ev_table.ue_inst, ev_table.ue_word, ev_coef.ce, ev_coef.ue,
              ev_coef.ue_inst, ev_coef.ue_word, table_want[ECC_EV_LAT-1].ce,
              table_want[ECC_EV_LAT-1].ue, table_want[ECC_EV_LAT-1].ue_inst,
              table_want[ECC_EV_LAT-1].ue_word, coef_want[ECC_EV_LAT-1].ce,
              coef_want[ECC_EV_LAT-1].ue, coef_want[ECC_EV_LAT-1].ue_inst,
              coef_want[ECC_EV_LAT-1].ue_word);
        end
      end

      for (int b = 0; b < 2; b++) begin
        if (table_en[b] && table_we[b]) table_weight[b][table_addr[b]] = table_flips[b];
        else if (table_en[b])
          count_read(table_now, table_weight[b][table_addr[b]], b, table_addr[b]);
      end
      for (int m = 0; m < COEF_MACROS; m++) begin
        if (coef_en[m] && coef_we[m]) coef_weight[m][coef_addr[m]] = coef_flips[m];
        else if (coef_en[m]) count_read(coef_now, coef_weight[m][coef_addr[m]], m, coef_addr[m]);
      end
      if (table_now.ue != 0) table_ue_cycles++;
      if (coef_now.ue != 0) coef_ue_cycles++;
      if (table_en[1] && !table_we[1] && table_weight[1][table_addr[1]] == 1
          && !(table_en[0] && !table_we[0] && table_weight[0][table_addr[0]] == 1))
        copy1_ce_cycles++;

      table_want <= {table_want[ECC_EV_LAT-2:0], table_now};
      coef_want  <= {coef_want[ECC_EV_LAT-2:0], coef_now};
    end
  end

  // checker
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
    if (rst_n && drift_pulse) drift_pulses++;
    if (rst_n) begin
      ev_table_ce += longint'(ev_table.ce);
      ev_table_ue += longint'(ev_table.ue);
      ev_coef_ce += longint'(ev_coef.ce);
      ev_coef_ue += longint'(ev_coef.ue);
      if (ev_table.ce != 0 || ev_table.ue != 0) last_ev_cycle = cycles;
      if (ev_table.ue != 0) begin
        last_ue_inst = int'(ev_table.ue_inst);
        last_ue_word = int'(ev_table.ue_word);
      end
      if (tbl_rd_req) last_req_cycle = cycles;
      if (dut.u_table.scrub_wb_pend_r && dut.u_table.scrub_copy_written
          || dut.u_table.scrub_result && dut.u_table.ram_ce[dut.u_table.scrub_copy_r] && dut.u_table.scrub_cancel)
        scrub_cancels++;
    end
    if (rst_n && cal_done) done_pulses++;
    if (rst_n && cal_err) err_pulses++;
    if (rst_n && rec_valid) begin
      cand_rec_t e;
      if (expect_q.size() == 0) begin
        errors++;
        $error("record item without input");
      end else begin
        e = expect_q.pop_front();
        checks++;
        if (e.has_echo) echo_checks++;
        if (rec !== e) begin
          errors++;
          if (errors < 20) begin
            $error(
                "item ctx %0d chan %0d: got range %0d flags %h has %0d dropped %0d rank %0d missing %0d, expected range %0d flags %h has %0d dropped %0d rank %0d missing %0d",
                e.ctx, e.chan, rec.range16, rec.flags, rec.has_echo, rec.dropped, rec.rank,
                rec.ref_missing, e.range16, e.flags, e.has_echo, e.dropped, e.rank, e.ref_missing);
          end
        end
      end
    end
  end

  initial begin
    ctx = '0;
    point_start = 1'b0;
    point_ctx = '0;
    running = 1'b0;
    ref_valid = 1'b0;
    ref_res = '0;
    meas_valid = 1'b0;
    meas = '0;
    tbl_load_start = 1'b0;
    tbl_wr_valid = 1'b0;
    tbl_wr = '0;
    tbl_load_done = 1'b0;
    tbl_rd_req = 1'b0;
    tbl_rd_addr = '0;
    tbl_rd_shadow = 1'b0;
    factory_start = 1'b0;
    ref_ecc = 1'b0;
    ecc_cfg = '{table_scrub: 1'b0, hist_scrub: 1'b0, interval: ECC_INTERVAL_W'(6)};
    ecc_inj = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_clear();

    // first table swaps in at once while idle
    load_table();
    repeat (3) @(posedge clk);
    checks++;
    if (shadow_ready) begin
      errors++;
      $error("idle swap did not happen");
    end
    active = 1 - active;
    ready  = 0;
    tbl_epoch++;
    read_back(20);
    // while running a loaded shadow waits for the next point start
    running <= 1'b1;
    load_table();
    read_back(20);

    for (int p = 0; p < POINTS; p++) begin
      int c;
      int prev;
      c = p % CONTEXTS;
      prev = (p + CONTEXTS - 1) % CONTEXTS;
      // a new table lands during some points, with its swap at the next start
      if (p % 5 == 2) begin
        fork
          load_table();
          if (p > 0) send_items(prev);
        join
      end
      start_point(c, p);
      @(negedge clk);
      checks++;
      if (shadow_ready !== ready) begin
        errors++;
        $error("point %0d: shadow ready %0d, expected %0d", p, shadow_ready, ready);
      end
      // items of the previous point run during this point's snapshot
      fork
        if (p > 0 && p % 5 != 2) send_items(prev);
        repeat (SNAP_CYCLES) @(posedge clk);
      join
      send_reference(c, p);
      repeat (10) @(posedge clk);
      if (p % 7 == 3) read_back(4);
    end
    send_items((POINTS - 1) % CONTEXTS);
    repeat (60) @(posedge clk);

    held_loads = 0;
    for (int r = 0; r < 3; r++) snapshot_race(POINTS + 100 + 4 * r);
    checks++;
    if (held_loads != 3) begin
      errors++;
      $error("%0d of 3 loads after queued snapshots were held", held_loads);
    end
    checks++;
    if (done_pulses != 0 || err_pulses != 0 || factory_busy) begin
      errors++;
      $error("factory activity without a factory point");
    end

    // factory runs: a good one, one whose breakpoint moves, another good one
    factory_run(POINTS, 6, 0);
    factory_run(POINTS + 6, 4, 1);
    factory_run(POINTS + 10, 5, 0);

    // table epochs against the filter: a new table reaches a tracked point without a reference, and the next
    // point with a reference must restart the filter; then a factory group lands between two tracked points
    begin
      int c;
      int restarts_before;
      restarts_before = epoch_restarts;
      for (int i = 0; i < 4; i++) begin
        c = i % CONTEXTS;
        if (i == 1) load_table();
        start_point(c, 16 * (POINTS + 20 + i));
        repeat (SNAP_CYCLES) @(posedge clk);
        force_have = i == 1 || i == 2 ? 0 : 3;
        send_reference(c, POINTS + 20 + i);
        force_have = -1;
        repeat (10) @(posedge clk);
        send_items(c);
      end
      tail_point = 1;
      factory_run(POINTS + 30, 2, 0);
      tail_point = 0;
      send_items((POINTS + 32) % CONTEXTS);
      start_point((POINTS + 33) % CONTEXTS, 16 * (POINTS + 33));
      repeat (SNAP_CYCLES) @(posedge clk);
      force_have = 3;
      send_reference((POINTS + 33) % CONTEXTS, POINTS + 33);
      force_have = -1;
      repeat (10) @(posedge clk);
      send_items((POINTS + 33) % CONTEXTS);
      checks++;
      if (epoch_restarts != restarts_before + 2) begin
        errors++;
        $error("model: %0d filter restarts in the epoch sequence, expected 2",
               epoch_restarts - restarts_before);
      end
    end
    saturation_points(POINTS + 40);
    repeat (60) @(posedge clk);
    ecc_checks(POINTS + 100);
    checks++;
    if (ev_coef_ue != coef_ue_reads || ev_coef_ce != 0 || coef_ue_reads == 0) begin
      errors++;
      $error("coefficient events: %0d uncorrectable, %0d corrected, expected %0d and 0",
             ev_coef_ue, ev_coef_ce, coef_ue_reads);
    end
    checks++;
    if (table_ue_cycles == 0 || coef_ue_cycles == 0 || copy1_ce_cycles == 0) begin
      errors++;
      $error(
          "event cases not reached: %0d and %0d cycles with an uncorrectable table and coefficient read, %0d with a corrected read of copy 1 alone",
          table_ue_cycles, coef_ue_cycles, copy1_ce_cycles);
    end
    checks++;
    if (ecc_points == 0 || ecc_channels == 0) begin
      errors++;
      $error("ECC cases not reached: %0d all-channel points, %0d factory channels with a flag",
             ecc_points, ecc_channels);
    end
    checks++;
    if (fac_ranked_out == 0 || fac_dropped_out == 0 || fac_ties == 0 || fac_eight == 0) begin
      errors++;
      $error(
          "factory cases not reached: %0d stronger beyond ECHOES, %0d dropped, %0d ties, %0d full lists",
          fac_ranked_out, fac_dropped_out, fac_ties, fac_eight);
    end
    checks++;
    if (zoom_points == 0 || short_points == 0 || zoom_wide == 0 || dt_sat[0] == 0 || dt_sat[1] == 0) begin
      errors++;
      $error("zoom cases not reached: %0d zoom points, %0d short, %0d wide, %0d and %0d saturated",
             zoom_points, short_points, zoom_wide, dt_sat[0], dt_sat[1]);
    end
    if (expect_q.size() != 0) begin
      errors++;
      $error("%0d items never came out", expect_q.size());
    end
    checks++;
    if (drift_pulses != drift_points) begin
      errors++;
      $error("drift pulses %0d, expected %0d", drift_pulses, drift_points);
    end
    $display(
        "tb_cal: %0d checks (%0d ranges), %0d errors, %0d drift points, %0d filter restarts on a new table, %0d clamped, %0d lost, %0d lone, %0d factory rows",
        checks, echo_checks, errors, drift_points, epoch_restarts, clamped_points, lost_points,
        lone_points, factory_written);
    $display(
        "tb_cal: factory channels with a stronger candidate beyond ECHOES %0d, dropped candidates %0d, ties %0d, eight candidates %0d",
        fac_ranked_out, fac_dropped_out, fac_ties, fac_eight);
    $display(
        "tb_cal: %0d zoom points (%0d ZOOM_SHORT), %0d zoom echoes, %0d beyond 2^20, %0d and %0d saturated without and with zoom",
        zoom_points, short_points, zoom_echoes, zoom_wide, dt_sat[0], dt_sat[1]);
    $display(
        "tb_cal: table events %0d corrected %0d uncorrectable, coefficient events %0d uncorrectable, %0d all-channel ECC points, %0d flagged factory channels, %0d scrub write-backs cancelled",
        ev_table_ce, ev_table_ue, ev_coef_ue, ecc_points, ecc_channels, scrub_cancels);
    $display(
        "tb_cal: %0d cycles of events compared, %0d and %0d with an uncorrectable table and coefficient read, %0d with a corrected read of copy 1 alone",
        ev_cycle_checks, table_ue_cycles, coef_ue_cycles, copy1_ce_cycles);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
