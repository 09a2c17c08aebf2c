module lrp_regs_ctx
  import lrp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  logic      [  TEMP_W-1:0] i_temp_code,
    input  logic      [ ANGLE_W-1:0] i_scan_angle,
    output ctx_t      [CONTEXTS-1:0] o_ctx,
    output logic                     o_ctx_free,
    output logic      [   CTX_W-1:0] o_ctx_next,
    output logic      [     CTX_W:0] o_ctx_in_use,
    output logic      [  TEMP_W-1:0] o_last_temp,
    // start
    input  logic                     i_point_start,
    input  logic      [   CTX_W-1:0] i_point_ctx,
    input  logic                     i_point_buf,
    input  logic                     i_factory,
    input  logic                     i_factory_last,
    input  logic                     i_run_first,
    // guard marker of a zoom point
    input  logic                     i_guard,
    input  logic      [   CTX_W-1:0] i_guard_ctx,
    // close
    input  logic                     i_point_close,
    input  logic      [   CTX_W-1:0] i_close_ctx,
    input  pt_flags_t                i_close_flags,
    input  logic      [ SHOTS_W-1:0] i_close_n_fine,
    input  logic                     i_close_short,
    // release
    input  logic                     i_ctx_release,
    input  logic      [   CTX_W-1:0] i_release_ctx
);

  logic [CONTEXTS-1:0] busy_r;
  ctx_t [CONTEXTS-1:0] ctx_r;
  logic [ POINT_W-1:0] point_count_r;
  logic [ POINT_W-1:0] point_number;
  logic                point_started_r;
  logic [  TEMP_W-1:0] last_temp_r;
  logic [ ANGLE_W-1:0] start_angle_r;
  logic [ ANGLE_W-1:0] close_angle_r;
  logic                alpha_valid_r;
  logic [   CTX_W-1:0] alpha_ctx_r;
  logic [ ANGLE_W-1:0] alpha_start_r;
  logic [ ANGLE_W-1:0] alpha_close_r;
  logic                close_short;
  logic [ ANGLE_W-1:0] close_start;
  // only the halved sum and the top bits of the difference are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   ANGLE_W:0] angle_sum;
  logic [   ANGLE_W:0] angle_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                angle_wrap;
  logic [ ANGLE_W-1:0] alpha;

  // lowest free context and contexts in use
  always_comb begin
    o_ctx_free   = 1'b0;
    o_ctx_next   = '0;
    o_ctx_in_use = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (!busy_r[c]) begin
        o_ctx_free = 1'b1;
        o_ctx_next = CTX_W'(c);
      end
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      o_ctx_in_use = o_ctx_in_use + (CTX_W + 1)'(busy_r[c]);
    end
  end

  // The count takes a start one cycle late, so the start, which arrives late in the cycle, only
  // enables registers and never feeds the increment. A start in the cycle after another adds one.
  assign point_number = point_started_r ? point_count_r + 1'b1 : point_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_count_r   <= '0;
      point_started_r <= 1'b0;
    end else begin
      point_started_r <= i_point_start;
      point_count_r   <= point_number;
    end
  end

  // scan angle of the marker cycle
  // The start and the guard pulse come one cycle after their marker and the close two cycles
  // after it, so each takes the angle delayed by as much.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_angle_r <= '0;
      close_angle_r <= '0;
    end else begin
      start_angle_r <= i_scan_angle;
      close_angle_r <= start_angle_r;
    end
  end

  // alpha of a closing point, samples taken in the close cycle and alpha written one cycle later
  assign close_short = ctx_r[i_close_ctx].cfg.zoom && i_close_short;
  assign close_start = close_short ? close_angle_r : ctx_r[i_close_ctx].scan_start;

  // The halved sum of the samples is alpha unless they lie more than half a turn apart, where it
  // is half a turn off. Sum and difference run in parallel to keep a single adder in the path.
  assign angle_sum = {1'b0, alpha_start_r} + {1'b0, alpha_close_r};
  assign angle_diff = {1'b0, alpha_close_r} - {1'b0, alpha_start_r};
  assign angle_wrap = angle_diff[ANGLE_W] ^ angle_diff[ANGLE_W-1];
  assign alpha = angle_sum[ANGLE_W:1] ^ {angle_wrap, {(ANGLE_W - 1) {1'b0}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_valid_r <= 1'b0;
    end else begin
      alpha_valid_r <= i_point_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_point_close) begin
      alpha_ctx_r   <= i_close_ctx;
      alpha_start_r <= close_start;
      alpha_close_r <= close_angle_r;
    end
  end

  // context fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      ctx_r <= '0;
      last_temp_r <= '0;
    end else begin
      if (i_ctx_release) begin
        busy_r[i_release_ctx] <= 1'b0;
      end
      if (i_point_start) begin
        busy_r[i_point_ctx] <= 1'b1;
        ctx_r[i_point_ctx].cfg <= i_cfg;
        ctx_r[i_point_ctx].temp <= i_temp_code;
        ctx_r[i_point_ctx].point <= point_number;
        ctx_r[i_point_ctx].buf_sel <= i_point_buf;
        ctx_r[i_point_ctx].factory <= i_factory;
        ctx_r[i_point_ctx].factory_last <= i_factory_last;
        ctx_r[i_point_ctx].flags <= '0;
        ctx_r[i_point_ctx].n_fine <= '0;
        ctx_r[i_point_ctx].zoom_short <= 1'b0;
        ctx_r[i_point_ctx].run_first <= i_run_first;
        ctx_r[i_point_ctx].scan_start <= start_angle_r;
        last_temp_r <= i_temp_code;
      end
      if (i_guard) begin
        ctx_r[i_guard_ctx].scan_start <= start_angle_r;
      end
      if (i_point_close) begin
        ctx_r[i_close_ctx].flags <= i_close_flags;
        if (ctx_r[i_close_ctx].cfg.zoom) begin
          ctx_r[i_close_ctx].n_fine <= i_close_n_fine;
          ctx_r[i_close_ctx].zoom_short <= i_close_short;
        end
        if (close_short) begin
          ctx_r[i_close_ctx].scan_start <= close_angle_r;
        end
      end
      if (alpha_valid_r) begin
        ctx_r[alpha_ctx_r].alpha <= alpha;
      end
    end
  end

  assign o_ctx = ctx_r;
  assign o_last_temp = last_temp_r;

`ifndef SYNTHESIS
  a_start_on_free_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_point_start |-> !busy_r[i_point_ctx]);

  a_release_of_busy_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_ctx_release |-> busy_r[i_release_ctx]);

  a_close_of_busy_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_point_close |-> busy_r[i_close_ctx]);

  a_factory_last_in_run :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_factory_last |-> i_factory);

  a_fine_shots_of_zoom_point :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_point_close && ctx_r[i_close_ctx].cfg.zoom |-> i_close_n_fine < ctx_r[i_close_ctx].cfg.shots
      && (i_close_short == (i_close_n_fine == '0)));

  a_guard_of_open_zoom_point :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_guard |-> busy_r[i_guard_ctx] && ctx_r[i_guard_ctx].cfg.zoom
      && !(i_point_close && i_close_ctx == i_guard_ctx));

  a_alpha_of_busy_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      alpha_valid_r |-> busy_r[alpha_ctx_r] && !(i_point_start && i_point_ctx == alpha_ctx_r));
`endif

endmodule
