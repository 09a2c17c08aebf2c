module tb_lrp_ingress;
  import lrp_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_500_000;
  localparam int RANDOM_CYCLES = 120_000;
  localparam int ZOOM_CYCLES = 480_000;
  localparam int THROUGHPUT_CYCLES = 100_000;
  localparam int INIT_CYCLES = 40;
  localparam int ROOM_LIMIT = 27;
  localparam int PUSH_DELAY = 4;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic rst_n;
  logic [EV_LANES-1:0] tdc_valid;
  logic [EV_LANES-1:0][31:0] tdc_data;
  logic [EV_LANES-1:0] tdc_ready;
  logic mrk_valid;
  logic [TAG_W-1:0] mrk_tag;
  logic mrk_ready;
  logic arm;
  cfg_t cfg;
  logic init_done;
  logic [BUFFERS-1:0] buf_free;
  logic ctx_free;
  logic [CTX_W-1:0] ctx_next;
  logic point_start;
  logic [CTX_W-1:0] point_ctx;
  logic point_buf;
  logic point_close;
  logic [CTX_W-1:0] close_ctx;
  pt_flags_t close_flags;
  logic synced;
  logic running;
  logic [BANKS-1:0][EV_LANES-1:0] upd_valid;
  upd_t [BANKS-1:0][EV_LANES-1:0] upd;
  logic [BANKS-1:0][LEVEL_W-1:0] fifo_level;
  cnt_inc_t cnt;
  logic [EV_LANES-1:0] acc_valid;
  logic [EV_LANES-1:0][CH_W-1:0] acc_chan;
  logic [EV_LANES-1:0] ref_evt_valid;
  logic [EV_LANES-1:0] ref_evt_chan;
  logic [EV_LANES-1:0][TS_W-1:0] ref_evt_ts;
  logic shot_close;
  logic [CTX_W-1:0] shot_ctx;
  logic coarse_valid;
  logic [CTX_W-1:0] coarse_ctx;
  logic coarse_buf;
  logic pick_done;
  logic [EV_LANES-1:0] mask_buf;
  logic [EV_LANES-1:0][5:0] mask_chan;
  logic [EV_LANES-1:0][PAGES-1:0] mask;
  logic [SHOTS_W-1:0] close_n_fine;
  logic close_short;
  logic guard_mark;
  logic [CTX_W-1:0] guard_mark_ctx;

  lrp_ingress u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tdc_valid    (tdc_valid),
      .i_tdc_data     (tdc_data),
      .o_tdc_ready    (tdc_ready),
      .i_mrk_valid    (mrk_valid),
      .i_mrk_tag      (mrk_tag),
      .o_mrk_ready    (mrk_ready),
      .i_arm          (arm),
      .i_cfg          (cfg),
      .i_init_done    (init_done),
      .i_buf_free     (buf_free),
      .i_ctx_free     (ctx_free),
      .i_ctx_next     (ctx_next),
      .o_point_start  (point_start),
      .o_point_ctx    (point_ctx),
      .o_point_buf    (point_buf),
      .o_point_close  (point_close),
      .o_close_ctx    (close_ctx),
      .o_close_flags  (close_flags),
      .o_synced       (synced),
      .o_running      (running),
      .o_upd_valid    (upd_valid),
      .o_upd          (upd),
      .i_fifo_level   (fifo_level),
      .o_cnt          (cnt),
      .o_acc_valid    (acc_valid),
      .o_acc_chan     (acc_chan),
      .o_ref_evt_valid(ref_evt_valid),
      .o_ref_evt_chan (ref_evt_chan),
      .o_ref_evt_ts   (ref_evt_ts),
      .o_shot_close   (shot_close),
      .o_shot_ctx     (shot_ctx),
      .o_coarse_valid (coarse_valid),
      .o_coarse_ctx   (coarse_ctx),
      .o_coarse_buf   (coarse_buf),
      .i_pick_done    (pick_done),
      .o_mask_buf     (mask_buf),
      .o_mask_chan    (mask_chan),
      .i_mask         (mask),
      .o_close_n_fine (close_n_fine),
      .o_close_short  (close_short),
      .o_guard        (guard_mark),
      .o_guard_ctx    (guard_mark_ctx)
  );

  // page masks as the pick leaves them, one set per buffer
  logic [PAGES-1:0] env_mask[BUFFERS][RX_CHANNELS];

  always_comb begin
    for (int l = 0; l < EV_LANES; l++) mask[l] = env_mask[mask_buf[l]][mask_chan[l]];
  end

  // the coarse marker output is valid in the cycle of the marker
  logic coarse_seen;
  logic [CTX_W-1:0] coarse_ctx_seen;
  logic coarse_buf_seen;

  always @(posedge clk) begin
    coarse_seen <= coarse_valid;
    coarse_ctx_seen <= coarse_ctx;
    coarse_buf_seen <= coarse_buf;
  end

  // results
  int checks;
  int errors;
  longint cycle;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // expected outputs per cycle, from the model
  typedef struct {
    bit point_start;
    int point_ctx;
    int point_buf;
    bit point_close;
    int close_ctx;
    pt_flags_t close_flags;
    int close_n_fine;
    bit close_short;
    bit guard;
    int guard_ctx;
    bit shot_close;
    int shot_ctx;
    bit coarse;
    int coarse_ctx;
    int coarse_buf;
    cnt_inc_t cnt;
    logic [EV_LANES-1:0] acc_valid;
    logic [EV_LANES-1:0][CH_W-1:0] acc_chan;
    logic [EV_LANES-1:0] ref_valid;
    logic [EV_LANES-1:0] ref_chan;
    logic [EV_LANES-1:0][TS_W-1:0] ref_ts;
    logic [BANKS-1:0][EV_LANES-1:0] upd_valid;
    upd_t [BANKS-1:0][EV_LANES-1:0] upd;
  } expect_t;

  expect_t expected[longint];

  function automatic expect_t blank();
    expect_t e;
    e.point_start = 0;
    e.point_ctx = 0;
    e.point_buf = 0;
    e.point_close = 0;
    e.close_ctx = 0;
    e.close_flags = '0;
    e.close_n_fine = 0;
    e.close_short = 0;
    e.guard = 0;
    e.guard_ctx = 0;
    e.shot_close = 0;
    e.shot_ctx = 0;
    e.coarse = 0;
    e.coarse_ctx = 0;
    e.coarse_buf = 0;
    e.cnt = '0;
    e.acc_valid = '0;
    e.acc_chan = '0;
    e.ref_valid = '0;
    e.ref_chan = '0;
    e.ref_ts = '0;
    e.upd_valid = '0;
    e.upd = '0;
    return e;
  endfunction

  function automatic void touch(longint at);
    if (!expected.exists(at)) begin
      expected[at] = blank();
    end
  endfunction

  // model state
  typedef enum int {
    M_IDLE,
    M_SYNC,
    M_RUN
  } m_state_e;

  typedef enum int {
    Z_COARSE,
    Z_PICK,
    Z_FINE
  } m_phase_e;

  typedef struct {
    bit valid[EV_LANES];
    logic [31:0] data[EV_LANES];
    logic [PAGES-1:0] mask[EV_LANES];
    int mrk_kind;  // 0 none, 1 disarmed, 2 sync, 3 shot
    int mrk_tag;
    bit close;
    bit coarse;
    bit start;
    bit in_point;
    m_phase_e phase;
    int ev_buf;
    int mrk_ctx;
    int ev_ctx;
    int close_buf;
    int close_n_fine;
    bit close_short;
  } rec_t;

  typedef struct {
    longint from_cycle;
    longint push_cycle;
    int count[BANKS];
  } pending_t;

  typedef struct {
    longint at;
    bit coarse;
  } fence_mark_t;

  m_state_e m_state;
  int m_shot_count;
  int m_shots;
  int m_gate_lo;
  int m_gate_hi;
  int m_mode;
  bit m_zoom;
  int m_coarse_shots;
  bit m_start_pending;
  int m_cur_ctx;
  int m_cur_buf;
  int m_next_buf;
  bit m_held[BUFFERS];
  int m_open_tag;
  pt_flags_t m_flags;
  bit m_ready;
  bit m_have_prev;
  rec_t m_prev;
  pending_t m_pending[$];
  fence_mark_t m_fence_marks[$];
  m_phase_e m_phase;
  longint m_coarse_at;
  int m_fine_shots;
  bit m_pick_run;

  // pick schedule of the environment
  longint pick_done_at;
  int pick_buf;
  int pick_delay_mode;
  bit guard_probe;
  longint guard_probe_at;

  // zoom outcomes seen by the model
  longint z_coarse;
  longint z_coarse_fold;
  longint z_guard;
  longint z_map;
  longint z_run_fold;
  longint z_sel_fold;
  longint z_out;
  longint z_ref_gated;
  longint z_short;
  longint z_short_guard_close;
  longint z_fine_points;
  longint z_one_guard_shot;
  longint z_guard_edge;
  longint z_pick_edge;
  longint z_pick_block;
  longint z_fine_merge;
  longint z_clamp;

  function automatic void model_reset();
    m_state = M_IDLE;
    m_shot_count = 0;
    m_shots = 8;
    m_gate_lo = 0;
    m_gate_hi = 1023;
    m_mode = 0;
    m_zoom = 0;
    m_coarse_shots = 0;
    m_start_pending = 0;
    m_cur_ctx = 0;
    m_cur_buf = 0;
    m_next_buf = 0;
    m_held[0] = 0;
    m_held[1] = 0;
    m_open_tag = 0;
    m_flags = '0;
    m_ready = 0;
    m_have_prev = 0;
    m_pending.delete();
    m_fence_marks.delete();
    m_phase = Z_COARSE;
    m_coarse_at = 0;
    m_fine_shots = 0;
    m_pick_run = 0;
    pick_done_at = -1;
    expected.delete();
  endfunction

  function automatic int bank_of(int chan);
    if (chan >= 64) return REF_BANK0 + (chan - 64);
    return chan % 8;
  endfunction

  // outcome of a fine event (0 out, 1 mapped, 2 folded) and its buffer bin
  function automatic int fine_outcome(input logic [PAGES-1:0] m, input int tbin, input bit below,
                                      input int mode, output int bin);
    int seg_page[SEGMENTS];
    int page_seg[PAGES];
    int used;
    int p;
    int q;
    int s;
    used = 0;
    for (int j = 0; j < PAGES; j++) begin
      page_seg[j] = -1;
      if (m[j]) begin
        seg_page[used] = j;
        page_seg[j] = used;
        used++;
      end
    end
    p   = tbin / PAGE_BINS;
    bin = 0;
    if (!below && m[p]) begin
      bin = PAGE_BINS * page_seg[p] + tbin % PAGE_BINS;
      return 1;
    end
    if (mode == 0) return 0;
    q = -1;
    for (int j = PAGES - 1; j >= p; j--) if (m[j]) q = j;
    if (q < 0) return 0;
    // back to the first segment of the run
    s = page_seg[q];
    while (s > 0 && seg_page[s-1] == seg_page[s] - 1) s--;
    bin = PAGE_BINS * s;
    return 2;
  endfunction

  // classification and merge of the transfers of the previous cycle
  function automatic void model_classify(longint t);
    rec_t r;
    int exp_tag;
    bit mrk_err;
    bit acc[EV_LANES];
    int bin_eff[EV_LANES];
    int chan[EV_LANES];
    int res[EV_LANES];
    bit fine_acc[EV_LANES];
    int gate_lo;
    int gate_hi;
    pt_flags_t ev_flags;
    pt_flags_t close_flags_v;
    longint out_at;
    longint push_at;
    int used[BANKS];
    bit grouped[EV_LANES];
    r = m_prev;
    out_at = t + 1;
    touch(out_at);
    exp_tag  = (r.mrk_kind == 2 || r.mrk_kind == 3) ? ((r.mrk_tag + 1) % 256) : m_open_tag;
    mrk_err  = (r.mrk_kind == 3) && (r.mrk_tag != m_open_tag);
    ev_flags = '0;
    // a gate above the last bin acts as the last bin outside zoom points
    gate_lo  = m_gate_lo;
    gate_hi  = m_gate_hi;
    if (!m_zoom && gate_lo > 1023) gate_lo = 1023;
    if (!m_zoom && gate_hi > 1023) gate_hi = 1023;
    for (int l = 0; l < EV_LANES; l++) begin
      int flags;
      int tag;
      int tbin;
      bit receive;
      bit below;
      bit passed;
      acc[l] = 0;
      fine_acc[l] = 0;
      passed = 0;
      flags = r.data[l][31:30];
      tag = r.data[l][29:22];
      chan[l] = r.data[l][21:15];
      tbin = r.data[l][14:5];
      if (m_zoom && r.data[l][31]) tbin += 1024;
      res[l] = r.data[l][4:0];
      receive = chan[l] < 64;
      below = receive && tbin < gate_lo;
      bin_eff[l] = tbin;
      if (!r.valid[l]) continue;
      if (!r.in_point) begin
        expected[out_at].cnt.disarmed++;
      end else if (flags[0]) begin
        expected[out_at].cnt.tdc_err++;
        ev_flags.event_err = 1;
      end else if (chan[l] > 65) begin
        expected[out_at].cnt.chan_err++;
        ev_flags.event_err = 1;
      end else if (tag != exp_tag) begin
        expected[out_at].cnt.tag_err++;
        ev_flags.tag_err = 1;
      end else if (!receive && m_zoom && tbin > 1023) begin
        expected[out_at].cnt.gated++;
        z_ref_gated++;
      end else if (receive && tbin > gate_hi) begin
        expected[out_at].cnt.gated++;
      end else if (receive && below && m_mode == 0) begin
        expected[out_at].cnt.gated++;
      end else if (receive && m_zoom && r.phase == Z_PICK) begin
        expected[out_at].cnt.zoom_guard++;
        passed = 1;
        z_guard++;
      end else if (receive && m_zoom && r.phase == Z_COARSE) begin
        acc[l] = 1;
        passed = 1;
        z_coarse++;
        if (below) begin
          bin_eff[l] = 0;
          z_coarse_fold++;
        end else begin
          bin_eff[l] = tbin / 32 + 1;
        end
      end else if (receive && m_zoom) begin
        int outcome;
        int bin;
        passed  = 1;
        outcome = fine_outcome(r.mask[l], tbin, below, m_mode, bin);
        if (outcome == 0) begin
          expected[out_at].cnt.zoom_out++;
          z_out++;
        end else begin
          acc[l] = 1;
          fine_acc[l] = 1;
          bin_eff[l] = bin;
          if (outcome == 1) z_map++;
          else if (r.mask[l][tbin/PAGE_BINS]) z_sel_fold++;
          else z_run_fold++;
        end
      end else begin
        acc[l] = 1;
        passed = 1;
        if (below) bin_eff[l] = gate_lo - 1;
        if (!m_zoom && (m_gate_lo > 1023 || m_gate_hi > 1023)) z_clamp++;
      end
      if (acc[l]) expected[out_at].cnt.accepted++;
      if (passed) begin
        expected[out_at].acc_valid[l] = 1;
        expected[out_at].acc_chan[l]  = chan[l];
        if (!receive) begin
          expected[out_at].ref_valid[l] = 1;
          expected[out_at].ref_chan[l] = chan[l] - 64;
          expected[out_at].ref_ts[l] = r.data[l][14:0];
        end
      end
    end
    expected[out_at].shot_ctx = r.ev_ctx;
    if (r.mrk_kind == 3) begin
      expected[out_at].cnt.marker_err = mrk_err;
      expected[out_at].shot_close = 1;
      expected[out_at].shot_ctx = r.mrk_ctx;
    end
    if (r.mrk_kind == 1 || r.mrk_kind == 2) begin
      expected[out_at].cnt.marker_disarmed = 1;
    end
    if (r.mrk_kind == 2 || r.mrk_kind == 3) begin
      m_open_tag = (r.mrk_tag + 1) % 256;
    end

    // point flags
    if (r.close) begin
      close_flags_v = m_flags;
      close_flags_v.marker_err = m_flags.marker_err | mrk_err;
      expected[out_at].point_close = 1;
      expected[out_at].close_ctx = r.mrk_ctx;
      expected[out_at].close_flags = close_flags_v;
      expected[out_at].close_n_fine = r.close_n_fine;
      expected[out_at].close_short = r.close_short;
      m_flags = ev_flags;
    end else if (r.mrk_kind == 2) begin
      m_flags = ev_flags;
    end else begin
      m_flags = m_flags | ev_flags;
      m_flags.marker_err = m_flags.marker_err | mrk_err;
    end

    // fence: a close fence into every bank, a coarse fence into the receive banks
    if (r.close || r.coarse) begin
      touch(t + PUSH_DELAY - 1);
      for (int b = 0; b < BANKS; b++) begin
        if (r.coarse && b >= RX_BANKS) continue;
        expected[t+PUSH_DELAY-1].upd_valid[b][0]   = 1;
        expected[t+PUSH_DELAY-1].upd[b][0].fence   = 1;
        expected[t+PUSH_DELAY-1].upd[b][0].coarse  = r.coarse;
        expected[t+PUSH_DELAY-1].upd[b][0].buf_sel = r.close_buf[0];
      end
    end

    // merged updates
    push_at = (r.close || r.coarse) ? t + PUSH_DELAY : t + PUSH_DELAY - 1;
    touch(push_at);
    for (int b = 0; b < BANKS; b++) used[b] = 0;
    for (int l = 0; l < EV_LANES; l++) grouped[l] = 0;
    for (int l = 0; l < EV_LANES; l++) begin
      upd_t u;
      int   b;
      int   hits;
      if (!acc[l] || grouped[l]) continue;
      u = '0;
      u.buf_sel = r.ev_buf[0];
      u.slot = chan[l] >= 64 ? 0 : chan[l] / 8;
      u.bin = bin_eff[l];
      u.res[0] = res[l];
      hits = 1;
      for (int j = l + 1; j < EV_LANES; j++) begin
        if (acc[j] && chan[j] == chan[l] && bin_eff[j] == bin_eff[l]) begin
          grouped[j]  = 1;
          u.res[hits] = res[j];
          hits++;
        end
      end
      u.hits = hits;
      if (fine_acc[l] && hits > 1) z_fine_merge++;
      b = bank_of(chan[l]);
      expected[push_at].upd_valid[b][used[b]] = 1;
      expected[push_at].upd[b][used[b]] = u;
      used[b]++;
    end
  endfunction

  // framing of the transfers of this cycle and the next ready
  function automatic void model_step(longint t);
    rec_t r;
    bit take[EV_LANES];
    bit mrk_take;
    bit start_ok;
    bit last_shot;
    bit last_after;
    bit block_run;
    bit block_sync;
    bit room;
    bit guard;
    m_state_e next_state;
    int next_count;
    m_phase_e next_phase;
    pending_t p;

    // point configuration in the start cycle
    if (m_start_pending) begin
      m_shots = cfg.shots;
      m_gate_lo = cfg.gate_lo;
      m_gate_hi = cfg.gate_hi;
      m_mode = cfg.mode;
      m_zoom = cfg.zoom;
      m_coarse_shots = cfg.coarse_shots;
    end
    if (m_have_prev) model_classify(t);

    for (int l = 0; l < EV_LANES; l++) take[l] = tdc_valid[l] && m_ready;
    mrk_take = mrk_valid && m_ready;
    start_ok = buf_free[m_next_buf] && !m_held[m_next_buf] && ctx_free && !m_pick_run;
    last_shot = m_state == M_RUN && m_shot_count == m_shots - 1;

    r.mrk_kind = 0;
    r.close = 0;
    r.coarse = 0;
    r.start = 0;
    r.mrk_tag = mrk_tag;
    r.mrk_ctx = m_cur_ctx;
    r.close_buf = m_cur_buf;
    r.close_short = m_zoom && m_phase != Z_FINE;
    r.close_n_fine = m_zoom && m_phase == Z_FINE ? m_fine_shots : 0;
    guard = 0;
    for (int l = 0; l < EV_LANES; l++) begin
      r.valid[l] = take[l];
      r.data[l]  = tdc_data[l];
    end
    next_state = m_state;
    next_count = m_shot_count;
    next_phase = m_phase;
    case (m_state)
      M_IDLE: begin
        if (mrk_take) r.mrk_kind = 1;
        if (arm) next_state = M_SYNC;
      end
      M_SYNC: begin
        if (mrk_take) r.mrk_kind = 1;
        if (!arm) begin
          next_state = M_IDLE;
        end else if (mrk_take && start_ok) begin
          r.mrk_kind = 2;
          r.start = 1;
          next_state = M_RUN;
          next_count = 0;
        end
      end
      default: begin
        if (mrk_take) begin
          r.mrk_kind = 3;
          if (last_shot) begin
            r.close = 1;
            next_count = 0;
            if (arm && start_ok) r.start = 1;
            else if (arm) next_state = M_SYNC;
            else next_state = M_IDLE;
            if (m_zoom) begin
              if (m_phase == Z_FINE) z_fine_points++;
              else z_short++;
              if (m_phase == Z_PICK && t >= m_coarse_at + PICK_CYCLES) z_short_guard_close++;
            end
          end else begin
            next_count = m_shot_count + 1;
            // the marker of shot C ends the coarse phase, and the first marker at least
            // PICK_CYCLES later ends the pick phase
            if (m_zoom && m_phase == Z_COARSE && m_shot_count + 1 == m_coarse_shots) begin
              r.coarse   = 1;
              next_phase = Z_PICK;
            end else if (m_zoom && m_phase == Z_PICK && t >= m_coarse_at + PICK_CYCLES) begin
              guard = 1;
              next_phase = Z_FINE;
              m_fine_shots = m_shots - (m_shot_count + 1);
              if (m_shot_count + 1 == m_coarse_shots + 1) z_one_guard_shot++;
              if (t == m_coarse_at + PICK_CYCLES) z_guard_edge++;
            end else if (m_zoom && m_phase == Z_PICK && t == m_coarse_at + PICK_CYCLES - 1) begin
              z_pick_edge++;
            end
          end
        end
      end
    endcase
    if (r.start || r.close) next_phase = Z_COARSE;
    r.in_point = r.start || (m_state == M_RUN && !r.close);
    r.ev_buf = r.start ? m_next_buf : m_cur_buf;
    r.ev_ctx = r.start ? int'(ctx_next) : m_cur_ctx;
    r.phase = next_phase;
    for (int l = 0; l < EV_LANES; l++) r.mask[l] = env_mask[r.ev_buf][tdc_data[l][20:15]];

    if (r.start) begin
      touch(t + 1);
      expected[t+1].point_start = 1;
      expected[t+1].point_ctx   = ctx_next;
      expected[t+1].point_buf   = m_next_buf;
    end
    if (guard) begin
      touch(t + 1);
      expected[t+1].guard = 1;
      expected[t+1].guard_ctx = m_cur_ctx;
    end
    if (r.coarse) begin
      touch(t + 1);
      expected[t+1].coarse = 1;
      expected[t+1].coarse_ctx = m_cur_ctx;
      expected[t+1].coarse_buf = m_cur_buf;
      m_coarse_at = t;
      // the pick of the environment ends within PICK_CYCLES - 1 cycles
      case (pick_delay_mode)
        0: pick_done_at = t + 500 + $urandom_range(200);
        1: pick_done_at = t + 1 + $urandom_range(3);
        2: pick_done_at = t + PICK_CYCLES - 1 - $urandom_range(2);
        default: pick_done_at = t + 1 + $urandom_range(PICK_CYCLES - 2);
      endcase
      pick_buf = m_cur_buf;
      // a marker held back to the last cycle of the pick timer or the first after it
      guard_probe_at = t + PICK_CYCLES - 1 + $urandom_range(1);
    end

    // entries inside ingress
    p.from_cycle = t;
    p.push_cycle = t + PUSH_DELAY + ((r.close || r.coarse) ? 1 : 0);
    for (int b = 0; b < BANKS; b++) p.count[b] = 0;
    for (int l = 0; l < EV_LANES; l++) begin
      int ch;
      ch = tdc_data[l][21:15];
      if (take[l] && ch <= 65) p.count[bank_of(ch)]++;
    end
    m_pending.push_back(p);
    if (r.close || r.coarse) begin
      fence_mark_t f;
      f.at = t;
      f.coarse = r.coarse;
      m_fence_marks.push_back(f);
    end
    while (m_pending.size() > 0 && m_pending[0].push_cycle <= t) void'(m_pending.pop_front());
    while (m_fence_marks.size() > 0 && m_fence_marks[0].at + PUSH_DELAY - 1 < t)
    void'(m_fence_marks.pop_front());

    room = 1;
    for (int b = 0; b < BANKS; b++) begin
      int used;
      used = fifo_level[b];
      foreach (m_pending[i]) begin
        if (m_pending[i].from_cycle <= t && t < m_pending[i].push_cycle)
          used += m_pending[i].count[b];
      end
      touch(t);
      for (int s = 0; s < EV_LANES; s++) used += expected[t].upd_valid[b][s];
      // a fence counts from the cycle after its marker up to the cycle before its push
      foreach (m_fence_marks[i]) begin
        if (m_fence_marks[i].at + 1 <= t && t <= m_fence_marks[i].at + PUSH_DELAY - 1
            && (b < RX_BANKS || !m_fence_marks[i].coarse))
          used++;
      end
      if (used > ROOM_LIMIT) room = 0;
    end

    last_after = next_state == M_RUN && !r.start && next_count == m_shots - 1;
    block_run  = arm && !start_ok && last_after;
    block_sync = arm && !start_ok && next_state == M_SYNC;
    touch(t + 1);
    expected[t+1].cnt.overrun = block_run;
    if (block_run && m_pick_run) z_pick_block++;

    // state update
    m_held[0] = m_held[0] && buf_free[0];
    m_held[1] = m_held[1] && buf_free[1];
    if (r.start) begin
      m_held[m_next_buf] = 1;
      m_cur_ctx = ctx_next;
      m_cur_buf = m_next_buf;
      m_next_buf = 1 - m_next_buf;
    end
    if (r.coarse) m_pick_run = 1;
    else if (pick_done) m_pick_run = 0;
    m_state = next_state;
    m_shot_count = next_count;
    m_phase = next_phase;
    m_start_pending = r.start;
    m_ready = init_done && room && !r.close && !r.coarse && !block_run && !block_sync;
    m_prev = r;
    m_have_prev = 1;
  endfunction

  // comparison of the dut outputs of this cycle
  function automatic void compare(longint t);
    expect_t e;
    touch(t);
    e = expected[t];
    check(tdc_ready === {EV_LANES{m_ready}} && mrk_ready === m_ready, $sformatf(
          "ready %b, model %b", tdc_ready, m_ready));
    check(running === (m_state != M_IDLE) && synced === (m_state == M_RUN), $sformatf(
          "running %b synced %b, model state %0d", running, synced, m_state));
    check(point_start === e.point_start, "point start");
    if (e.point_start) begin
      check(point_ctx == CTX_W'(e.point_ctx) && point_buf == e.point_buf[0],
            "point context or buffer");
    end
    check(point_close === e.point_close, "point close");
    if (e.point_close) begin
      check(
          close_ctx == CTX_W'(e.close_ctx) && close_flags == e.close_flags, $sformatf(
          "close ctx %0d flags %b, model %0d %b", close_ctx, close_flags, e.close_ctx, e.close_flags
          ));
      check(close_n_fine == SHOTS_W'(e.close_n_fine) && close_short === e.close_short, $sformatf(
            "close fine shots %0d short %b, model %0d %b",
            close_n_fine,
            close_short,
            e.close_n_fine,
            e.close_short
            ));
    end
    check(guard_mark === e.guard, $sformatf("guard marker %b, model %b", guard_mark, e.guard));
    if (e.guard) begin
      check(guard_mark_ctx == CTX_W'(e.guard_ctx), $sformatf(
            "guard marker context %0d, model %0d", guard_mark_ctx, e.guard_ctx));
    end
    check(coarse_seen === e.coarse, $sformatf("coarse marker %b, model %b", coarse_seen, e.coarse));
    if (e.coarse) begin
      check(coarse_ctx_seen == CTX_W'(e.coarse_ctx) && coarse_buf_seen == e.coarse_buf[0],
            "coarse marker context or buffer");
    end
    check(shot_close === e.shot_close, "shot close");
    if (m_have_prev)
      check(shot_ctx == CTX_W'(e.shot_ctx), $sformatf(
            "shot context %0d, model %0d", shot_ctx, e.shot_ctx));
    check(cnt === e.cnt, $sformatf("counter increments %p, model %p", cnt, e.cnt));
    check(acc_valid === e.acc_valid, "accumulated valid");
    check(ref_evt_valid === e.ref_valid, "reference valid");
    for (int l = 0; l < EV_LANES; l++) begin
      if (e.acc_valid[l]) check(acc_chan[l] == e.acc_chan[l], "accumulated channel");
      if (e.ref_valid[l]) begin
        check(ref_evt_chan[l] == e.ref_chan[l] && ref_evt_ts[l] == e.ref_ts[l], "reference event");
      end
    end
    check(upd_valid === e.upd_valid, $sformatf("push valid %h, model %h", upd_valid, e.upd_valid));
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < EV_LANES; s++) begin
        if (e.upd_valid[b][s]) begin
          check(upd[b][s] === e.upd[b][s], $sformatf(
                "bank %0d slot %0d entry %p, model %p", b, s, upd[b][s], e.upd[b][s]));
        end
      end
    end
    if (expected.exists(t - 2)) expected.delete(t - 2);
  endfunction

  // environment: bank fifos, buffers, contexts, page masks
  int fifo_count[BANKS];
  int drain_percent;
  int buf_state[BUFFERS];  // 0 free, 1 accumulating, 2 closed
  int fence_seen[BUFFERS];
  int coarse_fence_seen[BUFFERS];
  longint buf_free_at[BUFFERS];
  int sweep_min;
  int sweep_span;
  bit ctx_busy[CONTEXTS];
  longint ctx_release_at[CONTEXTS];
  int release_span;
  bit fifo_stall;
  int mask_style;

  // a mask of at most eight pages, sometimes empty, full or in runs
  function automatic logic [PAGES-1:0] random_mask();
    logic [PAGES-1:0] m;
    int pages;
    int kind;
    m = '0;
    kind = mask_style >= 0 ? mask_style : $urandom_range(9);
    if (kind == 0) return m;
    pages = kind <= 2 ? SEGMENTS : 1 + $urandom_range(SEGMENTS - 1);
    if (kind == 3) begin
      int first;
      first = $urandom_range(PAGES - pages);
      for (int j = 0; j < pages; j++) m[first+j] = 1'b1;
      return m;
    end
    while ($countones(m) < pages) m[$urandom_range(PAGES-1)] = 1'b1;
    return m;
  endfunction

  function automatic void new_masks(int buffer);
    for (int c = 0; c < RX_CHANNELS; c++) env_mask[buffer][c] = random_mask();
  endfunction

  function automatic void env_reset();
    for (int b = 0; b < BANKS; b++) fifo_count[b] = 0;
    for (int i = 0; i < BUFFERS; i++) begin
      buf_state[i] = 0;
      fence_seen[i] = 0;
      coarse_fence_seen[i] = 0;
      buf_free_at[i] = -1;
      new_masks(i);
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_busy[c] = 0;
      ctx_release_at[c] = -1;
    end
  endfunction

  function automatic void env_drive();
    for (int b = 0; b < BANKS; b++) fifo_level[b] = LEVEL_W'(fifo_count[b]);
    for (int i = 0; i < BUFFERS; i++) buf_free[i] = buf_state[i] == 0;
    ctx_free = 0;
    ctx_next = 0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (!ctx_busy[c]) begin
        ctx_free = 1;
        ctx_next = CTX_W'(c);
      end
    end
    // the pick writes the masks of its buffer by the cycle of its done pulse
    pick_done = cycle == pick_done_at;
    if (pick_done) new_masks(pick_buf);
  endfunction

  // totals for conservation
  longint taken_events;
  longint pushed_hits;
  longint counted_events;
  longint accepted_events;
  longint kind_count[6];
  longint seen_hits[EV_LANES+1];
  longint seen_fences;
  longint seen_coarse_fences;
  longint seen_points;
  longint seen_overrun;
  longint ready_cycles;
  longint measured_cycles;

  function automatic void env_update(longint t);
    for (int b = 0; b < BANKS; b++) begin
      int pushes;
      pushes = 0;
      for (int s = 0; s < EV_LANES; s++) begin
        if (upd_valid[b][s] === 1'b1) begin
          pushes++;
          if (upd[b][s].fence && upd[b][s].coarse) begin
            coarse_fence_seen[upd[b][s].buf_sel]++;
            seen_coarse_fences++;
            check(b < RX_BANKS, "coarse fence into a reference bank");
            check(buf_state[upd[b][s].buf_sel] != 2, "coarse fence into a closed buffer");
          end else if (upd[b][s].fence) begin
            fence_seen[upd[b][s].buf_sel]++;
            seen_fences++;
            check(buf_state[upd[b][s].buf_sel] != 2, "fence into a closed buffer");
          end else begin
            pushed_hits += upd[b][s].hits;
            if (upd[b][s].hits <= EV_LANES) seen_hits[upd[b][s].hits]++;
            check(buf_state[upd[b][s].buf_sel] != 2, "update into a closed buffer");
            buf_state[upd[b][s].buf_sel] = 1;
          end
        end
      end
      check(fifo_count[b] + pushes <= BANK_FIFO_DEPTH, $sformatf("bank %0d overflow", b));
      fifo_count[b] += pushes;
      if (fifo_count[b] > 0 && !fifo_stall && $urandom_range(99) < drain_percent) fifo_count[b]--;
    end
    for (int i = 0; i < BUFFERS; i++) begin
      if (fence_seen[i] == BANKS) begin
        fence_seen[i]  = 0;
        buf_state[i]   = 2;
        buf_free_at[i] = t + sweep_min + $urandom_range(sweep_span);
      end
      if (coarse_fence_seen[i] == RX_BANKS) coarse_fence_seen[i] = 0;
      if (buf_state[i] == 2 && t >= buf_free_at[i]) buf_state[i] = 0;
    end
    if (point_start === 1'b1) begin
      check(!ctx_busy[point_ctx], "point started on a busy context");
      check(buf_state[point_buf] == 0, "point started on a busy buffer");
      ctx_busy[point_ctx] = 1;
    end
    if (point_close === 1'b1) begin
      ctx_release_at[close_ctx] = t + 1 + $urandom_range(release_span);
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_busy[c] && ctx_release_at[c] >= 0 && t >= ctx_release_at[c]) begin
        ctx_busy[c] = 0;
        ctx_release_at[c] = -1;
      end
    end
    if (rst_n) begin
      accepted_events += cnt.accepted;
      kind_count[0] += cnt.tag_err;
      kind_count[1] += cnt.chan_err;
      kind_count[2] += cnt.tdc_err;
      kind_count[3] += cnt.gated;
      kind_count[4] += cnt.disarmed;
      kind_count[5] += cnt.marker_err;
      seen_points += point_close;
      seen_overrun += cnt.overrun;
      counted_events += cnt.tag_err + cnt.chan_err + cnt.tdc_err + cnt.gated + cnt.disarmed
          + cnt.zoom_guard + cnt.zoom_out;
    end
  endfunction

  // traffic
  int rate_percent;
  int bad_chan_percent;
  int tdc_err_percent;
  int tag_err_percent;
  int hot_percent;
  int hot_spread;
  int tag_jump_percent;
  int shot_events_max;
  int mrk_gap;
  int gen_tag;
  int shot_left;
  int next_shot_events;
  bit mrk_pending;
  bit arm_random;
  bit arm_start;
  bit uniform_only;
  int zoom_percent;
  logic [31:0] lane_word[EV_LANES];
  bit lane_busy[EV_LANES];
  int lane_shot[EV_LANES];
  int hot_chan;
  int hot_bin;
  bit hot_high;
  int storm_bank;

  function automatic logic [31:0] make_event(int tag);
    int chan;
    int bin;
    logic [1:0] flags;
    logic [31:0] word;
    bit hot;
    hot = 0;
    if (uniform_only) begin
      chan  = $urandom_range(CHANNELS - 1);
      bin   = $urandom_range(1023);
      flags = 2'b00;
    end else begin
      if (storm_bank >= int'(RX_BANKS) && $urandom_range(9) != 0) begin
        chan = RX_CHANNELS + $urandom_range(REF_CHANNELS - 1);
        bin  = $urandom_range(1023);
      end else if (storm_bank >= 0 && $urandom_range(9) != 0) begin
        chan = storm_bank + 8 * $urandom_range(7);
        bin  = $urandom_range(1023);
      end else if ($urandom_range(99) < hot_percent) begin
        chan = hot_chan;
        hot  = 1;
        if (hot_spread > 0) bin = (hot_bin + $urandom_range(hot_spread)) % 1024;
        else bin = hot_bin + ($urandom_range(3) == 0 ? 1 : 0);
      end else if ($urandom_range(99) < bad_chan_percent) begin
        chan = 66 + $urandom_range(61);
        bin  = $urandom_range(1023);
      end else begin
        chan = $urandom_range(CHANNELS - 1);
        bin  = $urandom_range(1023);
      end
      // bit 31 is timestamp bit 15 in zoom points
      flags = 2'($urandom_range(3));
      if (hot) flags[1] = hot_high;
      if ($urandom_range(99) >= tdc_err_percent) flags[0] = 1'b0;
      if ($urandom_range(99) < tag_err_percent) tag = $urandom_range(255);
    end
    word = {flags, 8'(tag), 7'(chan), 10'(bin), 5'($urandom_range(31))};
    return word;
  endfunction

  function automatic int early_count();
    int n;
    n = 0;
    for (int k = 0; k < EV_LANES; k++) if (lane_busy[k] && lane_shot[k] == -1) n++;
    return n;
  endfunction

  // drive the inputs of this cycle, after the previous cycle's transfers
  function automatic void gen_drive(bit took[EV_LANES], bit mrk_took);
    for (int l = 0; l < EV_LANES; l++) begin
      if (took[l]) begin
        lane_busy[l] = 0;
        if (lane_shot[l] == gen_tag) shot_left--;
      end
    end
    if (mrk_took) begin
      mrk_pending = 0;
      if ($urandom_range(99) < tag_jump_percent)
        gen_tag = (gen_tag + 2 + $urandom_range(100)) % 256;
      else gen_tag = (gen_tag + 1) % 256;
      shot_left = next_shot_events;
      next_shot_events = $urandom_range(shot_events_max);
    end
    // a marker once every event of its shot is accepted, after a random gap
    if (!mrk_pending && shot_left == 0) begin
      bit idle;
      idle = 1;
      for (int l = 0; l < EV_LANES; l++) if (lane_busy[l]) idle = 0;
      if (guard_probe && m_phase == Z_PICK) mrk_pending = idle && cycle >= guard_probe_at;
      else if (idle && (mrk_gap == 0 || $urandom_range(mrk_gap) == 0)) mrk_pending = 1;
    end
    for (int l = 0; l < EV_LANES; l++) begin
      if (!lane_busy[l] && $urandom_range(99) < rate_percent) begin
        int waiting;
        waiting = 0;
        for (int k = 0; k < EV_LANES; k++) if (lane_busy[k] && lane_shot[k] == gen_tag) waiting++;
        if (!mrk_pending && shot_left > waiting) begin
          lane_word[l] = make_event(gen_tag);
          lane_shot[l] = gen_tag;
          lane_busy[l] = 1;
        end else if (mrk_pending && next_shot_events > early_count()) begin
          // events of the next shot next to its marker
          lane_word[l] = make_event((gen_tag + 1) % 256);
          lane_shot[l] = -1;
          lane_busy[l] = 1;
        end
      end
    end
    for (int l = 0; l < EV_LANES; l++) begin
      tdc_valid[l] = lane_busy[l];
      tdc_data[l]  = lane_busy[l] ? lane_word[l] : $urandom();
    end
    mrk_valid = mrk_pending;
    mrk_tag   = TAG_W'(gen_tag);
  endfunction

  // next-shot events that were taken with the marker count towards that shot
  function automatic void gen_fixup(bit took[EV_LANES], bit mrk_took);
    for (int l = 0; l < EV_LANES; l++) begin
      if (lane_busy[l] && lane_shot[l] == -1) begin
        if (mrk_took && took[l]) begin
          next_shot_events--;
          lane_busy[l] = 0;
        end else if (mrk_took) begin
          lane_shot[l] = -2;
          next_shot_events--;
        end
      end
    end
  endfunction

  // gates of 11 bits, which a point without zoom sees as at most 1023
  function automatic cfg_t random_cfg();
    cfg_t c;
    int   lo;
    int   hi;
    int   range;
    c = '0;
    c.shots = SHOTS_W'(8 + $urandom_range(8));
    c.mode = $urandom_range(1) ? MODE_FIRST_PHOTON : MODE_MULTI_EVENT;
    c.zoom = $urandom_range(99) < zoom_percent;
    range = (c.zoom || $urandom_range(3) == 0) ? 2047 : 1023;
    case ($urandom_range(
        5
    ))
      0: lo = 0;
      1: lo = 1024 + $urandom_range(1023);
      default: lo = $urandom_range(range == 2047 ? 1200 : 300);
    endcase
    case ($urandom_range(
        3
    ))
      0: hi = range;
      1: hi = 2047;
      default: hi = lo + $urandom_range(range > lo ? range - lo : 0);
    endcase
    if (hi > 2047) hi = 2047;
    if (hi < lo) hi = lo;
    c.gate_lo = TBIN_W'(lo);
    c.gate_hi = TBIN_W'(hi);
    c.echoes = 3'd4;
    c.coarse_shots =
        COARSE_SHOTS_W'(ZOOM_MIN_COARSE + $urandom_range(c.shots / 2 - ZOOM_MIN_COARSE));
    c.min_count = CNT_W'($urandom_range(3));
    return c;
  endfunction

  // every event is pushed as a hit or counted as discarded
  task automatic conservation(input string phase);
    $display(
        "tb_lrp_ingress: %s phase took %0d events, %0d hits pushed, %0d accepted, %0d discarded",
        phase, taken_events, pushed_hits, accepted_events, counted_events);
    $display(
        "tb_lrp_ingress: tag %0d, channel %0d, tdc %0d, gated %0d, disarmed %0d, marker errors %0d",
        kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4], kind_count[5]);
    $display(
        "tb_lrp_ingress: pushes with 1..4 hits %0d %0d %0d %0d, fences %0d, coarse fences %0d, points %0d, overrun cycles %0d",
        seen_hits[1], seen_hits[2], seen_hits[3], seen_hits[4], seen_fences, seen_coarse_fences,
        seen_points, seen_overrun);
    if (phase == "random" || phase == "zoom") begin
      for (int k = 0; k < 6; k++) check(kind_count[k] > 0, "an event outcome was never seen");
      for (int h = 1; h <= EV_LANES; h++) check(seen_hits[h] > 0, "a merge size was never seen");
      check(seen_overrun > 0 && seen_points > 10, "no overrun or too few points");
    end
    if (phase == "random") check(z_clamp > 0, "no point without zoom with a gate above 1023");
    if (phase == "zoom") begin
      $display(
          "tb_lrp_ingress: zoom coarse %0d (fold %0d), guard %0d, mapped %0d, run folds %0d, folds on a selected page %0d, out %0d",
          z_coarse, z_coarse_fold, z_guard, z_map, z_run_fold, z_sel_fold, z_out);
      $display(
          "tb_lrp_ingress: zoom markers in the last cycle of the pick timer %0d, guard markers in its first cycle after %0d",
          z_pick_edge, z_guard_edge);
      $display(
          "tb_lrp_ingress: zoom points with fine shots %0d (one guard shot %0d), short %0d (closed by the guard marker %0d), fine merges %0d, reference gated %0d, overrun cycles for a pick %0d",
          z_fine_points, z_one_guard_shot, z_short, z_short_guard_close, z_fine_merge, z_ref_gated,
          z_pick_block);
      check(z_coarse > 0 && z_coarse_fold > 0 && z_guard > 0 && z_map > 0,
            "a zoom outcome was never seen");
      check(z_run_fold > 0 && z_sel_fold > 0 && z_out > 0 && z_ref_gated > 0,
            "a zoom outcome was never seen");
      check(z_fine_points > 0 && z_one_guard_shot > 0 && z_short > 0 && z_short_guard_close > 0,
            "a kind of zoom point was never seen");
      check(z_fine_merge > 0 && z_pick_block > 0 && seen_coarse_fences > 0,
            "no fine merge, pick block or coarse fence");
      check(z_pick_edge > 0 && z_guard_edge > 0, "no marker at the end of the pick timer");
    end
    for (int k = 0; k < 6; k++) kind_count[k] = 0;
    for (int h = 0; h <= EV_LANES; h++) seen_hits[h] = 0;
    seen_fences = 0;
    seen_coarse_fences = 0;
    seen_points = 0;
    seen_overrun = 0;
    check(taken_events > 0, "no events taken");
    check(accepted_events == pushed_hits, "accepted events differ from pushed hits");
    check(taken_events == pushed_hits + counted_events, "events lost or duplicated");
    taken_events = 0;
    pushed_hits = 0;
    accepted_events = 0;
    counted_events = 0;
  endtask

  // one run of traffic
  task automatic run(input int cycles, input bit measure);
    bit took[EV_LANES];
    bit mrk_took;
    for (int l = 0; l < EV_LANES; l++) begin
      lane_busy[l] = 0;
      took[l] = 0;
    end
    mrk_took = 0;
    mrk_pending = 0;
    shot_left = $urandom_range(shot_events_max);
    next_shot_events = $urandom_range(shot_events_max);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      cycle++;
      compare(cycle);
      gen_fixup(took, mrk_took);
      gen_drive(took, mrk_took);
      env_drive();
      // arming goes through the model step of the cycle it is sampled in
      if (arm_start) begin
        arm = 1'b1;
        arm_start = 1'b0;
      end
      if (arm_random && $urandom_range(2999) == 0) arm = !arm;
      if (!arm && arm_random && $urandom_range(199) == 0) arm = 1;
      if (!measure && $urandom_range(499) == 0) cfg = random_cfg();
      if (!measure)
        fifo_stall = $urandom_range(999) < 3 ? 1 : (fifo_stall && $urandom_range(19) != 0);
      model_step(cycle);
      for (int l = 0; l < EV_LANES; l++) begin
        took[l] = tdc_valid[l] && tdc_ready[l];
        if (took[l]) taken_events++;
      end
      mrk_took = mrk_valid && mrk_ready;
      if (measure) begin
        measured_cycles++;
        if (tdc_ready[0]) ready_cycles++;
      end
      env_update(cycle);
    end
    // drain: stop traffic and let everything reach the fifos and the pick end
    for (int n = 0; n < PICK_CYCLES + 40; n++) begin
      @(negedge clk);
      cycle++;
      compare(cycle);
      tdc_valid = '0;
      mrk_valid = 1'b0;
      env_drive();
      model_step(cycle);
      env_update(cycle);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    arm = 1'b0;
    tdc_valid = '0;
    mrk_valid = 1'b0;
    init_done = 1'b0;
    pick_done = 1'b0;
    env_reset();
    model_reset();
    env_drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < INIT_CYCLES; n++) begin
      @(negedge clk);
      cycle++;
      compare(cycle);
      init_done = n >= INIT_CYCLES - 4;
      env_drive();
      model_step(cycle);
      env_update(cycle);
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    taken_events = 0;
    pushed_hits = 0;
    counted_events = 0;
    accepted_events = 0;
    for (int k = 0; k < 6; k++) kind_count[k] = 0;
    for (int h = 0; h <= EV_LANES; h++) seen_hits[h] = 0;
    seen_fences = 0;
    seen_coarse_fences = 0;
    seen_points = 0;
    seen_overrun = 0;
    ready_cycles = 0;
    measured_cycles = 0;
    z_coarse = 0;
    z_coarse_fold = 0;
    z_guard = 0;
    z_map = 0;
    z_run_fold = 0;
    z_sel_fold = 0;
    z_out = 0;
    z_ref_gated = 0;
    z_short = 0;
    z_short_guard_close = 0;
    z_fine_points = 0;
    z_one_guard_shot = 0;
    z_guard_edge = 0;
    z_pick_edge = 0;
    z_pick_block = 0;
    z_fine_merge = 0;
    z_clamp = 0;
    gen_tag = 0;
    fifo_stall = 0;
    arm = 1'b0;
    arm_start = 1'b0;
    zoom_percent = 0;
    mask_style = -1;
    pick_delay_mode = 0;
    guard_probe = 0;
    guard_probe_at = 0;
    cfg = random_cfg();
    mrk_tag = '0;
    tdc_data = '0;

    // random traffic with errors, gates, disarm and slow banks
    rate_percent = 60;
    bad_chan_percent = 3;
    tdc_err_percent = 3;
    tag_err_percent = 2;
    hot_percent = 25;
    hot_spread = 0;
    hot_high = 0;
    tag_jump_percent = 3;
    shot_events_max = 100;
    mrk_gap = 0;
    uniform_only = 0;
    arm_random = 1;
    drain_percent = 45;
    sweep_min = 50;
    sweep_span = 700;
    release_span = 700;
    hot_chan = 5;
    hot_bin = 100;
    storm_bank = -1;
    do_reset();
    arm_start = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      hot_chan = $urandom_range(CHANNELS - 1);
      hot_bin = $urandom_range(1022);
      hot_percent = phase % 2 == 0 ? 15 : 85;
      // bank storm: every lane into one bank, different bins, slow retirement
      storm_bank = phase >= 6 ? $urandom_range(RX_BANKS - 1) : -1;
      drain_percent = phase >= 6 ? 30 : 45;
      rate_percent = phase >= 6 ? 100 : 60;
      run(RANDOM_CYCLES / 8, 1'b0);
    end
    storm_bank = -1;
    conservation("random");

    // zoom points among points without zoom, with shots from a few cycles to beyond the pick,
    // picks of every length and hot channels across pages
    zoom_percent = 75;
    cfg = random_cfg();
    for (int phase = 0; phase < 12; phase++) begin
      hot_chan = $urandom_range(RX_CHANNELS - 1);
      hot_bin = $urandom_range(1023);
      hot_high = $urandom_range(1);
      hot_percent = phase % 3 == 0 ? 15 : 70;
      hot_spread = phase % 3 == 2 ? 0 : 300;
      // short shots with the marker after the coarse marker placed at the pick timer's end
      guard_probe = phase % 4 == 1;
      mrk_gap = phase % 4 == 0 ? 0 : (guard_probe ? 10 : (phase % 4 == 2 ? 400 : 1200));
      shot_events_max = mrk_gap >= 400 ? 160 : (guard_probe ? 12 : 40);
      pick_delay_mode = guard_probe ? (phase == 9 ? 1 : 2) : phase % 4;
      mask_style = phase == 5 ? 3 : -1;
      // one phase storms the reference banks, which take no coarse fence
      storm_bank = phase == 8 ? RX_BANKS : -1;
      drain_percent = phase == 8 ? 30 : 45;
      rate_percent = phase == 8 ? 100 : 60;
      run(ZOOM_CYCLES / 12, 1'b0);
    end
    zoom_percent = 0;
    storm_bank = -1;
    mrk_gap = 0;
    hot_spread = 0;
    pick_delay_mode = 0;
    guard_probe = 0;
    mask_style = -1;
    shot_events_max = 100;
    conservation("zoom");

    // throughput: four uniform events per cycle, banks retire one entry per cycle
    do_reset();
    cfg = '0;
    cfg.shots = SHOTS_W'(32);
    cfg.gate_hi = TBIN_W'(1023);
    cfg.echoes = 3'd4;
    rate_percent = 100;
    uniform_only = 1;
    arm_random = 0;
    tag_jump_percent = 0;
    shot_events_max = 1200;
    drain_percent = 100;
    sweep_min = 20;
    sweep_span = 0;
    release_span = 10;
    fifo_stall = 0;
    arm_start = 1'b1;
    run(THROUGHPUT_CYCLES, 1'b1);
    $display("tb_lrp_ingress: throughput ready high on %0d of %0d cycles (%0.3f %%)", ready_cycles,
             measured_cycles, 100.0 * ready_cycles / measured_cycles);
    check(ready_cycles * 1000 >= measured_cycles * 995, "ready below 99.5 percent");
    conservation("throughput");

    // the same at three retirements in four cycles, for information
    do_reset();
    drain_percent = 75;
    ready_cycles = 0;
    measured_cycles = 0;
    arm_start = 1'b1;
    run(THROUGHPUT_CYCLES / 2, 1'b1);
    $display("tb_lrp_ingress: at 75 %% retirement ready high on %0.3f %% of cycles",
             100.0 * ready_cycles / measured_cycles);
    conservation("slow bank");

    if (errors == 0 && checks > 0) begin
      $display("tb_lrp_ingress: %0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("tb_lrp_ingress: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: no verdict after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
