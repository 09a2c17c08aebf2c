module lrp_ref
  import lrp_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  ctx_t     [    CONTEXTS-1:0]           i_ctx,
    input  sweep_t                                i_sweep,
    input  bin_t     [REF_CHANNELS-1:0]           i_ref_data,
    input  logic     [REF_CHANNELS-1:0]           i_ref_ecc,
    input  logic     [    EV_LANES-1:0]           i_evt_valid,
    input  logic     [    EV_LANES-1:0]           i_evt_chan,
    input  logic     [    EV_LANES-1:0][TS_W-1:0] i_evt_ts,
    input  logic                                  i_shot_close,
    input  logic     [       CTX_W-1:0]           i_shot_ctx,
    output logic                                  o_ref_valid,
    output ref_res_t                              o_ref,
    output logic                                  o_ref_ecc,
    output logic                                  o_missing_inc,
    output logic                                  o_double_inc
);

  localparam int H_W = 12;
  localparam int SR_W = 17;
  localparam int X_W = 19;
  localparam int NUM_W = 23;
  localparam int DEN_W = 13;
  localparam int T_W = 23;
  localparam int PEND_W = 4;
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);

  typedef logic signed [X_W-1:0] x_t;

  // sweep input stage
  logic                    in_valid_r;
  logic [       BIN_W-1:0] in_bin_r;
  bin_t [REF_CHANNELS-1:0] in_data_r;
  logic [REF_CHANNELS-1:0] in_ecc_r;
  logic [       BIN_W-1:0] in_lo_r;
  logic [       BIN_W-1:0] in_hi_r;
  logic [       CNT_W-1:0] in_min_r;
  logic [       CTX_W-1:0] in_ctx_r;
  logic                    in_inwin;
  logic                    in_first;
  logic                    in_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_sweep.valid && i_sweep.slot == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    in_bin_r  <= i_sweep.bin;
    in_data_r <= i_ref_data;
    in_ecc_r  <= i_ref_ecc;
    in_lo_r   <= i_ctx[i_sweep.ctx].cfg.ref_lo;
    in_hi_r   <= i_ctx[i_sweep.ctx].cfg.ref_hi;
    in_min_r  <= i_ctx[i_sweep.ctx].cfg.ref_min;
    in_ctx_r  <= i_sweep.ctx;
  end

  assign in_inwin = in_bin_r >= in_lo_r && in_bin_r <= in_hi_r;
  assign in_first = in_bin_r == '0;
  assign in_last  = in_bin_r == LAST_BIN;

  // slot and bin numbers give the bounds, the sweep marks are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_marks;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_marks = i_sweep.first ^ i_sweep.last;

  // point context and minimum count, kept from bin 0
  logic [CTX_W-1:0] scan_ctx_r;
  logic [CNT_W-1:0] scan_min_r;
  logic             scan_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_done_r <= 1'b0;
    end else begin
      scan_done_r <= in_valid_r && in_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && in_first) begin
      scan_ctx_r <= in_ctx_r;
      scan_min_r <= in_min_r;
    end
  end

  // per-channel peak search and centroid
  logic [REF_CHANNELS-1:0]             res_valid;
  logic [REF_CHANNELS-1:0]             res_have;
  logic [REF_CHANNELS-1:0][TIME_W-1:0] res_time;
  logic [REF_CHANNELS-1:0]             res_ecc;

  for (genvar ch = 0; ch < REF_CHANNELS; ch++) begin : g_chan
    logic             found_r;
    logic             ecc_r;
    logic [CNT_W-1:0] best_cnt_r;
    logic [BIN_W-1:0] best_bin_r;
    bin_t             centre_r;
    bin_t             left_r;
    bin_t             right_r;
    logic             need_right_r;
    bin_t             prev_r;
    logic             prev_inwin_r;
    logic             found;
    logic             ecc;
    logic             need_right;
    logic             prev_inwin;
    logic             better;
    bin_t             data;

    assign data       = in_data_r[ch];
    assign found      = found_r && !in_first;
    assign ecc        = ecc_r && !in_first;
    assign need_right = need_right_r && !in_first;
    assign prev_inwin = prev_inwin_r && !in_first;
    assign better     = in_inwin && (!found || data.cnt > best_cnt_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        found_r      <= 1'b0;
        ecc_r        <= 1'b0;
        need_right_r <= 1'b0;
        prev_inwin_r <= 1'b0;
      end else if (in_valid_r) begin
        found_r      <= found || better;
        ecc_r        <= ecc || in_ecc_r[ch];
        need_right_r <= better && !in_last;
        prev_inwin_r <= in_inwin;
      end
    end

    // neighbours outside the window are held as empty bins
    always_ff @(posedge i_clk) begin
      if (in_valid_r) begin
        prev_r <= data;
        if (better) begin
          best_cnt_r <= data.cnt;
          best_bin_r <= in_bin_r;
          centre_r   <= data;
          left_r     <= prev_inwin ? prev_r : '0;
          right_r    <= '0;
        end else if (need_right) begin
          right_r <= in_inwin ? data : '0;
        end
      end
    end

    // a channel with a flagged bin has no time in its point
    assign res_ecc[ch] = ecc_r;

    // stage 1: sums
    logic                    sum_valid_r;
    logic        [  H_W-1:0] weight_r;
    logic signed [CNT_W+1:0] side_r;
    logic        [ SR_W-1:0] rsum_r;
    logic        [BIN_W-1:0] peak1_r;
    logic                    have1_r;
    logic        [CNT_W-1:0] min_count;

    assign min_count = scan_min_r == '0 ? CNT_W'(1) : scan_min_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sum_valid_r <= 1'b0;
      end else begin
        sum_valid_r <= scan_done_r;
      end
    end

    always_ff @(posedge i_clk) begin
      weight_r <= H_W'(left_r.cnt) + H_W'(centre_r.cnt) + H_W'(right_r.cnt);
      side_r   <= $signed({2'b00, right_r.cnt}) - $signed({2'b00, left_r.cnt});
      rsum_r   <= SR_W'(left_r.rsum) + SR_W'(centre_r.rsum) + SR_W'(right_r.rsum);
      peak1_r  <= best_bin_r;
      have1_r  <= found_r && best_cnt_r >= min_count && !ecc_r;
    end

    // stage 2: moment
    logic             mom_valid_r;
    x_t               moment_r;
    logic [  H_W-1:0] weight2_r;
    logic [BIN_W-1:0] peak2_r;
    logic             have2_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mom_valid_r <= 1'b0;
      end else begin
        mom_valid_r <= sum_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      moment_r  <= (X_W'(side_r) <<< 5) + $signed({2'b00, rsum_r});
      weight2_r <= weight_r;
      peak2_r   <= peak1_r;
      have2_r   <= have1_r;
    end

    // stage 3: divider operands
    logic             op_valid_r;
    logic [NUM_W-1:0] num_r;
    logic [DEN_W-1:0] den_r;
    logic             neg_r;
    logic [BIN_W-1:0] peak3_r;
    logic             have3_r;
    logic [  X_W-1:0] magnitude;

    assign magnitude = moment_r < 0 ? -moment_r : moment_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        op_valid_r <= 1'b0;
      end else begin
        op_valid_r <= mom_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      num_r   <= NUM_W'({magnitude, 5'b0}) + NUM_W'(weight2_r);
      den_r   <= {weight2_r, 1'b0};
      neg_r   <= moment_r < 0;
      peak3_r <= peak2_r;
      have3_r <= have2_r;
    end

    // centroid division
    logic             div_valid;
    logic [NUM_W-1:0] div_quo;
    logic [BIN_W+1:0] div_tag;

    // the remainder and zero flag are not needed, a zero weight only occurs without a time
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DEN_W-1:0] div_rem;
    logic             div_zero;
    /* verilator lint_on UNUSEDSIGNAL */

    lrp_div #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .TAG_W(BIN_W + 2)
    ) u_div (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(op_valid_r),
        .i_num  (num_r),
        .i_den  (den_r),
        .i_tag  ({have3_r, neg_r, peak3_r}),
        .o_valid(div_valid),
        .o_quo  (div_quo),
        .o_rem  (div_rem),
        .o_tag  (div_tag),
        .o_div0 (div_zero)
    );

    // time and clamp, to the range of a point without zoom in every point
    logic                     time_valid_r;
    logic signed [   T_W-1:0] time_r;
    logic                     have4_r;
    logic                     out_valid_r;
    logic        [TIME_W-1:0] out_time_r;
    logic                     out_have_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        time_valid_r <= 1'b0;
        out_valid_r  <= 1'b0;
      end else begin
        time_valid_r <= div_valid;
        out_valid_r  <= time_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (div_tag[BIN_W]) begin
        time_r <= $signed({4'b0, div_tag[BIN_W-1:0], 9'b0}) - $signed(div_quo);
      end else begin
        time_r <= $signed({4'b0, div_tag[BIN_W-1:0], 9'b0}) + $signed(div_quo);
      end
      have4_r <= div_tag[BIN_W+1];
      if (!have4_r) begin
        out_time_r <= '0;
      end else if (time_r < 0) begin
        out_time_r <= '0;
      end else if (time_r > T_W'(2 ** (TIME_W - 1) - 1)) begin
        out_time_r <= TIME_W'(2 ** (TIME_W - 1) - 1);
      end else begin
        out_time_r <= TIME_W'(time_r);
      end
      out_have_r <= have4_r;
    end

    assign res_valid[ch] = out_valid_r;
    assign res_have[ch]  = out_have_r;
    assign res_time[ch]  = out_time_r;

`ifndef SYNTHESIS
    a_weight_with_time :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) op_valid_r && have3_r |-> weight2_r != '0);

    a_quotient_small :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) div_valid && div_tag[BIN_W+1] |-> div_quo < NUM_W'(2 ** 21));
`endif
  end

  // per-context pulse counts
  logic [CONTEXTS-1:0][7:0] missing_cnt_r;
  logic [CONTEXTS-1:0][7:0] double_cnt_r;
  logic [   CTX_W-1:0]      res_ctx;

  // the sweep context holds until bin 0 of the next sweep, long after the result
  assign res_ctx = scan_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ref_valid <= 1'b0;
    end else begin
      o_ref_valid <= res_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    o_ref.ctx          <= res_ctx;
    o_ref.have         <= res_have;
    o_ref.ch_time      <= res_time;
    o_ref.missing      <= missing_cnt_r[res_ctx];
    o_ref.double_pulse <= double_cnt_r[res_ctx];
    o_ref_ecc          <= |res_ecc;
  end

  // monitor input stage, events of a close cycle are held for the next one; every event is tested against the
  // window of the context named in the cycle it is taken, so held events see the following cycle's context
  logic [EV_LANES-1:0]            ev_valid_r;
  logic [EV_LANES-1:0]            ev_inwin_r;
  logic [EV_LANES-1:0]            ev_chan_r;
  logic [EV_LANES-1:0][BIN_W-1:0] ev_bin_r;
  logic [EV_LANES-1:0]            hold_inwin_r;
  logic [EV_LANES-1:0]            hold_chan_r;
  logic [EV_LANES-1:0][BIN_W-1:0] hold_bin_r;
  logic                           close_r;
  logic                           mon_multi_r;
  logic [    PW_W-1:0]            mon_pw_r;
  logic [   CTX_W-1:0]            close_ctx_r;
  logic [   BIN_W-1:0]            win_lo;
  logic [   BIN_W-1:0]            win_hi;
  logic [EV_LANES-1:0]            new_inwin;
  logic [EV_LANES-1:0]            held_inwin;

  assign win_lo = i_ctx[i_shot_ctx].cfg.ref_lo;
  assign win_hi = i_ctx[i_shot_ctx].cfg.ref_hi;

  always_comb begin
    for (int l = 0; l < EV_LANES; l++) begin
      new_inwin[l]  = i_evt_ts[l][TS_W-1:RES_W] >= win_lo && i_evt_ts[l][TS_W-1:RES_W] <= win_hi;
      held_inwin[l] = ev_bin_r[l] >= win_lo && ev_bin_r[l] <= win_hi;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r   <= '0;
      ev_inwin_r   <= '0;
      hold_inwin_r <= '0;
      close_r      <= 1'b0;
    end else begin
      ev_valid_r   <= i_evt_valid;
      ev_inwin_r   <= i_evt_valid & new_inwin;
      hold_inwin_r <= close_r ? ev_valid_r & held_inwin : '0;
      close_r      <= i_shot_close;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_chan_r   <= i_evt_chan;
    hold_chan_r <= ev_chan_r;
    hold_bin_r  <= ev_bin_r;
    close_ctx_r <= i_shot_ctx;
    mon_multi_r <= i_ctx[i_shot_ctx].cfg.mode == MODE_MULTI_EVENT;
    mon_pw_r    <= i_ctx[i_shot_ctx].cfg.pulse_width;
    for (int l = 0; l < EV_LANES; l++) begin
      ev_bin_r[l] <= i_evt_ts[l][TS_W-1:RES_W];
    end
  end

  // per-cycle summary per channel
  localparam int CANDS = 2 * EV_LANES;

  // candidates outside the window carry neutral bounds, so the reduction needs no valid bits
  logic [REF_CHANNELS-1:0]                       cyc_seen;
  logic [REF_CHANNELS-1:0][BIN_W-1:0]            cyc_min;
  logic [REF_CHANNELS-1:0][BIN_W-1:0]            cyc_max;
  logic [REF_CHANNELS-1:0][CANDS-1:0]            cand_hit;
  logic [REF_CHANNELS-1:0][CANDS-1:0][BIN_W-1:0] cand_lo;
  logic [REF_CHANNELS-1:0][CANDS-1:0][BIN_W-1:0] cand_hi;

  always_comb begin
    for (int ch = 0; ch < REF_CHANNELS; ch++) begin
      for (int l = 0; l < EV_LANES; l++) begin
        cand_hit[ch][l] = hold_inwin_r[l] && int'(hold_chan_r[l]) == ch;
        cand_hit[ch][EV_LANES+l] = !close_r && ev_inwin_r[l] && int'(ev_chan_r[l]) == ch;
        cand_lo[ch][l] = cand_hit[ch][l] ? hold_bin_r[l] : '1;
        cand_hi[ch][l] = cand_hit[ch][l] ? hold_bin_r[l] : '0;
        cand_lo[ch][EV_LANES+l] = cand_hit[ch][EV_LANES+l] ? ev_bin_r[l] : '1;
        cand_hi[ch][EV_LANES+l] = cand_hit[ch][EV_LANES+l] ? ev_bin_r[l] : '0;
      end
    end
  end

  // first level of the reduction, registered with the shot controls
  logic             tree_close_r;
  logic [CTX_W-1:0] tree_ctx_r;
  logic             tree_multi_r;
  logic [ PW_W-1:0] tree_pw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_close_r <= 1'b0;
    end else begin
      tree_close_r <= close_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tree_ctx_r   <= close_ctx_r;
    tree_multi_r <= mon_multi_r;
    tree_pw_r    <= mon_pw_r;
  end

  // balanced minimum and maximum over the eight candidates
  for (genvar ch = 0; ch < REF_CHANNELS; ch++) begin : g_reduce
    logic [CANDS/2-1:0][BIN_W-1:0] lo1_r;
    logic [CANDS/2-1:0][BIN_W-1:0] hi1_r;
    logic                          seen1_r;
    logic [CANDS/4-1:0][BIN_W-1:0] lo2;
    logic [CANDS/4-1:0][BIN_W-1:0] hi2;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seen1_r <= 1'b0;
      end else begin
        seen1_r <= |cand_hit[ch];
      end
    end

    for (genvar i = 0; i < CANDS / 2; i++) begin : g_level1
      always_ff @(posedge i_clk) begin
        lo1_r[i] <= cand_lo[ch][2*i] < cand_lo[ch][2*i+1] ? cand_lo[ch][2*i] : cand_lo[ch][2*i+1];
        hi1_r[i] <= cand_hi[ch][2*i] > cand_hi[ch][2*i+1] ? cand_hi[ch][2*i] : cand_hi[ch][2*i+1];
      end
    end

    for (genvar i = 0; i < CANDS / 4; i++) begin : g_level2
      assign lo2[i] = lo1_r[2*i] < lo1_r[2*i+1] ? lo1_r[2*i] : lo1_r[2*i+1];
      assign hi2[i] = hi1_r[2*i] > hi1_r[2*i+1] ? hi1_r[2*i] : hi1_r[2*i+1];
    end

    assign cyc_min[ch]  = lo2[0] < lo2[1] ? lo2[0] : lo2[1];
    assign cyc_max[ch]  = hi2[0] > hi2[1] ? hi2[0] : hi2[1];
    assign cyc_seen[ch] = seen1_r;
  end

  // summary stage
  logic                               sum_close_r;
  logic [       CTX_W-1:0]            sum_ctx_r;
  logic                               sum_multi_r;
  logic [        PW_W-1:0]            sum_pw_r;
  logic [REF_CHANNELS-1:0]            sum_seen_r;
  logic [REF_CHANNELS-1:0][BIN_W-1:0] sum_min_r;
  logic [REF_CHANNELS-1:0][BIN_W-1:0] sum_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_close_r <= 1'b0;
      sum_seen_r  <= '0;
    end else begin
      sum_close_r <= tree_close_r;
      sum_seen_r  <= cyc_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_ctx_r   <= tree_ctx_r;
    sum_multi_r <= tree_multi_r;
    sum_pw_r    <= tree_pw_r;
    sum_min_r   <= cyc_min;
    sum_max_r   <= cyc_max;
  end

  // open shot per channel
  logic [REF_CHANNELS-1:0]            shot_seen_r;
  logic [REF_CHANNELS-1:0][BIN_W-1:0] shot_min_r;
  logic [REF_CHANNELS-1:0][BIN_W-1:0] shot_max_r;
  logic [REF_CHANNELS-1:0]            all_seen;
  logic [REF_CHANNELS-1:0][BIN_W-1:0] all_min;
  logic [REF_CHANNELS-1:0][BIN_W-1:0] all_max;
  logic [REF_CHANNELS-1:0]            missing_case;
  logic [REF_CHANNELS-1:0]            double_case;
  logic [REF_CHANNELS-1:0]            spread_shot;
  logic [REF_CHANNELS-1:0]            spread_sum;
  logic [REF_CHANNELS-1:0][      1:0] spread_cross;

  always_comb begin
    for (int ch = 0; ch < REF_CHANNELS; ch++) begin
      all_seen[ch] = shot_seen_r[ch] || sum_seen_r[ch];
      all_min[ch]  = !shot_seen_r[ch] ? sum_min_r[ch] :
          !sum_seen_r[ch] || shot_min_r[ch] < sum_min_r[ch] ? shot_min_r[ch] : sum_min_r[ch];
      all_max[ch]  = !shot_seen_r[ch] ? sum_max_r[ch] :
          !sum_seen_r[ch] || shot_max_r[ch] > sum_max_r[ch] ? shot_max_r[ch] : sum_max_r[ch];
      missing_case[ch] = sum_close_r && !all_seen[ch];
      double_case[ch]  = sum_close_r && sum_multi_r && (
          (shot_seen_r[ch] && spread_shot[ch]) ||
          (sum_seen_r[ch] && spread_sum[ch]) ||
          (shot_seen_r[ch] && sum_seen_r[ch] && (spread_cross[ch][0] || spread_cross[ch][1])));
    end
  end

  // the spread of the merged bounds exceeds the pulse width iff one pair of bounds does,
  // so the four pairs are tested side by side instead of after the merge
  always_comb begin
    for (int ch = 0; ch < REF_CHANNELS; ch++) begin
      spread_shot[ch] = wider(shot_max_r[ch], shot_min_r[ch], sum_pw_r);
      spread_sum[ch] = wider(sum_max_r[ch], sum_min_r[ch], sum_pw_r);
      spread_cross[ch][0] = wider(shot_max_r[ch], sum_min_r[ch], sum_pw_r);
      spread_cross[ch][1] = wider(sum_max_r[ch], shot_min_r[ch], sum_pw_r);
    end
  end

  function automatic logic wider(logic [BIN_W-1:0] high, logic [BIN_W-1:0] low,
                                 logic [PW_W-1:0] width);
    logic signed [BIN_W+1:0] spread;
    spread = $signed((BIN_W + 2)'(high)) - $signed((BIN_W + 2)'(low));
    return spread > $signed((BIN_W + 2)'(width));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_seen_r <= '0;
    end else begin
      shot_seen_r <= sum_close_r ? '0 : all_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    shot_min_r <= all_min;
    shot_max_r <= all_max;
  end

  // per-point counts, cleared when the point's result is sent
  logic [1:0] missing_add;
  logic [1:0] double_add;

  assign missing_add = 2'(missing_case[0]) + 2'(missing_case[1]);
  assign double_add  = 2'(double_case[0]) + 2'(double_case[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missing_cnt_r <= '0;
      double_cnt_r  <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (res_valid[0] && int'(res_ctx) == c) begin
          missing_cnt_r[c] <= '0;
          double_cnt_r[c]  <= '0;
        end else if (sum_close_r && int'(sum_ctx_r) == c) begin
          missing_cnt_r[c] <= sat_add(missing_cnt_r[c], missing_add);
          double_cnt_r[c]  <= sat_add(double_cnt_r[c], double_add);
        end
      end
    end
  end

  function automatic logic [7:0] sat_add(logic [7:0] count, logic [1:0] add);
    logic [8:0] sum;
    sum = {1'b0, count} + 9'(add);
    return sum[8] ? 8'hff : sum[7:0];
  endfunction

  // one pulse per counted case
  logic [PEND_W-1:0] missing_pend_r;
  logic [PEND_W-1:0] double_pend_r;

  function automatic logic [PEND_W-1:0] pend_next(logic [PEND_W-1:0] pend, logic [1:0] add);
    logic [PEND_W:0] sum;
    sum = {1'b0, pend} + (PEND_W + 1)'(add) - (PEND_W + 1)'(pend != '0);
    return sum[PEND_W] ? '1 : sum[PEND_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missing_pend_r <= '0;
      double_pend_r  <= '0;
    end else begin
      missing_pend_r <= pend_next(missing_pend_r, missing_add);
      double_pend_r  <= pend_next(double_pend_r, double_add);
    end
  end

  assign o_missing_inc = missing_pend_r != '0;
  assign o_double_inc  = double_pend_r != '0;

`ifndef SYNTHESIS
  a_sweep_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_sweep.valid));

  a_events_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_evt_valid, i_shot_close}
  ));

  a_ecc_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) in_valid_r |-> !$isunknown(in_ecc_r));

  // a marked channel gives no time
  a_marked_without_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_ref_valid |-> (o_ref.have & res_ecc) == '0);

  a_channels_together :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) res_valid[0] == res_valid[1]);

  logic [BIN_W-1:0] expect_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_bin_r <= '0;
    end else if (in_valid_r) begin
      expect_bin_r <= in_bin_r + 1'b1;
    end
  end

  a_bins_in_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) in_valid_r |-> in_bin_r == expect_bin_r);

  a_pending_not_full :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) missing_pend_r != '1 && double_pend_r != '1);
`endif

endmodule
