module lrp_ingress_frame
  import lrp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_mrk_take,
    input  logic                      i_arm,
    input  logic [       SHOTS_W-1:0] i_cfg_shots,
    input  logic                      i_cfg_zoom,
    input  logic [COARSE_SHOTS_W-1:0] i_cfg_coarse_shots,
    input  logic [       BUFFERS-1:0] i_buf_free,
    input  logic                      i_ctx_free,
    input  logic [         CTX_W-1:0] i_ctx_next,
    input  logic                      i_pick_done,
    output logic                      o_start_now,
    output logic                      o_close_now,
    output logic                      o_coarse_now,
    output logic                      o_block_run,
    output logic                      o_block_sync,
    output logic                      o_running,
    output logic                      o_synced,
    output logic [         CTX_W-1:0] o_cur_ctx,
    output logic                      o_cur_buf,
    output logic                      o_pick_run,
    output logic                      o_point_start,
    output logic [         CTX_W-1:0] o_point_ctx,
    output logic                      o_point_buf,
    output logic                      o_zoom,
    output logic                      o_s1_close,
    output logic                      o_s1_coarse,
    output logic                      o_s1_in_point,
    output logic                      o_s1_mrk_disarmed,
    output logic                      o_s1_mrk_sync,
    output logic                      o_s1_mrk_shot,
    output logic                      o_s1_pick_phase,
    output logic                      o_s1_fine_phase,
    output logic                      o_s1_guard,
    output logic [         CTX_W-1:0] o_s1_mrk_ctx,
    output logic [         CTX_W-1:0] o_s1_ev_ctx,
    output logic                      o_s1_ev_buf,
    output logic                      o_s1_fence_buf,
    output logic                      o_s1_close_short,
    output logic [       SHOTS_W-1:0] o_s1_close_fine
);

  localparam int unsigned TIMER_W = $clog2(PICK_CYCLES);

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

  assign shots_now = start_pending_r ? i_cfg_shots : shots_r;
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
        if (i_mrk_take) begin
          mrk_kind_now = MRK_DISARMED;
        end
        if (i_arm) begin
          state_nxt = FRAME_SYNC;
        end
      end
      FRAME_SYNC: begin
        if (i_mrk_take) begin
          mrk_kind_now = MRK_DISARMED;
        end
        if (!i_arm) begin
          state_nxt = FRAME_IDLE;
        end else if (i_mrk_take && start_ok) begin
          mrk_kind_now = MRK_SYNC;
          start_now = 1'b1;
          state_nxt = FRAME_RUN;
          shot_count_nxt = '0;
        end
      end
      FRAME_RUN: begin
        if (i_mrk_take) begin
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

  // start blocking
  logic last_after;

  assign last_after = state_nxt == FRAME_RUN && !start_now
      && shot_count_nxt == shots_now - SHOTS_W'(1);
  assign o_block_run = i_arm && !start_ok && last_after;
  assign o_block_sync = i_arm && !start_ok && state_nxt == FRAME_SYNC;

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

  assign zoom = start_pending_r ? i_cfg_zoom : zoom_r;
  assign coarse_shots_now = start_pending_r ? i_cfg_coarse_shots : coarse_shots_r;
  // the next marker is the coarse marker. A start leaves shot count 0, which is never due.
  assign coarse_due_nxt = !start_now && state_nxt == FRAME_RUN && zoom && phase_nxt == PHASE_COARSE
      && shot_count_nxt == SHOTS_W'(coarse_shots_now) - SHOTS_W'(1);
  assign coarse_mrk = i_mrk_take && coarse_due_r;
  assign guard_mrk = i_mrk_take && state_r == FRAME_RUN && zoom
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

  assign o_start_now = start_now;
  assign o_close_now = close_now;
  assign o_coarse_now = coarse_mrk;
  assign o_cur_ctx = cur_ctx_r;
  assign o_cur_buf = cur_buf_r;
  assign o_pick_run = pick_run_r;

  // stage 1 registers
  mrk_kind_e s1_mrk_kind_r;
  logic s1_close_r;
  logic s1_guard_r;
  logic s1_coarse_r;
  logic s1_in_point_r;
  phase_e s1_phase_r;
  logic s1_ev_buf_r;
  logic [CTX_W-1:0] s1_mrk_ctx_r;
  logic [CTX_W-1:0] s1_ev_ctx_r;
  logic s1_fence_buf_r;
  logic s1_close_short_r;
  logic [SHOTS_W-1:0] s1_close_fine_r;
  logic [CTX_W-1:0] start_ctx_r;
  logic start_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_mrk_kind_r <= MRK_NONE;
      s1_close_r <= 1'b0;
      s1_guard_r <= 1'b0;
      s1_coarse_r <= 1'b0;
      s1_in_point_r <= 1'b0;
      start_pending_r <= 1'b0;
    end else begin
      s1_mrk_kind_r <= mrk_kind_now;
      s1_close_r <= close_now;
      // a guard marker that closes its point leaves it without fine shots
      s1_guard_r <= guard_mrk && !close_now;
      s1_coarse_r <= coarse_mrk;
      s1_in_point_r <= in_point_now;
      start_pending_r <= start_now;
    end
  end

  always_ff @(posedge i_clk) begin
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
  assign o_point_ctx = start_ctx_r;
  assign o_point_buf = start_buf_r;
  assign o_s1_close = s1_close_r;
  assign o_s1_coarse = s1_coarse_r;
  assign o_s1_in_point = s1_in_point_r;
  assign o_s1_mrk_disarmed = s1_mrk_kind_r == MRK_DISARMED;
  assign o_s1_mrk_sync = s1_mrk_kind_r == MRK_SYNC;
  assign o_s1_mrk_shot = s1_mrk_kind_r == MRK_SHOT;
  assign o_s1_pick_phase = s1_phase_r == PHASE_PICK;
  assign o_s1_fine_phase = s1_phase_r == PHASE_FINE;
  assign o_s1_guard = s1_guard_r;
  assign o_s1_mrk_ctx = s1_mrk_ctx_r;
  assign o_s1_ev_ctx = s1_ev_ctx_r;
  assign o_s1_ev_buf = s1_ev_buf_r;
  assign o_s1_fence_buf = s1_fence_buf_r;
  assign o_s1_close_short = s1_close_short_r;
  assign o_s1_close_fine = s1_close_fine_r;

  // framing configuration of the open point, taken in the start cycle like the context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shots_r <= SHOTS_W'(8);
      zoom_r <= 1'b0;
      coarse_shots_r <= '0;
    end else if (start_pending_r) begin
      shots_r <= i_cfg_shots;
      zoom_r <= i_cfg_zoom;
      coarse_shots_r <= i_cfg_coarse_shots;
    end
  end

  assign o_zoom = zoom_r;

`ifndef SYNTHESIS
  a_start_has_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) start_now |-> i_ctx_free);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r inside {FRAME_IDLE, FRAME_SYNC, FRAME_RUN});

  // zoom points
  a_phase_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      phase_r inside {PHASE_COARSE, PHASE_PICK, PHASE_FINE});

  a_zoom_cfg_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      start_pending_r && i_cfg_zoom |-> i_cfg_coarse_shots >= COARSE_SHOTS_W'(ZOOM_MIN_COARSE)
      && SHOTS_W'(i_cfg_coarse_shots) <= i_cfg_shots >> 1);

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

  a_guard_starts_fine :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      guard_mrk && !close_now |-> phase_nxt == PHASE_FINE);

  a_guard_after_pick :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) guard_mrk |-> !pick_run_r);
`endif

endmodule
