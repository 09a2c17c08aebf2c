module lrp_ingress_check
  import lrp_pkg::*;
#(
    parameter int unsigned COUNT_W = 3
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic      [EV_LANES-1:0]              i_take,
    input  logic      [EV_LANES-1:0][       31:0] i_data,
    input  logic      [EV_LANES-1:0][  PAGES-1:0] i_mask,
    input  logic      [   TAG_W-1:0]              i_mrk_tag,
    input  logic      [  TBIN_W-1:0]              i_cfg_gate_lo,
    input  logic      [  TBIN_W-1:0]              i_cfg_gate_hi,
    input  acq_mode_e                             i_cfg_mode,
    input  logic                                  i_cfg_zoom,
    input  logic                                  i_start_now,
    input  logic                                  i_point_start,
    input  logic                                  i_zoom,
    input  logic                                  i_s1_close,
    input  logic                                  i_s1_in_point,
    input  logic                                  i_s1_mrk_disarmed,
    input  logic                                  i_s1_mrk_sync,
    input  logic                                  i_s1_mrk_shot,
    input  logic                                  i_s1_pick_phase,
    input  logic                                  i_s1_fine_phase,
    input  logic      [   CTX_W-1:0]              i_s1_mrk_ctx,
    input  logic      [   CTX_W-1:0]              i_s1_ev_ctx,
    input  logic                                  i_s1_close_short,
    input  logic      [ SHOTS_W-1:0]              i_s1_close_fine,
    // read by the assertions only
    input  logic                                  i_pick_run,
    output logic      [   BANKS-1:0][COUNT_W-1:0] o_take_count,
    output logic      [   BANKS-1:0][COUNT_W-1:0] o_s1_count,
    output logic      [EV_LANES-1:0]              o_acc,
    output logic      [EV_LANES-1:0]              o_map,
    output logic      [EV_LANES-1:0]              o_run_fold,
    output logic      [EV_LANES-1:0][  PAGES-1:0] o_mask,
    output logic      [EV_LANES-1:0][ TBIN_W-1:0] o_tbin,
    output logic      [EV_LANES-1:0][   CH_W-1:0] o_chan,
    output logic      [EV_LANES-1:0][ BANK_W-1:0] o_bank,
    output logic      [EV_LANES-1:0][ SLOT_W-1:0] o_slot,
    output logic      [EV_LANES-1:0][  BIN_W-1:0] o_bin,
    output logic      [EV_LANES-1:0][  RES_W-1:0] o_res,
    output cnt_inc_t                              o_cnt,
    output logic      [EV_LANES-1:0]              o_acc_valid,
    output logic      [EV_LANES-1:0][   CH_W-1:0] o_acc_chan,
    output logic      [EV_LANES-1:0]              o_ref_evt_valid,
    output logic      [EV_LANES-1:0]              o_ref_evt_chan,
    output logic      [EV_LANES-1:0][   TS_W-1:0] o_ref_evt_ts,
    output logic                                  o_shot_close,
    output logic      [   CTX_W-1:0]              o_shot_ctx,
    output logic                                  o_point_close,
    output logic      [   CTX_W-1:0]              o_close_ctx,
    output pt_flags_t                             o_close_flags,
    output logic      [ SHOTS_W-1:0]              o_close_n_fine,
    output logic                                  o_close_short
);

  localparam int unsigned EV_CH_LSB = TS_W;
  localparam logic [CH_W-1:0] LAST_CHANNEL = CH_W'(CHANNELS - 1);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);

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

  // entries entering per bank this cycle
  logic [BANKS-1:0][COUNT_W-1:0] take_count;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [EV_LANES-1:0] hit;
      for (int l = 0; l < EV_LANES; l++) begin
        logic [CH_W-1:0] chan;
        chan   = i_data[l][EV_CH_LSB+:CH_W];
        hit[l] = i_take[l] && chan <= LAST_CHANNEL && bank_of(chan) == BANK_W'(b);
      end
      take_count[b] = count_of(hit);
    end
  end

  assign o_take_count = take_count;

  // stage 1 registers
  logic [EV_LANES-1:0] s1_valid_r;
  logic [EV_LANES-1:0][31:0] s1_data_r;
  logic [EV_LANES-1:0][PAGES-1:0] s1_mask_r;
  logic [TAG_W-1:0] s1_mrk_tag_r;
  logic [BANKS-1:0][COUNT_W-1:0] s1_count_r;
  logic s1_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
      s1_count_r <= '0;
      s1_start_r <= 1'b0;
    end else begin
      s1_valid_r <= i_take;
      s1_count_r <= take_count;
      s1_start_r <= i_start_now;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r <= i_data;
    s1_mask_r <= i_mask;
    s1_mrk_tag_r <= i_mrk_tag;
  end

  assign o_s1_count = s1_count_r;

  // point configuration, taken in the start cycle like the context
  logic [TBIN_W-1:0] gate_lo_r;
  logic [TBIN_W-1:0] gate_hi_r;
  acq_mode_e mode_r;
  logic [TBIN_W-1:0] gate_lo;
  logic ev_zoom;
  acq_mode_e mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_lo_r <= '0;
      gate_hi_r <= TBIN_W'(LAST_BIN);
      mode_r <= MODE_MULTI_EVENT;
    end else if (i_point_start) begin
      gate_lo_r <= i_cfg_gate_lo;
      gate_hi_r <= i_cfg_gate_hi;
      mode_r <= i_cfg_mode;
    end
  end

  // the events of a start cycle take the new configuration. s1_start_r is a copy of the point
  // start that keeps the load of the configuration registers off the event checks.
  assign gate_lo = s1_start_r ? i_cfg_gate_lo : gate_lo_r;
  assign mode = s1_start_r ? i_cfg_mode : mode_r;
  assign ev_zoom = s1_start_r ? i_cfg_zoom : i_zoom;

  logic [BIN_W-1:0] fold_bin;

  assign fold_bin = gate_lo[TBIN_W-1] ? LAST_BIN - BIN_W'(1) : gate_lo[BIN_W-1:0] - BIN_W'(1);

  // open shot tag
  logic [TAG_W-1:0] open_tag_r;
  logic [TAG_W-1:0] next_tag;
  logic [TAG_W-1:0] event_tag;
  logic mrk_tracked;
  logic mrk_err;

  assign next_tag = s1_mrk_tag_r + TAG_W'(1);
  assign mrk_tracked = i_s1_mrk_sync || i_s1_mrk_shot;
  assign event_tag = mrk_tracked ? next_tag : open_tag_r;
  assign mrk_err = i_s1_mrk_shot && s1_mrk_tag_r != open_tag_r;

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
      gates_new = gate_test(stamp, i_cfg_gate_lo, i_cfg_gate_hi, i_cfg_zoom);
      gates_open = gate_test(stamp, gate_lo_r, gate_hi_r, i_zoom);
      {below, above} = s1_start_r ? gates_new : gates_open;
      below = receive && below;
      above = (receive && above) || (!receive && ev_tbin[l][TBIN_W-1]);

      ev_disarmed[l] = s1_valid_r[l] && !i_s1_in_point;
      checked = s1_valid_r[l] && i_s1_in_point;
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
      ev_guard[l] = zoomed && i_s1_pick_phase;
      ev_fine[l] = zoomed && i_s1_fine_phase;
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

  assign o_acc = ev_acc;
  assign o_map = ev_map;
  assign o_run_fold = ev_run_fold;
  assign o_mask = s1_mask_r;
  assign o_tbin = ev_tbin;
  assign o_chan = ev_chan;
  assign o_bank = ev_bank;
  assign o_slot = ev_slot;
  assign o_bin = ev_bin_eff;
  assign o_res = ev_res;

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
    if (i_s1_close || i_s1_mrk_sync) begin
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
      cnt_r.marker_disarmed <= i_s1_mrk_disarmed || i_s1_mrk_sync;
      cnt_r.overrun <= 1'b0;
      cnt_r.zoom_guard <= count_of(ev_guard);
      cnt_r.zoom_out <= count_of(ev_out);
      // the rate monitor takes guard and out events of zoom points too
      acc_valid_r <= ev_passed;
      ref_valid_r <= ev_ref;
      shot_close_r <= i_s1_mrk_shot;
      point_close_r <= i_s1_close;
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
      shot_ctx_r <= i_s1_mrk_shot ? i_s1_mrk_ctx : i_s1_ev_ctx;
      close_ctx_r <= i_s1_mrk_ctx;
      close_flags_r <= close_flags;
      close_short_r <= i_s1_close_short;
      close_fine_r <= i_s1_close_fine;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < EV_LANES; l++) begin
      acc_chan_r[l] <= ev_chan[l];
      ref_chan_r[l] <= ev_chan[l][0];
      ref_ts_r[l]   <= {ev_bin[l], ev_res[l]};
    end
  end

  assign o_cnt = cnt_r;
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

`ifndef SYNTHESIS
  for (genvar l = 0; l < EV_LANES; l++) begin : g_lane_checks
    a_masks_after_pick :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ev_fine[l] |-> !i_pick_run);

    a_mask_pages :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ev_fine[l] |-> $countones(
        s1_mask_r[l]
    ) <= SEGMENTS);
  end
`endif

endmodule
