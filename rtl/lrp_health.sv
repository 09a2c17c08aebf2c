module lrp_health
  import lrp_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic   [            15:0]             i_rate_hi,
    input  logic   [            15:0]             i_rate_lo,
    input  logic   [            15:0]             i_sat_thr,
    input  logic   [    EV_LANES-1:0]             i_acc_valid,
    input  logic   [    EV_LANES-1:0][  CH_W-1:0] i_acc_chan,
    input  logic   [       BANKS-1:0][HITS_W-1:0] i_sat_events,
    input  logic                                  i_point_close,
    input  logic                                  i_fence_done,
    input  logic                                  i_ref_valid,
    input  logic   [REF_CHANNELS-1:0]             i_ref_have,
    input  logic                                  i_overrun,
    input  ctx_t   [    CONTEXTS-1:0]             i_ctx,
    input  sweep_t                                i_sweep,
    // the residual sums, page masks and coarse saturation are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  bin_t   [    RX_BANKS-1:0]             i_sweep_data,
    input  zinfo_t [  PROC_LANES-1:0]             i_sweep_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [     STUCK_W-1:0]             i_stuck_thr,
    input  logic   [       CNT_W-1:0]             i_stuck_min,
    input  logic   [    HEALTH_W-1:0]             i_clear,
    output logic   [    HEALTH_W-1:0]             o_status,
    output logic   [        CH_W-1:0]             o_chan,
    output logic   [        CH_W-1:0]             o_stuck_chan,
    output logic   [ RX_CHANNELS-1:0]             o_stuck_map,
    output logic                                  o_evt
);

  localparam int unsigned RATE_W = 16;
  localparam int unsigned INC_W = 3;
  localparam int unsigned SAT_SUM_W = 6;
  localparam logic [RATE_W-1:0] RATE_MAX = '1;

  localparam int unsigned ST_RATE_HIGH = 0;
  localparam int unsigned ST_RATE_LOW = 1;
  localparam int unsigned ST_SATURATION = 2;
  localparam int unsigned ST_REF_LOSS = 3;
  localparam int unsigned ST_OVERRUN = 4;
  localparam int unsigned ST_STUCK = 5;

  // per-channel increments and thresholds of this cycle
  logic [RX_CHANNELS-1:0][INC_W-1:0] inc_nxt;
  logic [RX_CHANNELS-1:0][INC_W-1:0] inc_r;
  logic [SAT_SUM_W-1:0] sat_sum_nxt;
  logic [SAT_SUM_W-1:0] sat_sum_r;
  logic close_r;
  logic fence_r;
  logic [RATE_W-1:0] rate_hi_r;
  logic [RATE_W-1:0] rate_lo_r;
  logic [RATE_W-1:0] sat_thr_r;
  logic ref_loss_r;
  logic overrun_r;

  always_comb begin
    for (int chan = 0; chan < RX_CHANNELS; chan++) begin
      inc_nxt[chan] = '0;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (i_acc_valid[lane] && i_acc_chan[lane] == CH_W'(chan)) begin
          inc_nxt[chan] = inc_nxt[chan] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    sat_sum_nxt = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      sat_sum_nxt = sat_sum_nxt + SAT_SUM_W'(i_sat_events[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r      <= '0;
      sat_sum_r  <= '0;
      close_r    <= 1'b0;
      fence_r    <= 1'b0;
      rate_hi_r  <= '1;
      rate_lo_r  <= '0;
      sat_thr_r  <= '1;
      ref_loss_r <= 1'b0;
      overrun_r  <= 1'b0;
    end else begin
      inc_r      <= inc_nxt;
      sat_sum_r  <= sat_sum_nxt;
      close_r    <= i_point_close;
      fence_r    <= i_fence_done;
      rate_hi_r  <= i_rate_hi;
      rate_lo_r  <= i_rate_lo;
      sat_thr_r  <= i_sat_thr;
      ref_loss_r <= i_ref_valid && i_ref_have == '0;
      overrun_r  <= i_overrun;
    end
  end

  // per-point counts, restarted at the close (rates) or at the fence (saturation)
  logic [RX_CHANNELS-1:0][RATE_W-1:0] count_r;
  logic [RX_CHANNELS-1:0][RATE_W-1:0] count_nxt;
  logic [RATE_W-1:0] sat_count_r;
  logic [RATE_W-1:0] sat_count_nxt;

  // a close restarts from zero through the adder, which keeps the adder apart from the checks
  always_comb begin
    logic [RATE_W-1:0] base;
    logic [  RATE_W:0] sum;
    for (int chan = 0; chan < RX_CHANNELS; chan++) begin
      base = close_r ? '0 : count_r[chan];
      sum = {1'b0, base} + (RATE_W + 1)'(inc_r[chan]);
      count_nxt[chan] = sum[RATE_W] ? RATE_MAX : sum[RATE_W-1:0];
    end
    base = fence_r ? '0 : sat_count_r;
    sum = {1'b0, base} + (RATE_W + 1)'(sat_sum_r);
    sat_count_nxt = sum[RATE_W] ? RATE_MAX : sum[RATE_W-1:0];
  end

  // checks at the close, all channels side by side, and at the fence
  logic [RX_CHANNELS-1:0] high_r;
  logic [RX_CHANNELS-1:0] low_r;
  logic sat_high_r;
  logic eval_r;
  logic sat_eval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      sat_count_r <= '0;
      high_r      <= '0;
      low_r       <= '0;
      sat_high_r  <= 1'b0;
      eval_r      <= 1'b0;
      sat_eval_r  <= 1'b0;
    end else begin
      count_r     <= count_nxt;
      sat_count_r <= sat_count_nxt;
      eval_r      <= close_r;
      sat_eval_r  <= fence_r;
      if (close_r) begin
        for (int chan = 0; chan < RX_CHANNELS; chan++) begin
          high_r[chan] <= count_r[chan] > rate_hi_r;
          low_r[chan]  <= count_r[chan] < rate_lo_r;
        end
      end
      if (fence_r) begin
        sat_high_r <= sat_count_r > sat_thr_r;
      end
    end
  end

  // Highest set bit of eight (bit 0 gives index 0 like no bit at all), built as a tree because a
  // chain over 64 channels misses the clock.
  function automatic logic [2:0] top_of_eight(input logic [7:1] bits);
    logic [3:1] half;
    top_of_eight[2] = bits[7:4] != '0;
    half = top_of_eight[2] ? bits[7:5] : bits[3:1];
    top_of_eight[1] = half[3:2] != '0;
    top_of_eight[0] = top_of_eight[1] ? half[3] : half[1];
  endfunction

  // highest channel that tripped, by slot and then lane
  logic [RX_CHANNELS-1:0] trip;
  logic trip_any;
  logic [CH_W-1:0] trip_chan;
  logic [SLOTS-1:0] trip_slot;
  logic [SLOTS-1:0][2:0] trip_lane;
  logic [2:0] trip_top;

  assign trip = high_r | low_r;
  assign trip_any = trip_slot != '0;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      trip_slot[slot] = trip[slot*RX_BANKS+:RX_BANKS] != '0;
      trip_lane[slot] = top_of_eight(trip[slot*RX_BANKS+1+:RX_BANKS-1]);
    end
    trip_top  = top_of_eight(trip_slot[SLOTS-1:1]);
    trip_chan = CH_W'({trip_top, trip_lane[trip_top]});
  end

  // stuck channels: sum and largest count of every swept channel, all lanes in lockstep
  localparam int unsigned SUM_W = CNT_W + 1;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;
  localparam logic [STUCK_W-1:0] STUCK_MAX = '1;
  localparam int unsigned LANE_BITS = $clog2(RX_BANKS);

  logic in_valid_r;
  logic in_first_r;
  logic in_last_r;
  logic in_fold_r;
  logic in_zoom_r;
  logic [SLOT_W-1:0] in_slot_r;
  logic [RX_BANKS-1:0][CNT_W-1:0] in_cnt_r;
  logic [RX_BANKS-1:0] in_coarse_stuck_r;
  acq_mode_e sweep_mode;
  logic [TBIN_W-1:0] sweep_gate_lo;
  logic fold_bin;

  // the FIRST_PHOTON fold bin gathers every early detection, so it never counts as the largest
  assign sweep_mode = i_ctx[i_sweep.ctx].cfg.mode;
  assign sweep_gate_lo = i_ctx[i_sweep.ctx].cfg.gate_lo;
  assign fold_bin = sweep_mode == MODE_FIRST_PHOTON && sweep_gate_lo != '0
      && {1'b0, i_sweep.bin} == sweep_gate_lo - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r <= 1'b0;
      in_fold_r <= 1'b0;
      in_zoom_r <= 1'b0;
      in_slot_r <= '0;
      in_cnt_r <= '0;
      in_coarse_stuck_r <= '0;
    end else begin
      in_valid_r <= i_sweep.valid;
      in_first_r <= i_sweep.first;
      in_last_r  <= i_sweep.last;
      in_fold_r  <= fold_bin;
      in_zoom_r  <= i_ctx[i_sweep.ctx].cfg.zoom;
      in_slot_r  <= i_sweep.slot;
      for (int lane = 0; lane < RX_BANKS; lane++) begin
        in_cnt_r[lane] <= i_sweep_data[lane].cnt;
        in_coarse_stuck_r[lane] <= i_sweep_info[lane].coarse_stuck;
      end
    end
  end

  // the sum saturates above every possible largest count, which keeps M = T exact
  logic [RX_BANKS-1:0][SUM_W-1:0] sum_r;
  logic [RX_BANKS-1:0][CNT_W-1:0] peak_r;
  logic [RX_BANKS-1:0][SUM_W-1:0] sum_nxt;
  logic [RX_BANKS-1:0][CNT_W-1:0] peak_nxt;
  logic chan_end_r;
  logic [SLOT_W-1:0] end_slot_r;
  logic end_zoom_r;
  logic [RX_BANKS-1:0] end_coarse_stuck_r;

  always_comb begin
    logic [SUM_W-1:0] base;
    logic [  SUM_W:0] total;
    for (int lane = 0; lane < RX_BANKS; lane++) begin
      base = in_first_r ? '0 : sum_r[lane];
      total = {1'b0, base} + (SUM_W + 1)'(in_cnt_r[lane]);
      sum_nxt[lane] = total[SUM_W] ? SUM_MAX : total[SUM_W-1:0];
      peak_nxt[lane] = in_first_r ? '0 : peak_r[lane];
      if (!in_fold_r && in_cnt_r[lane] > peak_nxt[lane]) begin
        peak_nxt[lane] = in_cnt_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r              <= '0;
      peak_r             <= '0;
      chan_end_r         <= 1'b0;
      end_slot_r         <= '0;
      end_zoom_r         <= 1'b0;
      end_coarse_stuck_r <= '0;
    end else begin
      chan_end_r <= in_valid_r && in_last_r;
      end_slot_r <= in_slot_r;
      end_zoom_r <= in_zoom_r;
      end_coarse_stuck_r <= in_coarse_stuck_r;
      if (in_valid_r) begin
        sum_r  <= sum_nxt;
        peak_r <= peak_nxt;
      end
    end
  end

  // stuck in this point, in a zoom point as decided by the pick from the coarse histogram
  logic [RX_BANKS-1:0] stuck_r;
  logic check_r;
  logic [SLOT_W-1:0] check_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stuck_r      <= '0;
      check_r      <= 1'b0;
      check_slot_r <= '0;
    end else begin
      check_r      <= chan_end_r;
      check_slot_r <= end_slot_r;
      if (chan_end_r) begin
        for (int lane = 0; lane < RX_BANKS; lane++) begin
          if (end_zoom_r) begin
            stuck_r[lane] <= end_coarse_stuck_r[lane];
          end else begin
            stuck_r[lane] <= sum_r[lane] == '0
                || (sum_r[lane] >= SUM_W'(i_stuck_min) && SUM_W'(peak_r[lane]) == sum_r[lane]);
          end
        end
      end
    end
  end

  // consecutive stuck points per channel
  logic [RX_CHANNELS-1:0][STUCK_W-1:0] run_r;
  logic [RX_CHANNELS-1:0][STUCK_W-1:0] run_nxt;
  logic [RX_CHANNELS-1:0] checked;
  logic [RX_CHANNELS-1:0] kept;
  logic [RX_BANKS-1:0] kept_lane;

  always_comb begin
    for (int chan = 0; chan < RX_CHANNELS; chan++) begin
      checked[chan] = check_r && check_slot_r == SLOT_W'(chan / RX_BANKS);
      if (!stuck_r[chan%RX_BANKS]) begin
        run_nxt[chan] = '0;
      end else if (run_r[chan] == STUCK_MAX) begin
        run_nxt[chan] = STUCK_MAX;
      end else begin
        run_nxt[chan] = run_r[chan] + 1'b1;
      end
      kept[chan] = checked[chan] && run_nxt[chan] >= i_stuck_thr;
    end
    kept_lane = '0;
    for (int chan = 0; chan < RX_CHANNELS; chan++) begin
      kept_lane[chan%RX_BANKS] = kept_lane[chan%RX_BANKS] | kept[chan];
    end
  end

  logic [RX_BANKS-1:0] kept_r;
  logic kept_any_r;
  logic [SLOT_W-1:0] kept_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= '0;
      kept_r      <= '0;
      kept_any_r  <= 1'b0;
      kept_slot_r <= '0;
    end else begin
      for (int chan = 0; chan < RX_CHANNELS; chan++) begin
        if (checked[chan]) begin
          run_r[chan] <= run_nxt[chan];
        end
      end
      kept_r      <= kept_lane;
      kept_any_r  <= kept_lane != '0;
      kept_slot_r <= check_slot_r;
    end
  end

  always_comb begin
    for (int chan = 0; chan < RX_CHANNELS; chan++) begin
      o_stuck_map[chan] = run_r[chan] >= i_stuck_thr;
    end
  end

  // highest lane left in the map
  logic [LANE_BITS-1:0] kept_top;

  assign kept_top = top_of_eight(kept_r[RX_BANKS-1:1]);

  // sticky status, a set wins over a clear
  logic [HEALTH_W-1:0] set_vec;
  logic [HEALTH_W-1:0] status_nxt;

  always_comb begin
    set_vec = '0;
    set_vec[ST_RATE_HIGH] = eval_r && high_r != '0;
    set_vec[ST_RATE_LOW] = eval_r && low_r != '0;
    set_vec[ST_SATURATION] = sat_eval_r && sat_high_r;
    set_vec[ST_REF_LOSS] = ref_loss_r;
    set_vec[ST_OVERRUN] = overrun_r;
    set_vec[ST_STUCK] = kept_any_r;
    status_nxt = (o_status & ~i_clear) | set_vec;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_status     <= '0;
      o_chan       <= '0;
      o_stuck_chan <= '0;
      o_evt        <= 1'b0;
    end else begin
      o_status <= status_nxt;
      o_evt    <= (status_nxt & ~o_status) != '0;
      if (eval_r && trip_any) begin
        o_chan <= trip_chan;
      end
      if (kept_any_r) begin
        o_stuck_chan <= CH_W'({kept_slot_r, kept_top});
      end
    end
  end

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_acc_valid, i_point_close, i_fence_done, i_ref_valid, i_overrun, i_clear}
  ));

  a_evt_means_new_bit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_evt |-> (o_status & ~$past(
      o_status
  )) != '0);

  a_chan_receive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_chan < CH_W'(RX_CHANNELS));

  a_stuck_chan_receive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_stuck_chan < CH_W'(RX_CHANNELS));

  a_stuck_points_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_stuck_thr != '0);

  a_sweep_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      i_sweep.valid
  ) && (!i_sweep.valid || !$isunknown(
      {i_sweep.first, i_sweep.last, i_sweep.slot}
  )));

  for (genvar lane = 0; lane < RX_BANKS; lane++) begin : g_sum_check
    a_sum_bounds_peak :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) SUM_W'(peak_r[lane]) <= sum_r[lane]);
  end

  a_kept_in_map :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) kept_any_r && $stable(
      i_stuck_thr
  ) |-> kept_r == o_stuck_map[kept_slot_r*RX_BANKS+:RX_BANKS]);

  // a one-cycle reset clears the status, and the disable condition reads the reset after the edge and
  // misses it, so the antecedent takes the sampled reset
  a_stuck_sets_status :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rst_n && kept_any_r |=> o_status[ST_STUCK]);
`endif

endmodule
