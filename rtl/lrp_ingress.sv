module lrp_ingress
  import lrp_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic      [EV_LANES-1:0]               i_tdc_valid,
    input  logic      [EV_LANES-1:0][        31:0] i_tdc_data,
    output logic      [EV_LANES-1:0]               o_tdc_ready,
    input  logic                                   i_mrk_valid,
    input  logic      [   TAG_W-1:0]               i_mrk_tag,
    output logic                                   o_mrk_ready,
    input  logic                                   i_arm,
    // only the framing and gate fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_init_done,
    input  logic      [ BUFFERS-1:0]               i_buf_free,
    input  logic                                   i_ctx_free,
    input  logic      [   CTX_W-1:0]               i_ctx_next,
    output logic                                   o_point_start,
    output logic      [   CTX_W-1:0]               o_point_ctx,
    output logic                                   o_point_buf,
    output logic                                   o_point_close,
    output logic      [   CTX_W-1:0]               o_close_ctx,
    output pt_flags_t                              o_close_flags,
    output logic                                   o_synced,
    output logic                                   o_running,
    output logic      [   BANKS-1:0][EV_LANES-1:0] o_upd_valid,
    output upd_t      [   BANKS-1:0][EV_LANES-1:0] o_upd,
    input  logic      [   BANKS-1:0][ LEVEL_W-1:0] i_fifo_level,
    output cnt_inc_t                               o_cnt,
    output logic      [EV_LANES-1:0]               o_acc_valid,
    output logic      [EV_LANES-1:0][    CH_W-1:0] o_acc_chan,
    output logic      [EV_LANES-1:0]               o_ref_evt_valid,
    output logic      [EV_LANES-1:0]               o_ref_evt_chan,
    output logic      [EV_LANES-1:0][    TS_W-1:0] o_ref_evt_ts,
    output logic                                   o_shot_close,
    output logic      [   CTX_W-1:0]               o_shot_ctx,
    output logic                                   o_coarse_valid,
    output logic      [   CTX_W-1:0]               o_coarse_ctx,
    output logic                                   o_coarse_buf,
    input  logic                                   i_pick_done,
    output logic      [EV_LANES-1:0]               o_mask_buf,
    output logic      [EV_LANES-1:0][         5:0] o_mask_chan,
    input  logic      [EV_LANES-1:0][   PAGES-1:0] i_mask,
    output logic      [ SHOTS_W-1:0]               o_close_n_fine,
    output logic                                   o_close_short
);

  localparam int unsigned EV_CH_LSB = TS_W;
  localparam logic [CH_W-1:0] LAST_CHANNEL = CH_W'(CHANNELS - 1);

  // fifo budget: four updates and a fence must still fit
  localparam int unsigned BUDGET_W = LEVEL_W + 1;
  localparam int unsigned PUSH_RESERVE = EV_LANES + 1;
  localparam logic [BUDGET_W-1:0] BUDGET_LIMIT = BUDGET_W'(BANK_FIFO_DEPTH - PUSH_RESERVE);
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned TIMER_W = $clog2(PICK_CYCLES);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);

  typedef enum logic [1:0] {
    FRAME_IDLE = 2'd0,
    FRAME_SYNC = 2'd1,
    FRAME_RUN  = 2'd2
  } frame_e;

  typedef enum logic [1:0] {
    MRK_NONE     = 2'd0,
    MRK_DISARMED = 2'd1,
    MRK_SYNC     = 2'd2,
    MRK_SHOT     = 2'd3
  } mrk_kind_e;

  typedef enum logic [1:0] {
    PHASE_COARSE = 2'd0,
    PHASE_PICK   = 2'd1,
    PHASE_FINE   = 2'd2
  } phase_e;

  function automatic logic [BANK_W-1:0] bank_of(input logic [CH_W-1:0] chan);
    if (chan[CH_W-1]) begin
      return BANK_W'(REF_BANK0) + BANK_W'(chan[0]);
    end
    return BANK_W'(chan[SLOT_W-1:0]);
  endfunction

  function automatic logic [COUNT_W-1:0] count_of(input logic [EV_LANES-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int l = 0; l < EV_LANES; l++) begin
      total = total + COUNT_W'(bits[l]);
    end
    return total;
  endfunction

  // gate tests of a receive event. Outside zoom points a gate above the last bin acts as the last
  // bin, which changes only the low gate test of the last bin itself.
  function automatic logic [1:0] gate_test(input logic [TBIN_W-1:0] stamp,
                                           input logic [TBIN_W-1:0] low,
                                           input logic [TBIN_W-1:0] high, input logic zoomed);
    logic [TBIN_W-1:0] tbin;
    logic below;
    logic above;
    tbin  = {zoomed && stamp[TBIN_W-1], stamp[BIN_W-1:0]};
    below = tbin < low && !(!zoomed && low[TBIN_W-1] && stamp[BIN_W-1:0] == LAST_BIN);
    above = tbin > high;
    return {below, above};
  endfunction

  // pages below page p
  function automatic logic [PAGES-1:0] pages_below(input logic [PAGE_W-1:0] page);
    logic [PAGES-1:0] below;
    for (int j = 0; j < PAGES; j++) begin
      below[j] = PAGE_W'(j) < page;
    end
    return below;
  endfunction

  // ready and transfers
  logic ready_r;
  logic ready_nxt;
  logic [EV_LANES-1:0] lane_take;
  logic mrk_take;

  assign o_tdc_ready = {EV_LANES{ready_r}};
  assign o_mrk_ready = ready_r;
  assign lane_take = i_tdc_valid & {EV_LANES{ready_r}};
  assign mrk_take = i_mrk_valid && ready_r;

  // entries entering per bank this cycle
  logic [BANKS-1:0][COUNT_W-1:0] take_count;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [EV_LANES-1:0] hit;
      for (int l = 0; l < EV_LANES; l++) begin
        logic [CH_W-1:0] chan;
        chan   = i_tdc_data[l][EV_CH_LSB+:CH_W];
        hit[l] = lane_take[l] && chan <= LAST_CHANNEL && bank_of(chan) == BANK_W'(b);
      end
      take_count[b] = count_of(hit);
    end
  end

  // framing state
  frame_e state_r;
  frame_e state_nxt;
  logic [SHOTS_W-1:0] shot_count_r;
  logic [SHOTS_W-1:0] shot_count_nxt;
  logic [SHOTS_W-1:0] shots_r;
  logic [SHOTS_W-1:0] shots_now;
  logic [CTX_W-1:0] cur_ctx_r;
  logic cur_buf_r;
  logic next_buf_r;
  logic [BUFFERS-1:0] held_r;
  logic [BUFFERS-1:0] held_nxt;
  logic [BUFFERS-1:0] buf_avail;
  logic start_ok;
  logic last_shot;
  logic start_now;
  logic close_now;
  logic in_point_now;
  mrk_kind_e mrk_kind_now;
  logic start_pending_r;
  logic pick_run_r;

  assign shots_now = start_pending_r ? i_cfg.shots : shots_r;
  assign last_shot = state_r == FRAME_RUN && shot_count_r == shots_now - SHOTS_W'(1);
  assign buf_avail = i_buf_free & ~held_r;
  assign start_ok  = buf_avail[next_buf_r] && i_ctx_free && !pick_run_r;

  always_comb begin
    state_nxt = state_r;
    shot_count_nxt = shot_count_r;
    start_now = 1'b0;
    close_now = 1'b0;
    mrk_kind_now = MRK_NONE;

    case (state_r)
      FRAME_IDLE: begin
        if (mrk_take) begin
          mrk_kind_now = MRK_DISARMED;
        end
        if (i_arm) begin
          state_nxt = FRAME_SYNC;
        end
      end
      FRAME_SYNC: begin
        if (mrk_take) begin
          mrk_kind_now = MRK_DISARMED;
        end
        if (!i_arm) begin
          state_nxt = FRAME_IDLE;
        end else if (mrk_take && start_ok) begin
          mrk_kind_now = MRK_SYNC;
          start_now = 1'b1;
          state_nxt = FRAME_RUN;
          shot_count_nxt = '0;
        end
      end
      FRAME_RUN: begin
        if (mrk_take) begin
          mrk_kind_now = MRK_SHOT;
          if (last_shot) begin
            close_now = 1'b1;
            shot_count_nxt = '0;
            if (i_arm && start_ok) begin
              start_now = 1'b1;
            end else if (i_arm) begin
              state_nxt = FRAME_SYNC;
            end else begin
              state_nxt = FRAME_IDLE;
            end
          end else begin
            shot_count_nxt = shot_count_r + SHOTS_W'(1);
          end
        end
      end
      default: begin
        state_nxt = FRAME_IDLE;
      end
    endcase
  end

  // events of a marker cycle belong to the shot after the marker
  assign in_point_now = start_now || (state_r == FRAME_RUN && !close_now);

  always_comb begin
    held_nxt = held_r & i_buf_free;
    if (start_now) begin
      held_nxt[next_buf_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FRAME_IDLE;
      shot_count_r <= '0;
      cur_ctx_r <= '0;
      cur_buf_r <= 1'b0;
      next_buf_r <= 1'b0;
      held_r <= '0;
    end else begin
      state_r <= state_nxt;
      shot_count_r <= shot_count_nxt;
      held_r <= held_nxt;
      if (start_now) begin
        cur_ctx_r  <= i_ctx_next;
        cur_buf_r  <= next_buf_r;
        next_buf_r <= ~next_buf_r;
      end
    end
  end

  assign o_running = state_r != FRAME_IDLE;
  assign o_synced  = state_r == FRAME_RUN;

  // zoom phases of the open point
  logic zoom_r;
  logic zoom;
  logic [COARSE_SHOTS_W-1:0] coarse_shots_r;
  logic [COARSE_SHOTS_W-1:0] coarse_shots_now;
  phase_e phase_r;
  phase_e phase_nxt;
  logic [TIMER_W-1:0] pick_timer_r;
  logic [SHOTS_W-1:0] fine_shots_r;
  logic coarse_due_r;
  logic coarse_due_nxt;
  logic coarse_mrk;
  logic guard_mrk;
  logic close_short;
  logic [SHOTS_W-1:0] close_fine_shots;

  assign zoom = start_pending_r ? i_cfg.zoom : zoom_r;
  assign coarse_shots_now = start_pending_r ? i_cfg.coarse_shots : coarse_shots_r;
  // the next marker is the coarse marker. A start leaves shot count 0, which is never due.
  assign coarse_due_nxt = !start_now && state_nxt == FRAME_RUN && zoom && phase_nxt == PHASE_COARSE
      && shot_count_nxt == SHOTS_W'(coarse_shots_now) - SHOTS_W'(1);
  assign coarse_mrk = mrk_take && coarse_due_r;
  assign guard_mrk = mrk_take && state_r == FRAME_RUN && zoom
      && phase_r == PHASE_PICK && pick_timer_r == '0;
  assign close_short = zoom && phase_r != PHASE_FINE;
  assign close_fine_shots = phase_r == PHASE_FINE ? fine_shots_r : '0;

  always_comb begin
    phase_nxt = phase_r;
    if (start_now || close_now) begin
      phase_nxt = PHASE_COARSE;
    end else if (coarse_mrk) begin
      phase_nxt = PHASE_PICK;
    end else if (guard_mrk) begin
      phase_nxt = PHASE_FINE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_COARSE;
      coarse_due_r <= 1'b0;
      pick_timer_r <= '0;
      pick_run_r <= 1'b0;
      fine_shots_r <= '0;
    end else begin
      phase_r <= phase_nxt;
      coarse_due_r <= coarse_due_nxt;
      if (coarse_mrk) begin
        pick_timer_r <= TIMER_W'(PICK_CYCLES - 1);
      end else if (pick_timer_r != '0) begin
        pick_timer_r <= pick_timer_r - TIMER_W'(1);
      end
      if (coarse_mrk) begin
        pick_run_r <= 1'b1;
      end else if (i_pick_done) begin
        pick_run_r <= 1'b0;
      end
      if (guard_mrk) begin
        fine_shots_r <= shots_r - shot_count_r - SHOTS_W'(1);
      end
    end
  end

  assign o_coarse_valid = coarse_mrk;
  assign o_coarse_ctx   = cur_ctx_r;
  assign o_coarse_buf   = cur_buf_r;

  // page masks are read as the events transfer. The events of a start cycle are never fine.
  for (genvar l = 0; l < EV_LANES; l++) begin : g_mask_read
    assign o_mask_buf[l]  = cur_buf_r;
    assign o_mask_chan[l] = i_tdc_data[l][EV_CH_LSB+:6];
  end

  // stage 1 registers
  logic [EV_LANES-1:0] s1_valid_r;
  logic [EV_LANES-1:0][31:0] s1_data_r;
  logic [EV_LANES-1:0][PAGES-1:0] s1_mask_r;
  mrk_kind_e s1_mrk_kind_r;
  logic [TAG_W-1:0] s1_mrk_tag_r;
  logic s1_close_r;
  logic s1_coarse_r;
  logic s1_in_point_r;
  phase_e s1_phase_r;
  logic s1_ev_buf_r;
  logic [CTX_W-1:0] s1_mrk_ctx_r;
  logic [CTX_W-1:0] s1_ev_ctx_r;
  logic s1_fence_buf_r;
  logic s1_close_short_r;
  logic [SHOTS_W-1:0] s1_close_fine_r;
  logic [BANKS-1:0][COUNT_W-1:0] s1_count_r;
  logic [CTX_W-1:0] start_ctx_r;
  logic start_buf_r;
  logic s1_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
      s1_mrk_kind_r <= MRK_NONE;
      s1_close_r <= 1'b0;
      s1_coarse_r <= 1'b0;
      s1_in_point_r <= 1'b0;
      s1_count_r <= '0;
      start_pending_r <= 1'b0;
      s1_start_r <= 1'b0;
    end else begin
      s1_valid_r <= lane_take;
      s1_mrk_kind_r <= mrk_kind_now;
      s1_close_r <= close_now;
      s1_coarse_r <= coarse_mrk;
      s1_in_point_r <= in_point_now;
      s1_count_r <= take_count;
      start_pending_r <= start_now;
      s1_start_r <= start_now;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r <= i_tdc_data;
    s1_mask_r <= i_mask;
    s1_mrk_tag_r <= i_mrk_tag;
    s1_phase_r <= phase_nxt;
    s1_ev_buf_r <= start_now ? next_buf_r : cur_buf_r;
    s1_mrk_ctx_r <= cur_ctx_r;
    s1_ev_ctx_r <= start_now ? i_ctx_next : cur_ctx_r;
    s1_fence_buf_r <= cur_buf_r;
    s1_close_short_r <= close_short;
    s1_close_fine_r <= close_fine_shots;
    start_ctx_r <= i_ctx_next;
    start_buf_r <= next_buf_r;
  end

  assign o_point_start = start_pending_r;
  assign o_point_ctx   = start_ctx_r;
  assign o_point_buf   = start_buf_r;

  // point configuration, taken in the start cycle like the context
  logic [TBIN_W-1:0] gate_lo_r;
  logic [TBIN_W-1:0] gate_hi_r;
  acq_mode_e mode_r;
  logic [TBIN_W-1:0] gate_lo;
  logic ev_zoom;
  acq_mode_e mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shots_r <= SHOTS_W'(8);
      gate_lo_r <= '0;
      gate_hi_r <= TBIN_W'(LAST_BIN);
      mode_r <= MODE_MULTI_EVENT;
      zoom_r <= 1'b0;
      coarse_shots_r <= '0;
    end else if (start_pending_r) begin
      shots_r <= i_cfg.shots;
      gate_lo_r <= i_cfg.gate_lo;
      gate_hi_r <= i_cfg.gate_hi;
      mode_r <= i_cfg.mode;
      zoom_r <= i_cfg.zoom;
      coarse_shots_r <= i_cfg.coarse_shots;
    end
  end

  // the events of a start cycle take the new configuration. s1_start_r is a copy of
  // start_pending_r that keeps the load of the configuration registers off the event checks.
  assign gate_lo = s1_start_r ? i_cfg.gate_lo : gate_lo_r;
  assign mode = s1_start_r ? i_cfg.mode : mode_r;
  assign ev_zoom = s1_start_r ? i_cfg.zoom : zoom_r;

  logic [BIN_W-1:0] fold_bin;

  assign fold_bin = gate_lo[TBIN_W-1] ? LAST_BIN - BIN_W'(1) : gate_lo[BIN_W-1:0] - BIN_W'(1);

  // open shot tag
  logic [TAG_W-1:0] open_tag_r;
  logic [TAG_W-1:0] next_tag;
  logic [TAG_W-1:0] event_tag;
  logic mrk_tracked;
  logic mrk_err;

  assign next_tag = s1_mrk_tag_r + TAG_W'(1);
  assign mrk_tracked = s1_mrk_kind_r == MRK_SYNC || s1_mrk_kind_r == MRK_SHOT;
  assign event_tag = mrk_tracked ? next_tag : open_tag_r;
  assign mrk_err = s1_mrk_kind_r == MRK_SHOT && s1_mrk_tag_r != open_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_tag_r <= '0;
    end else if (mrk_tracked) begin
      open_tag_r <= next_tag;
    end
  end

  // event checks
  logic [EV_LANES-1:0] ev_disarmed;
  logic [EV_LANES-1:0] ev_tdc_err;
  logic [EV_LANES-1:0] ev_chan_err;
  logic [EV_LANES-1:0] ev_tag_err;
  logic [EV_LANES-1:0] ev_gated;
  logic [EV_LANES-1:0] ev_passed;
  logic [EV_LANES-1:0] ev_guard;
  logic [EV_LANES-1:0] ev_fine;
  logic [EV_LANES-1:0] ev_map;
  logic [EV_LANES-1:0] ev_run_fold;
  logic [EV_LANES-1:0] ev_out;
  logic [EV_LANES-1:0] ev_acc;
  logic [EV_LANES-1:0] ev_ref;
  logic [EV_LANES-1:0][CH_W-1:0] ev_chan;
  logic [EV_LANES-1:0][BIN_W-1:0] ev_bin;
  logic [EV_LANES-1:0][TBIN_W-1:0] ev_tbin;
  logic [EV_LANES-1:0][BIN_W-1:0] ev_bin_eff;
  logic [EV_LANES-1:0][RES_W-1:0] ev_res;
  logic [EV_LANES-1:0][BANK_W-1:0] ev_bank;
  logic [EV_LANES-1:0][SLOT_W-1:0] ev_slot;

  always_comb begin
    for (int l = 0; l < EV_LANES; l++) begin
      event_t              word;
      logic                checked;
      logic                receive;
      logic                below;
      logic                above;
      logic                zoomed;
      logic                fold;
      logic   [PAGE_W-1:0] page;
      logic                selected;
      logic                page_above;
      logic   [TBIN_W-1:0] stamp;
      logic   [       1:0] gates_new;
      logic   [       1:0] gates_open;
      word = event_t'(s1_data_r[l]);
      stamp = {word.flags[EV_FLAG_TDC_DROP], word.bin};
      ev_chan[l] = word.chan;
      ev_bin[l] = word.bin;
      ev_tbin[l] = {ev_zoom && word.flags[EV_FLAG_TDC_DROP], word.bin};
      ev_res[l] = word.res;
      ev_bank[l] = bank_of(word.chan);
      ev_slot[l] = word.chan[CH_W-1] ? '0 : word.chan[SLOT_W+:SLOT_W];
      receive = word.chan < CH_W'(RX_CHANNELS);
      // both gate sets are tested, so the start cycle only selects a result
      gates_new = gate_test(stamp, i_cfg.gate_lo, i_cfg.gate_hi, i_cfg.zoom);
      gates_open = gate_test(stamp, gate_lo_r, gate_hi_r, zoom_r);
      {below, above} = s1_start_r ? gates_new : gates_open;
      below = receive && below;
      above = (receive && above) || (!receive && ev_tbin[l][TBIN_W-1]);

      ev_disarmed[l] = s1_valid_r[l] && !s1_in_point_r;
      checked = s1_valid_r[l] && s1_in_point_r;
      ev_tdc_err[l] = checked && word.flags[EV_FLAG_TDC_ERR];
      checked = checked && !word.flags[EV_FLAG_TDC_ERR];
      ev_chan_err[l] = checked && word.chan > LAST_CHANNEL;
      checked = checked && word.chan <= LAST_CHANNEL;
      ev_tag_err[l] = checked && word.tag != event_tag;
      checked = checked && word.tag == event_tag;
      ev_gated[l] = checked && (above || (below && mode == MODE_MULTI_EVENT));
      ev_passed[l] = checked && !ev_gated[l];

      // receive events of a zoom point by phase
      zoomed = ev_passed[l] && receive && ev_zoom;
      page = ev_tbin[l][TBIN_W-1-:PAGE_W];
      selected = s1_mask_r[l][page];
      page_above = |(s1_mask_r[l] & ~pages_below(page));
      ev_guard[l] = zoomed && s1_phase_r == PHASE_PICK;
      ev_fine[l] = zoomed && s1_phase_r == PHASE_FINE;
      ev_map[l] = ev_fine[l] && !below && selected;
      ev_run_fold[l] = ev_fine[l] && mode == MODE_FIRST_PHOTON && (below || !selected) && page_above;
      ev_out[l] = ev_fine[l] && !ev_map[l] && !ev_run_fold[l];

      ev_acc[l] = ev_passed[l] && !ev_guard[l] && !ev_out[l];
      ev_ref[l] = ev_passed[l] && !receive;
      fold = ev_passed[l] && below;
      if (zoomed) begin
        ev_bin_eff[l] = fold ? '0 : BIN_W'(ev_tbin[l][TBIN_W-1-:COARSE_W]) + BIN_W'(1);
      end else begin
        ev_bin_eff[l] = fold ? fold_bin : word.bin;
      end
    end
  end

  // point flags
  pt_flags_t flags_r;
  pt_flags_t flags_nxt;
  pt_flags_t event_flags;
  pt_flags_t close_flags;

  always_comb begin
    event_flags = '0;
    event_flags.event_err = |(ev_tdc_err | ev_chan_err);
    event_flags.tag_err = |ev_tag_err;
    close_flags = flags_r;
    close_flags.marker_err = flags_r.marker_err || mrk_err;
    if (s1_close_r || s1_mrk_kind_r == MRK_SYNC) begin
      flags_nxt = event_flags;
    end else begin
      flags_nxt = flags_r | event_flags;
      flags_nxt.marker_err = flags_r.marker_err || mrk_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
    end else begin
      flags_r <= flags_nxt;
    end
  end

  // counters and monitor outputs
  cnt_inc_t cnt_r;
  logic block_run_r;
  logic [EV_LANES-1:0] acc_valid_r;
  logic [EV_LANES-1:0][CH_W-1:0] acc_chan_r;
  logic [EV_LANES-1:0] ref_valid_r;
  logic [EV_LANES-1:0] ref_chan_r;
  logic [EV_LANES-1:0][TS_W-1:0] ref_ts_r;
  logic shot_close_r;
  logic [CTX_W-1:0] shot_ctx_r;
  logic [CTX_W-1:0] close_ctx_r;
  logic point_close_r;
  pt_flags_t close_flags_r;
  logic close_short_r;
  logic [SHOTS_W-1:0] close_fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
      acc_valid_r <= '0;
      ref_valid_r <= '0;
      shot_close_r <= 1'b0;
      point_close_r <= 1'b0;
    end else begin
      cnt_r.accepted <= count_of(ev_acc);
      cnt_r.tag_err <= count_of(ev_tag_err);
      cnt_r.chan_err <= count_of(ev_chan_err);
      cnt_r.tdc_err <= count_of(ev_tdc_err);
      cnt_r.gated <= count_of(ev_gated);
      cnt_r.disarmed <= count_of(ev_disarmed);
      cnt_r.marker_err <= mrk_err;
      cnt_r.marker_disarmed <= s1_mrk_kind_r == MRK_DISARMED || s1_mrk_kind_r == MRK_SYNC;
      cnt_r.overrun <= 1'b0;
      cnt_r.zoom_guard <= count_of(ev_guard);
      cnt_r.zoom_out <= count_of(ev_out);
      // the rate monitor takes guard and out events of zoom points too
      acc_valid_r <= ev_passed;
      ref_valid_r <= ev_ref;
      shot_close_r <= s1_mrk_kind_r == MRK_SHOT;
      point_close_r <= s1_close_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_ctx_r <= '0;
      close_ctx_r <= '0;
      close_flags_r <= '0;
      close_short_r <= 1'b0;
      close_fine_r <= '0;
    end else begin
      // the closing shot's context in a close cycle, else the context of the events shown
      shot_ctx_r <= s1_mrk_kind_r == MRK_SHOT ? s1_mrk_ctx_r : s1_ev_ctx_r;
      close_ctx_r <= s1_mrk_ctx_r;
      close_flags_r <= close_flags;
      close_short_r <= s1_close_short_r;
      close_fine_r <= s1_close_fine_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < EV_LANES; l++) begin
      acc_chan_r[l] <= ev_chan[l];
      ref_chan_r[l] <= ev_chan[l][0];
      ref_ts_r[l]   <= {ev_bin[l], ev_res[l]};
    end
  end

  always_comb begin
    o_cnt = cnt_r;
    o_cnt.overrun = block_run_r;
  end

  assign o_acc_valid = acc_valid_r;
  assign o_acc_chan = acc_chan_r;
  assign o_ref_evt_valid = ref_valid_r;
  assign o_ref_evt_chan = ref_chan_r;
  assign o_ref_evt_ts = ref_ts_r;
  assign o_shot_close = shot_close_r;
  assign o_shot_ctx = shot_ctx_r;
  assign o_point_close = point_close_r;
  assign o_close_ctx = close_ctx_r;
  assign o_close_flags = close_flags_r;
  assign o_close_short = close_short_r;
  assign o_close_n_fine = close_fine_r;

  // stage 2: page lookup of fine events
  logic [EV_LANES-1:0] s2_acc_r;
  logic [EV_LANES-1:0] s2_map_r;
  logic [EV_LANES-1:0] s2_run_fold_r;
  logic [EV_LANES-1:0][PAGES-1:0] s2_mask_r;
  logic [EV_LANES-1:0][TBIN_W-1:0] s2_tbin_r;
  logic [EV_LANES-1:0][CH_W-1:0] s2_chan_r;
  logic [EV_LANES-1:0][BANK_W-1:0] s2_bank_r;
  logic [EV_LANES-1:0][SLOT_W-1:0] s2_slot_r;
  logic [EV_LANES-1:0][BIN_W-1:0] s2_bin_r;
  logic [EV_LANES-1:0][RES_W-1:0] s2_res_r;
  logic s2_buf_r;
  logic s2_fence_r;
  logic s2_coarse_r;
  logic s2_fence_buf_r;
  logic [BANKS-1:0][COUNT_W-1:0] s2_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_acc_r <= '0;
      s2_map_r <= '0;
      s2_run_fold_r <= '0;
      s2_fence_r <= 1'b0;
      s2_coarse_r <= 1'b0;
      s2_count_r <= '0;
    end else begin
      s2_acc_r <= ev_acc;
      s2_map_r <= ev_map;
      s2_run_fold_r <= ev_run_fold;
      s2_fence_r <= s1_close_r || s1_coarse_r;
      s2_coarse_r <= s1_coarse_r;
      s2_count_r <= s1_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_mask_r <= s1_mask_r;
    s2_tbin_r <= ev_tbin;
    s2_chan_r <= ev_chan;
    s2_bank_r <= ev_bank;
    s2_slot_r <= ev_slot;
    s2_bin_r <= ev_bin_eff;
    s2_res_r <= ev_res;
    s2_buf_r <= s1_ev_buf_r;
    s2_fence_buf_r <= s1_fence_buf_r;
  end

  // segment of a fine event, from the selected pages below its page or below its run
  logic [EV_LANES-1:0][PAGE_W:0] lookup_segment;
  logic [EV_LANES-1:0][BIN_W-1:0] lookup_bin;
  logic [EV_LANES-1:0][EV_LANES-1:0] ev_same;

  always_comb begin
    for (int l = 0; l < EV_LANES; l++) begin
      logic [PAGE_W-1:0] page;
      logic [ PAGES-1:0] below;
      logic [ PAGES-1:0] run;
      logic [ PAGES-1:0] counted;
      page  = s2_tbin_r[l][TBIN_W-1-:PAGE_W];
      below = pages_below(page);
      // run[j] is set when pages j to p - 1 are all selected
      for (int j = PAGES - 1; j >= 0; j--) begin
        run[j] = s2_mask_r[l][j] || !below[j];
        if (j < PAGES - 1) begin
          run[j] = run[j] && run[j+1];
        end
      end
      counted = s2_mask_r[l] & below;
      if (s2_run_fold_r[l] && s2_mask_r[l][page]) begin
        counted = counted & ~run;
      end
      lookup_segment[l] = '0;
      for (int j = 0; j < PAGES; j++) begin
        lookup_segment[l] = lookup_segment[l] + (PAGE_W + 1)'(counted[j]);
      end
      if (s2_map_r[l]) begin
        lookup_bin[l] = {lookup_segment[l][SEG_W-1:0], s2_tbin_r[l][PAGE_OFFS_W-1:0]};
      end else if (s2_run_fold_r[l]) begin
        lookup_bin[l] = {lookup_segment[l][SEG_W-1:0], PAGE_OFFS_W'(0)};
      end else begin
        lookup_bin[l] = s2_bin_r[l];
      end
    end
  end

  // same channel and buffer bin among accumulated events
  always_comb begin
    ev_same = '0;
    for (int i = 0; i < EV_LANES; i++) begin
      for (int j = i + 1; j < EV_LANES; j++) begin
        ev_same[i][j] = s2_acc_r[i] && s2_acc_r[j] && s2_chan_r[i] == s2_chan_r[j]
            && lookup_bin[i] == lookup_bin[j];
      end
    end
  end

  // stage 3: one fence cycle is inserted in front of the events of a fencing marker's cycle
  logic [EV_LANES-1:0] s3_acc_r;
  logic [EV_LANES-1:0][EV_LANES-1:0] s3_same_r;
  logic [EV_LANES-1:0][BANK_W-1:0] s3_bank_r;
  logic [EV_LANES-1:0][SLOT_W-1:0] s3_slot_r;
  logic [EV_LANES-1:0][BIN_W-1:0] s3_bin_r;
  logic [EV_LANES-1:0][RES_W-1:0] s3_res_r;
  logic s3_buf_r;
  logic s3_fence_r;
  logic s3_coarse_r;
  logic s3_fence_buf_r;
  logic [BANKS-1:0][COUNT_W-1:0] s3_count_r;
  logic s3_hold;

  assign s3_hold = s3_fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_acc_r <= '0;
      s3_fence_r <= 1'b0;
      s3_coarse_r <= 1'b0;
      s3_count_r <= '0;
    end else if (s3_hold) begin
      s3_fence_r <= 1'b0;
    end else begin
      s3_acc_r <= s2_acc_r;
      s3_fence_r <= s2_fence_r;
      s3_coarse_r <= s2_coarse_r;
      s3_count_r <= s2_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!s3_hold) begin
      s3_same_r <= ev_same;
      s3_bank_r <= s2_bank_r;
      s3_slot_r <= s2_slot_r;
      s3_bin_r <= lookup_bin;
      s3_res_r <= s2_res_r;
      s3_buf_r <= s2_buf_r;
      s3_fence_buf_r <= s2_fence_buf_r;
    end
  end

  logic [BANKS-1:0][EV_LANES-1:0] merge_valid;
  upd_t [BANKS-1:0][EV_LANES-1:0] merge_upd;

  lrp_ingress_merge u_merge (
      .i_acc      (s3_acc_r),
      .i_same     (s3_same_r),
      .i_bank     (s3_bank_r),
      .i_slot     (s3_slot_r),
      .i_bin      (s3_bin_r),
      .i_res      (s3_res_r),
      .i_buf      (s3_buf_r),
      .o_upd_valid(merge_valid),
      .o_upd      (merge_upd)
  );

  // push registers, a coarse fence into the receive banks only
  logic [BANKS-1:0][EV_LANES-1:0] upd_valid_r;
  upd_t [BANKS-1:0][EV_LANES-1:0] upd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= '0;
      upd_r <= '0;
    end else if (s3_fence_r) begin
      upd_valid_r <= '0;
      upd_r <= '0;
      for (int b = 0; b < BANKS; b++) begin
        if (b < RX_BANKS || !s3_coarse_r) begin
          upd_valid_r[b][0]   <= 1'b1;
          upd_r[b][0].fence   <= 1'b1;
          upd_r[b][0].coarse  <= s3_coarse_r;
          upd_r[b][0].buf_sel <= s3_fence_buf_r;
        end
      end
    end else begin
      upd_valid_r <= merge_valid;
      upd_r <= merge_upd;
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd = upd_r;

  // ready
  logic [BANKS-1:0] bank_room;
  logic last_after;
  logic block_run;
  logic block_sync;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BUDGET_W-1:0] used;
      logic [BUDGET_W-1:0] fences;
      if (b < RX_BANKS) begin
        fences = BUDGET_W'(s1_close_r || s1_coarse_r) + BUDGET_W'(s2_fence_r) + BUDGET_W'(s3_fence_r);
      end else begin
        fences = BUDGET_W'(s1_close_r) + BUDGET_W'(s2_fence_r && !s2_coarse_r)
            + BUDGET_W'(s3_fence_r && !s3_coarse_r);
      end
      used = BUDGET_W'(i_fifo_level[b]) + BUDGET_W'(take_count[b]) + BUDGET_W'(s1_count_r[b])
          + BUDGET_W'(s2_count_r[b]) + BUDGET_W'(s3_count_r[b]) + fences
          + BUDGET_W'(count_of(upd_valid_r[b]));
      bank_room[b] = used <= BUDGET_LIMIT;
    end
  end

  assign last_after = state_nxt == FRAME_RUN && !start_now
      && shot_count_nxt == shots_now - SHOTS_W'(1);
  assign block_run = i_arm && !start_ok && last_after;
  assign block_sync = i_arm && !start_ok && state_nxt == FRAME_SYNC;
  assign ready_nxt = i_init_done && (&bank_room) && !close_now && !coarse_mrk && !block_run
      && !block_sync;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      block_run_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
      block_run_r <= block_run;
    end
  end

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !ready_r);

  a_ready_needs_init :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ready_r |-> $past(i_init_done));

  a_fence_cycle_empty :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s3_hold |-> (s2_count_r == '0 && !s2_fence_r));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_push_fits :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) BUDGET_W'(count_of(
        o_upd_valid[b]
    )) + BUDGET_W'(i_fifo_level[b]) <= BUDGET_W'(BANK_FIFO_DEPTH));

    for (genvar s = 0; s < EV_LANES; s++) begin : g_slot_checks
      a_hits_range :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
          o_upd_valid[b][s] && !o_upd[b][s].fence
          |-> o_upd[b][s].hits >= HITS_W'(1) && o_upd[b][s].hits <= HITS_W'(EV_LANES));

      if (s > 0) begin : g_packed
        a_slots_packed :
        assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
            o_upd_valid[b][s] |-> o_upd_valid[b][s-1]);
      end
    end
  end

  a_start_has_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) start_now |-> i_ctx_free);

  a_fence_one_cycle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) s3_fence_r |=> !s3_fence_r);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r inside {FRAME_IDLE, FRAME_SYNC, FRAME_RUN});

  // zoom points
  a_phase_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      phase_r inside {PHASE_COARSE, PHASE_PICK, PHASE_FINE});

  a_zoom_cfg_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      start_pending_r && i_cfg.zoom |-> i_cfg.coarse_shots >= COARSE_SHOTS_W'(ZOOM_MIN_COARSE)
      && SHOTS_W'(i_cfg.coarse_shots) <= i_cfg.shots >> 1);

  a_coarse_never_closes :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) coarse_due_r |-> !last_shot);

  a_coarse_due :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      coarse_due_r == (state_r == FRAME_RUN && zoom && phase_r == PHASE_COARSE
      && shot_count_r == SHOTS_W'(coarse_shots_now) - SHOTS_W'(1)));

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) coarse_mrk |-> !pick_run_r);

  a_pick_done_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pick_done |-> pick_run_r);

  a_pick_in_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick_run_r |-> pick_timer_r != '0);

  a_guard_after_pick :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) guard_mrk |-> !pick_run_r);

  for (genvar l = 0; l < EV_LANES; l++) begin : g_lane_checks
    a_masks_after_pick :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ev_fine[l] |-> !pick_run_r);

    a_mask_pages :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ev_fine[l] |-> $countones(
        s1_mask_r[l]
    ) <= SEGMENTS);

    a_segment_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        s2_map_r[l] || s2_run_fold_r[l] |-> lookup_segment[l] < (PAGE_W + 1)'(SEGMENTS));
  end
`endif

endmodule
