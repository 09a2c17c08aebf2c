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
    output logic                                   o_close_short,
    output logic                                   o_guard,
    output logic      [   CTX_W-1:0]               o_guard_ctx
);

  localparam int unsigned EV_CH_LSB = TS_W;

  // fifo budget: four updates and a fence must still fit
  localparam int unsigned BUDGET_W = LEVEL_W + 1;
  localparam int unsigned PUSH_RESERVE = EV_LANES + 1;
  localparam logic [BUDGET_W-1:0] BUDGET_LIMIT = BUDGET_W'(BANK_FIFO_DEPTH - PUSH_RESERVE);
  localparam int unsigned COUNT_W = 3;

  function automatic logic [COUNT_W-1:0] count_of(input logic [EV_LANES-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int l = 0; l < EV_LANES; l++) begin
      total = total + COUNT_W'(bits[l]);
    end
    return total;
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

  // framing and zoom phases
  logic start_now;
  logic close_now;
  logic coarse_now;
  logic block_run;
  logic block_sync;
  logic cur_buf;
  logic pick_run;
  logic zoom;
  logic s1_close;
  logic s1_coarse;
  logic s1_in_point;
  logic s1_mrk_disarmed;
  logic s1_mrk_sync;
  logic s1_mrk_shot;
  logic s1_pick_phase;
  logic s1_fine_phase;
  logic s1_guard;
  logic [CTX_W-1:0] s1_mrk_ctx;
  logic [CTX_W-1:0] s1_ev_ctx;
  logic s1_ev_buf;
  logic s1_fence_buf;
  logic s1_close_short;
  logic [SHOTS_W-1:0] s1_close_fine;

  lrp_ingress_frame u_frame (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_mrk_take        (mrk_take),
      .i_arm             (i_arm),
      .i_cfg_shots       (i_cfg.shots),
      .i_cfg_zoom        (i_cfg.zoom),
      .i_cfg_coarse_shots(i_cfg.coarse_shots),
      .i_buf_free        (i_buf_free),
      .i_ctx_free        (i_ctx_free),
      .i_ctx_next        (i_ctx_next),
      .i_pick_done       (i_pick_done),
      .o_start_now       (start_now),
      .o_close_now       (close_now),
      .o_coarse_now      (coarse_now),
      .o_block_run       (block_run),
      .o_block_sync      (block_sync),
      .o_running         (o_running),
      .o_synced          (o_synced),
      .o_cur_ctx         (o_coarse_ctx),
      .o_cur_buf         (cur_buf),
      .o_pick_run        (pick_run),
      .o_point_start     (o_point_start),
      .o_point_ctx       (o_point_ctx),
      .o_point_buf       (o_point_buf),
      .o_zoom            (zoom),
      .o_s1_close        (s1_close),
      .o_s1_coarse       (s1_coarse),
      .o_s1_in_point     (s1_in_point),
      .o_s1_mrk_disarmed (s1_mrk_disarmed),
      .o_s1_mrk_sync     (s1_mrk_sync),
      .o_s1_mrk_shot     (s1_mrk_shot),
      .o_s1_pick_phase   (s1_pick_phase),
      .o_s1_fine_phase   (s1_fine_phase),
      .o_s1_guard        (s1_guard),
      .o_s1_mrk_ctx      (s1_mrk_ctx),
      .o_s1_ev_ctx       (s1_ev_ctx),
      .o_s1_ev_buf       (s1_ev_buf),
      .o_s1_fence_buf    (s1_fence_buf),
      .o_s1_close_short  (s1_close_short),
      .o_s1_close_fine   (s1_close_fine)
  );

  assign o_coarse_valid = coarse_now;
  assign o_coarse_buf   = cur_buf;

  // guard marker of the open zoom point, one cycle late like the point start
  assign o_guard        = s1_guard;
  assign o_guard_ctx    = s1_mrk_ctx;

  // page masks are read as the events transfer. The events of a start cycle are never fine.
  for (genvar l = 0; l < EV_LANES; l++) begin : g_mask_read
    assign o_mask_buf[l]  = cur_buf;
    assign o_mask_chan[l] = i_tdc_data[l][EV_CH_LSB+:6];
  end

  // event checks, counters and monitor outputs
  logic [BANKS-1:0][COUNT_W-1:0] take_count;
  logic [BANKS-1:0][COUNT_W-1:0] s1_count;
  logic [EV_LANES-1:0] ev_acc;
  logic [EV_LANES-1:0] ev_map;
  logic [EV_LANES-1:0] ev_run_fold;
  logic [EV_LANES-1:0][PAGES-1:0] ev_mask;
  logic [EV_LANES-1:0][TBIN_W-1:0] ev_tbin;
  logic [EV_LANES-1:0][CH_W-1:0] ev_chan;
  logic [EV_LANES-1:0][BANK_W-1:0] ev_bank;
  logic [EV_LANES-1:0][SLOT_W-1:0] ev_slot;
  logic [EV_LANES-1:0][BIN_W-1:0] ev_bin;
  logic [EV_LANES-1:0][RES_W-1:0] ev_res;
  cnt_inc_t cnt;

  lrp_ingress_check #(
      .COUNT_W(COUNT_W)
  ) u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_take           (lane_take),
      .i_data           (i_tdc_data),
      .i_mask           (i_mask),
      .i_mrk_tag        (i_mrk_tag),
      .i_cfg_gate_lo    (i_cfg.gate_lo),
      .i_cfg_gate_hi    (i_cfg.gate_hi),
      .i_cfg_mode       (i_cfg.mode),
      .i_cfg_zoom       (i_cfg.zoom),
      .i_start_now      (start_now),
      .i_point_start    (o_point_start),
      .i_zoom           (zoom),
      .i_s1_close       (s1_close),
      .i_s1_in_point    (s1_in_point),
      .i_s1_mrk_disarmed(s1_mrk_disarmed),
      .i_s1_mrk_sync    (s1_mrk_sync),
      .i_s1_mrk_shot    (s1_mrk_shot),
      .i_s1_pick_phase  (s1_pick_phase),
      .i_s1_fine_phase  (s1_fine_phase),
      .i_s1_mrk_ctx     (s1_mrk_ctx),
      .i_s1_ev_ctx      (s1_ev_ctx),
      .i_s1_close_short (s1_close_short),
      .i_s1_close_fine  (s1_close_fine),
      .i_pick_run       (pick_run),
      .o_take_count     (take_count),
      .o_s1_count       (s1_count),
      .o_acc            (ev_acc),
      .o_map            (ev_map),
      .o_run_fold       (ev_run_fold),
      .o_mask           (ev_mask),
      .o_tbin           (ev_tbin),
      .o_chan           (ev_chan),
      .o_bank           (ev_bank),
      .o_slot           (ev_slot),
      .o_bin            (ev_bin),
      .o_res            (ev_res),
      .o_cnt            (cnt),
      .o_acc_valid      (o_acc_valid),
      .o_acc_chan       (o_acc_chan),
      .o_ref_evt_valid  (o_ref_evt_valid),
      .o_ref_evt_chan   (o_ref_evt_chan),
      .o_ref_evt_ts     (o_ref_evt_ts),
      .o_shot_close     (o_shot_close),
      .o_shot_ctx       (o_shot_ctx),
      .o_point_close    (o_point_close),
      .o_close_ctx      (o_close_ctx),
      .o_close_flags    (o_close_flags),
      .o_close_n_fine   (o_close_n_fine),
      .o_close_short    (o_close_short)
  );

  // page lookup, same-bin merge and push
  logic [BANKS-1:0][COUNT_W-1:0] s2_count;
  logic [BANKS-1:0][COUNT_W-1:0] s3_count;
  logic s2_fence;
  logic s2_coarse;
  logic s3_fence;
  logic s3_coarse;

  lrp_ingress_lookup #(
      .COUNT_W(COUNT_W)
  ) u_lookup (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_acc      (ev_acc),
      .i_map      (ev_map),
      .i_run_fold (ev_run_fold),
      .i_mask     (ev_mask),
      .i_tbin     (ev_tbin),
      .i_chan     (ev_chan),
      .i_bank     (ev_bank),
      .i_slot     (ev_slot),
      .i_bin      (ev_bin),
      .i_res      (ev_res),
      .i_buf      (s1_ev_buf),
      .i_close    (s1_close),
      .i_coarse   (s1_coarse),
      .i_fence_buf(s1_fence_buf),
      .i_count    (s1_count),
      .o_s2_count (s2_count),
      .o_s3_count (s3_count),
      .o_s2_fence (s2_fence),
      .o_s2_coarse(s2_coarse),
      .o_s3_fence (s3_fence),
      .o_s3_coarse(s3_coarse),
      .o_upd_valid(o_upd_valid),
      .o_upd      (o_upd)
  );

  // ready
  logic [BANKS-1:0] bank_room;
  logic block_run_r;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BUDGET_W-1:0] used;
      logic [BUDGET_W-1:0] fences;
      if (b < RX_BANKS) begin
        fences = BUDGET_W'(s1_close || s1_coarse) + BUDGET_W'(s2_fence) + BUDGET_W'(s3_fence);
      end else begin
        fences = BUDGET_W'(s1_close) + BUDGET_W'(s2_fence && !s2_coarse)
            + BUDGET_W'(s3_fence && !s3_coarse);
      end
      used = BUDGET_W'(i_fifo_level[b]) + BUDGET_W'(take_count[b]) + BUDGET_W'(s1_count[b])
          + BUDGET_W'(s2_count[b]) + BUDGET_W'(s3_count[b]) + fences
          + BUDGET_W'(count_of(o_upd_valid[b]));
      bank_room[b] = used <= BUDGET_LIMIT;
    end
  end

  assign ready_nxt = i_init_done && (&bank_room) && !close_now && !coarse_now && !block_run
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

  always_comb begin
    o_cnt = cnt;
    o_cnt.overrun = block_run_r;
  end

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !ready_r);

  a_ready_needs_init :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ready_r |-> $past(i_init_done));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_push_fits :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) BUDGET_W'(count_of(
        o_upd_valid[b]
    )) + BUDGET_W'(i_fifo_level[b]) <= BUDGET_W'(BANK_FIFO_DEPTH));
  end
`endif

endmodule
