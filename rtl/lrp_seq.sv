module lrp_seq
  import lrp_pkg::*;
#(
    parameter int unsigned CAL_SHOTS_W = 20
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  cfg_t                        i_cfg,
    input  logic      [     TEMP_W-1:0] i_temp_code,
    input  logic      [    ANGLE_W-1:0] i_scan_angle,
    input  logic                        i_synced,
    // contexts
    output ctx_t      [   CONTEXTS-1:0] o_ctx,
    output logic                        o_ctx_free,
    output logic      [      CTX_W-1:0] o_ctx_next,
    output logic      [        CTX_W:0] o_ctx_in_use,
    output logic      [     TEMP_W-1:0] o_last_temp,
    input  logic                        i_point_start,
    input  logic      [      CTX_W-1:0] i_point_ctx,
    input  logic                        i_point_buf,
    input  logic                        i_point_close,
    input  logic      [      CTX_W-1:0] i_close_ctx,
    input  pt_flags_t                   i_close_flags,
    input  logic      [    SHOTS_W-1:0] i_close_n_fine,
    input  logic                        i_close_short,
    input  logic                        i_guard,
    input  logic      [      CTX_W-1:0] i_guard_ctx,
    input  logic                        i_ctx_release,
    input  logic      [      CTX_W-1:0] i_release_ctx,
    // sweeps
    input  logic                        i_fence_done,
    input  logic                        i_fence_buf,
    input  logic                        i_sweep_busy,
    output logic                        o_sweep_start,
    output logic                        o_sweep_buf,
    output logic      [      CTX_W-1:0] o_sweep_ctx,
    output logic                        o_claim_req,
    output logic      [      CTX_W-1:0] o_claim_ctx,
    input  logic                        i_claim_ack,
    input  logic                        i_claim_drop,
    // factory run
    input  logic                        i_factory_req,
    input  logic                        i_factory_cancel,
    input  logic                        i_tbl_busy,
    input  logic      [CAL_SHOTS_W-1:0] i_cal_shots,
    output logic                        o_factory_start,
    output logic                        o_factory_pending
);

  typedef enum logic [0:0] {
    SEQ_IDLE  = 1'b0,
    SEQ_CLAIM = 1'b1
  } seq_e;

  // factory bookkeeping
  logic factory_req_r;
  logic factory_run_r;
  logic factory_started_r;
  logic [CAL_SHOTS_W-1:0] factory_left_r;
  logic factory_first;
  logic factory_point;
  logic factory_last;
  logic factory_last_point;
  logic [CAL_SHOTS_W-1:0] factory_left_next;
  logic factory_first_last;
  logic factory_run_last;

  // a run begins only at a start with no table load in progress, so no load can swap in or land after the group
  assign factory_first = factory_req_r && !factory_run_r && !i_tbl_busy;
  assign factory_point = factory_first || factory_run_r;
  // both outcomes are formed ahead, so the table-busy input only picks one
  assign factory_first_last = i_cal_shots <= CAL_SHOTS_W'(i_cfg.shots);
  assign factory_run_last = factory_left_r <= CAL_SHOTS_W'(i_cfg.shots);
  assign factory_last = factory_first ? factory_first_last : factory_run_last;
  assign factory_left_next = factory_first ? i_cal_shots - CAL_SHOTS_W'(i_cfg.shots)
                                           : factory_left_r - CAL_SHOTS_W'(i_cfg.shots);
  assign factory_last_point = factory_point && factory_last;
  assign o_factory_start = i_point_start && factory_first;
  // The cycle after the start is covered too, because a run of one point leaves no run flag and
  // lrp_cal raises FACTORY_BUSY only in the second cycle after the start.
  assign o_factory_pending = factory_req_r || factory_run_r || factory_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      factory_req_r     <= 1'b0;
      factory_run_r     <= 1'b0;
      factory_started_r <= 1'b0;
      factory_left_r    <= '0;
    end else begin
      factory_started_r <= o_factory_start;
      if (i_point_start && factory_point) begin
        factory_req_r  <= 1'b0;
        factory_run_r  <= !factory_last;
        factory_left_r <= factory_left_next;
      end else if (i_factory_req) begin
        factory_req_r <= 1'b1;
      end else if (i_factory_cancel) begin
        factory_req_r <= 1'b0;
      end
    end
  end

  // first point of an armed run
  // The starting marker lies in the cycle before the start. Ingress was still in SYNC for the sync
  // marker and already in RUN for a closing marker, so SYNCED of that cycle tells the two apart.
  logic synced_r;
  logic run_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r <= 1'b0;
    end else begin
      synced_r <= i_synced;
    end
  end

  assign run_first = !synced_r;

  // context pool
  lrp_regs_ctx u_ctx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_temp_code   (i_temp_code),
      .i_scan_angle  (i_scan_angle),
      .o_ctx         (o_ctx),
      .o_ctx_free    (o_ctx_free),
      .o_ctx_next    (o_ctx_next),
      .o_ctx_in_use  (o_ctx_in_use),
      .o_last_temp   (o_last_temp),
      .i_point_start (i_point_start),
      .i_point_ctx   (i_point_ctx),
      .i_point_buf   (i_point_buf),
      .i_factory     (factory_point),
      .i_factory_last(factory_last_point),
      .i_run_first   (run_first),
      .i_guard       (i_guard),
      .i_guard_ctx   (i_guard_ctx),
      .i_point_close (i_point_close),
      .i_close_ctx   (i_close_ctx),
      .i_close_flags (i_close_flags),
      .i_close_n_fine(i_close_n_fine),
      .i_close_short (i_close_short),
      .i_ctx_release (i_ctx_release),
      .i_release_ctx (i_release_ctx)
  );

  // closed points in close order
  logic queue_empty;
  logic queue_full;
  logic queue_pop;
  logic [CTX_W-1:0] head_ctx;
  logic head_buf;
  logic [CTX_W:0] queue_level;

  lrp_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_closed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_point_close),
      .i_data (i_close_ctx),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (head_ctx),
      .o_empty(queue_empty),
      .o_level(queue_level)
  );

  assign head_buf = o_ctx[head_ctx].buf_sel;

  // sweep start after fence, previous sweep and claim
  seq_e state_r;
  logic [BUFFERS-1:0] fence_seen_r;
  logic sweep_wait_r;
  logic sweep_start_r;
  logic sweep_buf_r;
  logic [CTX_W-1:0] sweep_ctx_r;
  logic claim_answer;
  logic claim_ready;

  assign claim_answer = state_r == SEQ_CLAIM && (i_claim_ack || i_claim_drop);
  assign claim_ready = !queue_empty && fence_seen_r[head_buf] && !i_sweep_busy && !sweep_wait_r
      && !sweep_start_r;
  assign queue_pop = claim_answer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      fence_seen_r <= '0;
      sweep_wait_r <= 1'b0;
      sweep_start_r <= 1'b0;
      sweep_buf_r <= 1'b0;
      sweep_ctx_r <= '0;
    end else begin
      sweep_start_r <= claim_answer;
      if (i_sweep_busy) begin
        sweep_wait_r <= 1'b0;
      end
      if (i_fence_done) begin
        fence_seen_r[i_fence_buf] <= 1'b1;
      end
      case (state_r)
        SEQ_IDLE: begin
          if (claim_ready) begin
            state_r <= SEQ_CLAIM;
          end
        end
        SEQ_CLAIM: begin
          if (claim_answer) begin
            state_r <= SEQ_IDLE;
            fence_seen_r[head_buf] <= 1'b0;
            sweep_wait_r <= 1'b1;
            sweep_buf_r <= head_buf;
            sweep_ctx_r <= head_ctx;
          end
        end
        default: begin
          state_r <= SEQ_IDLE;
        end
      endcase
    end
  end

  assign o_claim_req   = state_r == SEQ_CLAIM;
  assign o_claim_ctx   = head_ctx;
  assign o_sweep_start = sweep_start_r;
  assign o_sweep_buf   = sweep_buf_r;
  assign o_sweep_ctx   = sweep_ctx_r;

`ifndef SYNTHESIS
  a_closed_queue_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_point_close |-> !queue_full);

  // a claim cut by a one-cycle reset, which the disable condition misses, is left out
  a_claim_held :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && o_claim_req && !(i_claim_ack || i_claim_drop) |=> o_claim_req && $stable(
      o_claim_ctx
  ));

  a_sweep_start_pulse :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_sweep_start |=> !o_sweep_start);

  // alpha is written in the cycle after the close, ahead of the sweep
  logic [CONTEXTS-1:0] closed_r;
  logic [CONTEXTS-1:0] closed_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= '0;
      closed_late_r <= '0;
    end else begin
      closed_r <= i_point_close ? CONTEXTS'(1) << i_close_ctx : '0;
      closed_late_r <= closed_r;
    end
  end

  a_alpha_before_sweep :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_sweep_start |-> !closed_r[o_sweep_ctx] && !closed_late_r[o_sweep_ctx]);

  a_queue_level :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) queue_level <= (CTX_W + 1)'(CONTEXTS));
`endif

endmodule
