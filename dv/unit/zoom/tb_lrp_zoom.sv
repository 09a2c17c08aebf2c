`timescale 1ns / 1ps

module tb_lrp_zoom;
  import lrp_pkg::*;

  localparam int PICKS = 48;
  localparam int DONE_LATENCY = 14;
  localparam int DONE_TIMEOUT = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut ports
  ctx_t [CONTEXTS-1:0] ctx;
  logic [CNT_W-1:0] stuck_min;
  pick_pos_t pick_pos;
  bin_t [RX_BANKS-1:0] pick_data;
  logic pick_done;
  logic [EV_LANES-1:0] ing_buf;
  logic [EV_LANES-1:0][5:0] ing_chan;
  logic [EV_LANES-1:0][PAGES-1:0] ing_mask;
  logic sweep_buf;
  logic [SLOT_W-1:0] sweep_slot;
  zinfo_t [PROC_LANES-1:0] sweep_info;
  logic dma_buf;
  logic [2:0] dma_beat;
  logic [AXI_DATA_W-1:0] dma_masks;

  lrp_zoom u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ctx       (ctx),
      .i_stuck_min (stuck_min),
      .i_pick_pos  (pick_pos),
      .i_pick_data (pick_data),
      .o_pick_done (pick_done),
      .i_ing_buf   (ing_buf),
      .i_ing_chan  (ing_chan),
      .o_ing_mask  (ing_mask),
      .i_sweep_buf (sweep_buf),
      .i_sweep_slot(sweep_slot),
      .o_sweep_info(sweep_info),
      .i_dma_buf   (dma_buf),
      .i_dma_beat  (dma_beat),
      .o_dma_masks (dma_masks)
  );

  // ------------------------------------------------------------------
  // model of the pick, written from the specification
  // ------------------------------------------------------------------

  typedef struct {
    int fold;
    int h[COARSE_BINS];
  } coarse_t;

  typedef struct {
    bit first_photon;
    int min_count;
    int coarse_shots;
    int stuck_min;
  } pick_cfg_t;

  zinfo_t expect_m[BUFFERS][RX_CHANNELS];

  int errors;
  int checks;

  // coverage of the model
  int cov_many;
  int cov_skipped;
  int cov_full_pages;
  int cov_cut;
  int cov_saturated_rank;
  int cov_tie;
  int cov_stuck;
  int cov_stuck_edge;
  int cov_not_stuck_fold;
  int cov_sat;
  int cov_edge_low;
  int cov_edge_high;
  int cov_empty;
  int cov_modes[2];
  int cov_bufs[BUFFERS];
  int cov_resets;

  // D(k) = N_c - S(k), S(k) the fold bin and the coarse bins below k
  function automatic int free_shots(coarse_t c, pick_cfg_t cfg, int k);
    int s;
    s = c.fold;
    for (int j = 0; j < k; j++) s += c.h[j];
    return cfg.coarse_shots - s;
  endfunction

  function automatic bit is_candidate(coarse_t c, pick_cfg_t cfg, int k);
    if (c.h[k] < cfg.min_count || c.h[k] < 1) return 0;
    if (k > 0 && c.h[k] < c.h[k-1]) return 0;
    if (k < COARSE_BINS - 1 && c.h[k] <= c.h[k+1]) return 0;
    if (cfg.first_photon && free_shots(c, cfg, k) <= 0) return 0;
    return 1;
  endfunction

  // rank of a above b, earlier bin first on equal rank
  function automatic bit ranks_above(coarse_t c, pick_cfg_t cfg, int a, int b);
    if (cfg.first_photon) begin
      int da;
      int db;
      int ha;
      int hb;
      da = free_shots(c, cfg, a);
      db = free_shots(c, cfg, b);
      ha = c.h[a] < da ? c.h[a] : da;
      hb = c.h[b] < db ? c.h[b] : db;
      if (ha * db != hb * da) return ha * db > hb * da;
    end else begin
      if (c.h[a] != c.h[b]) return c.h[a] > c.h[b];
    end
    return a < b;
  endfunction

  function automatic zinfo_t expect_channel(coarse_t c, pick_cfg_t cfg);
    int cands[$];
    int kept[$];
    int total;
    int largest;
    zinfo_t info;

    for (int k = 0; k < COARSE_BINS; k++) begin
      bit peak;
      peak = c.h[k] >= 1 && (k == 0 || c.h[k] >= c.h[k-1]) &&
          (k == COARSE_BINS - 1 || c.h[k] > c.h[k+1]) && c.h[k] >= cfg.min_count;
      if (is_candidate(c, cfg, k)) cands.push_back(k);
      else if (peak && cfg.first_photon) cov_cut++;
    end
    if (cands.size() > CANDIDATES) cov_many++;
    if (cands.size() == 0) cov_empty++;

    // the highest ranked remaining candidate, eight times at most
    while (kept.size() < CANDIDATES && cands.size() > 0) begin
      int best;
      best = 0;
      for (int i = 1; i < cands.size(); i++) begin
        bit above;
        bit below;
        if (ranks_above(c, cfg, cands[i], cands[best])) best = i;
        above = ranks_above(c, cfg, cands[i], cands[best]);
        below = ranks_above(c, cfg, cands[best], cands[i]);
        if (!above && !below && i != best) $error("rank order is not total");
      end
      for (int i = 0; i < cands.size(); i++) begin
        if (i != best) begin
          if (cfg.first_photon) begin
            int da;
            int di;
            int ha;
            int hi;
            da = free_shots(c, cfg, cands[best]);
            di = free_shots(c, cfg, cands[i]);
            ha = c.h[cands[best]] < da ? c.h[cands[best]] : da;
            hi = c.h[cands[i]] < di ? c.h[cands[i]] : di;
            if (ha * di == hi * da) cov_tie++;
          end else if (c.h[cands[best]] == c.h[cands[i]]) begin
            cov_tie++;
          end
        end
      end
      if (cfg.first_photon && c.h[cands[best]] >= free_shots(c, cfg, cands[best])) begin
        cov_saturated_rank++;
      end
      kept.push_back(cands[best]);
      cands.delete(best);
    end

    // pages in rank order, skipping a candidate that does not fit
    info = '0;
    foreach (kept[i]) begin
      logic [PAGES-1:0] need;
      int q;
      q = kept[i] / 4;
      need = '0;
      need[q] = 1'b1;
      if (kept[i] % 4 == 0 && q > 0) begin
        need[q-1] = 1'b1;
        cov_edge_low++;
      end
      if (kept[i] % 4 == 3 && q < PAGES - 1) begin
        need[q+1] = 1'b1;
        cov_edge_high++;
      end
      if ($countones(info.mask | need) <= SEGMENTS) info.mask = info.mask | need;
      else cov_skipped++;
    end
    if ($countones(info.mask) == SEGMENTS) cov_full_pages++;

    // coarse results
    total = c.fold;
    largest = 0;
    info.coarse_sat = c.fold == 1023;
    for (int k = 0; k < COARSE_BINS; k++) begin
      total += c.h[k];
      if (c.h[k] > largest) largest = c.h[k];
      if (c.h[k] == 1023) info.coarse_sat = 1'b1;
    end
    info.coarse_stuck = total == 0 || (total >= cfg.stuck_min && largest == total);
    if (info.coarse_stuck) cov_stuck++;
    if (total > 0 && total == cfg.stuck_min && largest == total) cov_stuck_edge++;
    if (!info.coarse_stuck && largest + c.fold == total && c.fold > 0 && largest > 0) begin
      cov_not_stuck_fold++;
    end
    if (info.coarse_sat) cov_sat++;
    return info;
  endfunction

  // ------------------------------------------------------------------
  // coarse histograms
  // ------------------------------------------------------------------

  function automatic int any_bin();
    return $urandom_range(0, COARSE_BINS - 1);
  endfunction

  function automatic coarse_t random_coarse(pick_cfg_t cfg);
    coarse_t c;
    int kind;
    int count;
    c.fold = 0;
    foreach (c.h[k]) c.h[k] = 0;
    kind  = $urandom_range(0, 10);
    count = $urandom_range(1, 12);
    case (kind)
      // empty
      0: ;
      // noise with a few returns
      1, 2: begin
        foreach (c.h[k]) c.h[k] = $urandom_range(0, 3);
        for (int n = 0; n < count / 2; n++) begin
          int k;
          k = any_bin();
          c.h[k] = $urandom_range(4, 300);
          if (k > 0 && $urandom_range(0, 1) == 0) c.h[k-1] = c.h[k] / 2;
        end
      end
      // a comb of many returns, more than can be kept or placed
      3: begin
        int phase;
        phase = $urandom_range(0, 1);
        foreach (c.h[k]) begin
          c.h[k] = (k % 2 == phase) ? $urandom_range(1, 40) : $urandom_range(0, 1);
        end
      end
      // one hot bin, now and then with the fold bin or at STUCK_MIN
      4: begin
        int height;
        height = $urandom_range(1, 1023);
        if ($urandom_range(0, 2) == 0) height = cfg.stuck_min;
        else if ($urandom_range(0, 1) == 0 && cfg.stuck_min > 1) height = cfg.stuck_min - 1;
        c.h[any_bin()] = height;
        if (cfg.first_photon && $urandom_range(0, 1) == 0) c.fold = $urandom_range(1, 20);
      end
      // full bins and plateaus
      5: begin
        foreach (c.h[k]) c.h[k] = $urandom_range(0, 2);
        for (int n = 0; n < count / 3; n++) begin
          int k;
          int width;
          k = any_bin();
          width = $urandom_range(1, 3);
          for (int j = k; j < k + width && j < COARSE_BINS; j++) c.h[j] = 1023;
        end
        if (cfg.first_photon && $urandom_range(0, 3) == 0) c.fold = 1023;
      end
      // pile-up: strong near returns and a fold bin that leave few shots for far ones
      6: begin
        foreach (c.h[k]) c.h[k] = $urandom_range(0, 1);
        if (cfg.first_photon) c.fold = $urandom_range(0, cfg.coarse_shots);
        for (int n = 0; n < count; n++) c.h[any_bin()] = $urandom_range(1, cfg.coarse_shots);
      end
      // equal returns
      7: begin
        int height;
        height = $urandom_range(2, 60);
        for (int n = 0; n < count; n++) c.h[any_bin()] = height;
      end
      // returns on page edges and at both ends of the range
      8: begin
        for (int n = 0; n < count; n++) begin
          int q;
          q = $urandom_range(0, PAGES - 1);
          c.h[4*q+($urandom_range(0, 1)*3)] = $urandom_range(1, 100);
        end
        if ($urandom_range(0, 1) == 0) c.h[0] = $urandom_range(1, 100);
        if ($urandom_range(0, 1) == 0) c.h[COARSE_BINS-1] = $urandom_range(1, 100);
      end
      // FIRST_PHOTON returns of equal rank on page edges, each taking half of the shots left, so
      // that the order of equal ranks decides which of them get pages
      9: begin
        if (cfg.first_photon) begin
          int left;
          int k;
          left = 1;
          while (left * 2 <= cfg.coarse_shots) left = left * 2;
          c.fold = cfg.coarse_shots - left;
          k = 4 * $urandom_range(1, 2);
          while (left > 1 && k < COARSE_BINS) begin
            c.h[k] = left / 2;
            left = left - left / 2;
            k = k + 4 * $urandom_range(1, 2);
          end
        end else begin
          foreach (c.h[k]) c.h[k] = k % 4 == 0 ? 7 : 0;
        end
      end
      // anything
      default: begin
        foreach (c.h[k]) c.h[k] = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(0, 1023);
        if (cfg.first_photon) c.fold = $urandom_range(0, 1023);
      end
    endcase
    return c;
  endfunction

  // ------------------------------------------------------------------
  // checks of the read ports
  // ------------------------------------------------------------------

  task automatic check(string what, logic [255:0] got, logic [255:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      if (errors < 30) $error("%s: got %0h expected %0h", what, got, exp);
    end
  endtask

  // every read port against the model for one buffer, on a steady set
  task automatic check_buffer(int b);
    for (int slot = 0; slot < SLOTS; slot++) begin
      sweep_buf  = 1'(b);
      sweep_slot = SLOT_W'(slot);
      dma_buf    = 1'(b);
      dma_beat   = 3'(slot);
      #0.1;
      for (int lane = 0; lane < PROC_LANES; lane++) begin
        check($sformatf("sweep info buffer %0d channel %0d", b, 8 * slot + lane), sweep_info[lane],
              expect_m[b][8*slot+lane]);
        check($sformatf("dma mask buffer %0d channel %0d", b, 8 * slot + lane),
              dma_masks[16*lane+:16], expect_m[b][8*slot+lane].mask);
      end
    end
    for (int chan = 0; chan < RX_CHANNELS; chan += EV_LANES) begin
      for (int lane = 0; lane < EV_LANES; lane++) begin
        ing_buf[lane]  = 1'(b);
        ing_chan[lane] = 6'((chan + lane * 17) % RX_CHANNELS);
      end
      #0.1;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        check($sformatf("ingress mask lane %0d buffer %0d channel %0d", lane, b, ing_chan[lane]),
              ing_mask[lane], expect_m[b][ing_chan[lane]].mask);
      end
    end
  endtask

  // random reads of both sets on every port, one cycle
  task automatic check_random_reads();
    for (int lane = 0; lane < EV_LANES; lane++) begin
      ing_buf[lane]  = 1'($urandom);
      ing_chan[lane] = 6'($urandom);
    end
    sweep_buf  = 1'($urandom);
    sweep_slot = SLOT_W'($urandom);
    dma_buf    = 1'($urandom);
    dma_beat   = 3'($urandom);
    #0.1;
    for (int lane = 0; lane < EV_LANES; lane++) begin
      check("ingress mask", ing_mask[lane], expect_m[ing_buf[lane]][ing_chan[lane]].mask);
    end
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      check("sweep info", sweep_info[lane], expect_m[sweep_buf][8*sweep_slot+lane]);
      check("dma mask", dma_masks[16*lane+:16], expect_m[dma_buf][8*dma_beat+lane].mask);
    end
  endtask

  // ------------------------------------------------------------------
  // stimulus: the pick sweep of lrp_hist
  // ------------------------------------------------------------------

  int cycle;
  int done_count;
  int last_bin_cycle;
  int done_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && pick_done === 1'b1) begin
      done_count <= done_count + 1;
      done_cycle <= cycle;
    end
    if (rst_n && pick_pos.valid && pick_pos.slot == SLOTS - 1 && pick_pos.last) begin
      last_bin_cycle <= cycle;
    end
  end

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    cfg = '0;
    cfg.shots = SHOTS_W'($urandom_range(8, 256));
    cfg.mode = $urandom_range(0, 1) == 0 ? MODE_MULTI_EVENT : MODE_FIRST_PHOTON;
    cfg.zoom = 1'($urandom);
    cfg.coarse_shots = COARSE_SHOTS_W'($urandom_range(4, 128));
    cfg.min_count = CNT_W'($urandom_range(0, 12));
    if ($urandom_range(0, 3) == 0) cfg.min_count = CNT_W'($urandom_range(0, 1023));
    cfg.gate_lo = TBIN_W'($urandom);
    cfg.gate_hi = TBIN_W'($urandom);
    return cfg;
  endfunction

  task automatic randomize_contexts(int keep);
    for (int i = 0; i < CONTEXTS; i++) begin
      if (i != keep) ctx[i].cfg = random_cfg();
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    pick_pos = '0;
    pick_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int chan = 0; chan < RX_CHANNELS; chan++) expect_m[b][chan] = '0;
    end
  endtask

  // one pick; with abort set a reset cuts it short
  task automatic run_pick(int b, bit abort);
    coarse_t hist[RX_CHANNELS];
    pick_cfg_t cfg;
    int pick_ctx;
    int abort_at;
    int waited;
    zinfo_t expected[RX_CHANNELS];

    pick_ctx = $urandom_range(0, CONTEXTS - 1);
    ctx[pick_ctx].cfg = random_cfg();
    cfg.first_photon = ctx[pick_ctx].cfg.mode == MODE_FIRST_PHOTON;
    cfg.min_count = int'(ctx[pick_ctx].cfg.min_count);
    cfg.coarse_shots = int'(ctx[pick_ctx].cfg.coarse_shots);
    cfg.stuck_min = $urandom_range(0, 2) == 0 ? $urandom_range(0, 1023) : $urandom_range(0, 40);
    stuck_min = CNT_W'(cfg.stuck_min);
    cov_modes[cfg.first_photon]++;
    cov_bufs[b]++;
    for (int chan = 0; chan < RX_CHANNELS; chan++) begin
      hist[chan] = random_coarse(cfg);
      expected[chan] = expect_channel(hist[chan], cfg);
    end
    abort_at   = abort ? $urandom_range(1, SLOTS * PICK_BINS + DONE_LATENCY) : -1;
    done_count = 0;

    // 520 bins without a pause, the eight banks in lockstep
    for (int n = 0; n < SLOTS * PICK_BINS; n++) begin
      int slot;
      int bin;
      @(negedge clk);
      if (n == abort_at) begin
        apply_reset();
        cov_resets++;
        return;
      end
      slot = n / PICK_BINS;
      bin = n % PICK_BINS;
      pick_pos = '0;
      pick_pos.valid = 1'b1;
      pick_pos.ctx = CTX_W'(pick_ctx);
      pick_pos.buf_sel = 1'(b);
      pick_pos.slot = SLOT_W'(slot);
      pick_pos.bin = PICK_BIN_W'(bin);
      pick_pos.first = bin == 0;
      pick_pos.last = bin == PICK_BINS - 1;
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        pick_data[bank].cnt = CNT_W'(bin == 0 ? hist[8*slot+bank].fold : hist[8*slot+bank].h[bin-1]);
        pick_data[bank].rsum = RSUM_W'($urandom);
      end
      if ($urandom_range(0, 3) == 0) randomize_contexts(pick_ctx);
      // the other set is steady meanwhile, and so is this one until the pick writes it
      if (n % 16 == 0) begin
        check_random_reads_other(b);
      end
    end
    @(negedge clk);
    pick_pos = '0;
    pick_data = '0;

    // the end of the pick
    waited = 0;
    while (done_count == 0 && waited < DONE_TIMEOUT) begin
      if (abort && waited + SLOTS * PICK_BINS == abort_at) begin
        apply_reset();
        cov_resets++;
        return;
      end
      @(negedge clk);
      waited++;
    end
    if (done_count == 0) begin
      errors++;
      $error("no pick done within %0d cycles of the last coarse bin", DONE_TIMEOUT);
      return;
    end
    check("pick done latency", done_cycle - last_bin_cycle, DONE_LATENCY);
    for (int chan = 0; chan < RX_CHANNELS; chan++) expect_m[b][chan] = expected[chan];
    check_buffer(b);
    check_buffer(1 - b);

    // a single pulse
    waited = $urandom_range(0, 40);
    for (int n = 0; n < waited; n++) begin
      @(negedge clk);
      check_random_reads();
    end
    check("pick done pulses", done_count, 1);
  endtask

  // reads during a pick: the other buffer must be steady
  task automatic check_random_reads_other(int b);
    for (int lane = 0; lane < EV_LANES; lane++) begin
      ing_buf[lane]  = 1'(1 - b);
      ing_chan[lane] = 6'($urandom);
    end
    sweep_buf  = 1'(1 - b);
    sweep_slot = SLOT_W'($urandom);
    dma_buf    = 1'(1 - b);
    dma_beat   = 3'($urandom);
    #0.1;
    for (int lane = 0; lane < EV_LANES; lane++) begin
      check("ingress mask of the other buffer", ing_mask[lane], expect_m[1-b][ing_chan[lane]].mask);
    end
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      check("sweep info of the other buffer", sweep_info[lane], expect_m[1-b][8*sweep_slot+lane]);
      check("dma mask of the other buffer", dma_masks[16*lane+:16],
            expect_m[1-b][8*dma_beat+lane].mask);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    cov_many = 0;
    cov_skipped = 0;
    cov_full_pages = 0;
    cov_cut = 0;
    cov_saturated_rank = 0;
    cov_tie = 0;
    cov_stuck = 0;
    cov_stuck_edge = 0;
    cov_not_stuck_fold = 0;
    cov_sat = 0;
    cov_edge_low = 0;
    cov_edge_high = 0;
    cov_empty = 0;
    cov_modes = '{default: 0};
    cov_bufs = '{default: 0};
    cov_resets = 0;
    ing_buf = '0;
    ing_chan = '0;
    sweep_buf = 1'b0;
    sweep_slot = '0;
    dma_buf = 1'b0;
    dma_beat = '0;
    stuck_min = '0;
    for (int i = 0; i < CONTEXTS; i++) begin
      ctx[i] = '0;
      ctx[i].cfg = random_cfg();
    end
    pick_pos  = '0;
    pick_data = '0;
    @(negedge clk);
    apply_reset();
    check_buffer(0);
    check_buffer(1);

    for (int pick = 0; pick < PICKS; pick++) begin
      int gap;
      run_pick($urandom_range(0, 1), pick == PICKS / 2);
      gap = $urandom_range(0, 20);
      repeat (gap) @(negedge clk);
    end
    check_buffer(0);
    check_buffer(1);

    $display("picks %0d on buffers %0d/%0d, multi-event/first-photon %0d/%0d, resets %0d", PICKS,
             cov_bufs[0], cov_bufs[1], cov_modes[0], cov_modes[1], cov_resets);
    $display(
        "channels: over eight candidates %0d, none %0d, eight pages %0d, skipped candidates %0d",
        cov_many, cov_empty, cov_full_pages, cov_skipped);
    $display("candidates: cut by D <= 0 %0d, h >= D %0d, equal ranks %0d, page edges %0d/%0d",
             cov_cut, cov_saturated_rank, cov_tie, cov_edge_low, cov_edge_high);
    $display(
        "coarse: stuck %0d, at STUCK_MIN %0d, kept out of stuck by the fold bin %0d, saturated %0d",
        cov_stuck, cov_stuck_edge, cov_not_stuck_fold, cov_sat);
    $display("checks %0d, errors %0d", checks, errors);

    // the stimulus must have reached every case it is meant to cover
    if (cov_many == 0 || cov_empty == 0 || cov_full_pages == 0 || cov_skipped == 0 ||
        cov_cut == 0 || cov_saturated_rank == 0 || cov_tie == 0 || cov_stuck == 0 || cov_stuck_edge == 0 ||
        cov_not_stuck_fold == 0 || cov_sat == 0 || cov_edge_low == 0 || cov_edge_high == 0 ||
        cov_modes[0] == 0 || cov_modes[1] == 0 || cov_bufs[0] == 0 || cov_bufs[1] == 0 ||
        cov_resets == 0) begin
      $error("stimulus missed a case it must cover");
      errors++;
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
