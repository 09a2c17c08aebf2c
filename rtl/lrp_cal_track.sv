module lrp_cal_track
  import lrp_pkg::*;
#(
    localparam int TREF_W = TIME_W + 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  ctx_t     [CONTEXTS-1:0]               i_ctx,
    input  logic                                  i_ref_valid,
    input  ref_res_t                              i_ref,
    input  logic                                  i_ecc_point,
    input  logic     [CONTEXTS-1:0][OFFS_I_W-1:0] i_nom64,
    input  logic     [CONTEXTS-1:0][OFFS_I_W-1:0] i_nom65,
    input  logic     [CONTEXTS-1:0]               i_new_epoch,
    input  logic                                  i_point_start,
    input  logic     [   CTX_W-1:0]               i_point_ctx,
    output logic     [CONTEXTS-1:0]               o_ready,
    output logic     [CONTEXTS-1:0][  TREF_W-1:0] o_t_use,
    output logic     [CONTEXTS-1:0]               o_lost,
    output logic     [CONTEXTS-1:0]               o_ecc_point,
    output logic     [CONTEXTS-1:0]               o_fault,
    output logic     [CONTEXTS-1:0]               o_drift_flag,
    output logic     [CONTEXTS-1:0][         7:0] o_missing,
    output logic     [CONTEXTS-1:0][         7:0] o_double,
    output logic                                  o_drift
);

  localparam int FILT_FRAC = 12;
  localparam int F_W = TREF_W + FILT_FRAC;
  localparam int NOM_W = OFFS_I_W + 1;
  localparam int DEV_W = TREF_W + 1;
  localparam int STAGES = 9;
  localparam int LO_W = F_W / 2;
  localparam int HI_W = F_W - LO_W;

  typedef logic signed [TREF_W-1:0] tref_t;
  typedef logic signed [F_W-1:0] filt_t;
  typedef logic signed [NOM_W-1:0] nom_t;
  typedef logic signed [DEV_W-1:0] dev_t;

  logic [STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_ref_valid};
    end
  end

  // stage 1: capture with the context's nominals and settings
  logic [ CTX_W-1:0] ctx1_r;
  logic [       1:0] have1_r;
  logic [TIME_W-1:0] t64_1_r;
  logic [TIME_W-1:0] t65_1_r;
  logic [TIME_W-1:0] lone1_r;
  logic              ecc1_r;
  logic [       7:0] missing1_r;
  logic [       7:0] double1_r;
  nom_t              nom_have1_r;
  nom_t              nom_other1_r;
  logic              track1_r;
  logic              new1_r;
  logic [       3:0] shift1_r;
  logic [      15:0] margin1_r;

  always_ff @(posedge i_clk) begin
    ctx1_r <= i_ref.ctx;
    have1_r <= i_ref.have;
    t64_1_r <= i_ref.ch_time[0];
    t65_1_r <= i_ref.ch_time[1];
    lone1_r <= i_ref.have[0] ? i_ref.ch_time[0] : i_ref.ch_time[1];
    ecc1_r <= i_ecc_point;
    missing1_r <= i_ref.missing;
    double1_r <= i_ref.double_pulse;
    nom_have1_r <= NOM_W'($signed(i_ref.have[0] ? i_nom64[i_ref.ctx] : i_nom65[i_ref.ctx]));
    nom_other1_r <= NOM_W'($signed(i_ref.have[0] ? i_nom65[i_ref.ctx] : i_nom64[i_ref.ctx]));
    // points of a factory run are not tracked, so the run averages against their own reference times
    track1_r <= i_ctx[i_ref.ctx].cfg.track && !i_ctx[i_ref.ctx].factory;
    new1_r <= i_new_epoch[i_ref.ctx];
    shift1_r <= i_ctx[i_ref.ctx].cfg.track_shift > 4'd12 ? 4'd12 : i_ctx[i_ref.ctx].cfg.track_shift;
    margin1_r <= i_ctx[i_ref.ctx].cfg.track_margin;
  end

  // stage 2: sums
  logic [ CTX_W-1:0] ctx2_r;
  logic [       1:0] have2_r;
  // the sum is halved, so its lowest bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  TIME_W:0] pair2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TIME_W-1:0] lone2_r;
  logic              ecc2_r;
  nom_t              gap2_r;
  nom_t              nom_sum2_r;
  logic [       7:0] missing2_r;
  logic [       7:0] double2_r;
  logic              track2_r;
  logic              new2_r;
  logic [       3:0] shift2_r;
  logic [      15:0] margin2_r;

  always_ff @(posedge i_clk) begin
    ctx2_r     <= ctx1_r;
    have2_r    <= have1_r;
    pair2_r    <= {1'b0, t64_1_r} + {1'b0, t65_1_r};
    lone2_r    <= lone1_r;
    ecc2_r     <= ecc1_r;
    gap2_r     <= nom_other1_r - nom_have1_r;
    nom_sum2_r <= nom_have1_r + nom_other1_r;
    missing2_r <= missing1_r;
    double2_r  <= double1_r;
    track2_r   <= track1_r;
    new2_r     <= new1_r;
    shift2_r   <= shift1_r;
    margin2_r  <= margin1_r;
  end

  // stage 3: reference time of the point
  logic  [CTX_W-1:0] ctx3_r;
  tref_t             t_ref3_r;
  tref_t             t_nom3_r;
  logic              lost3_r;
  logic              ecc3_r;
  logic  [      7:0] missing3_r;
  logic  [      7:0] double3_r;
  logic              track3_r;
  logic              new3_r;
  logic  [      3:0] shift3_r;
  logic  [     15:0] margin3_r;

  always_ff @(posedge i_clk) begin
    ctx3_r <= ctx2_r;
    case (have2_r)
      2'b11:   t_ref3_r <= $signed({1'b0, pair2_r[TIME_W:1]});
      2'b00:   t_ref3_r <= TREF_W'(nom_sum2_r >>> 5);
      default: t_ref3_r <= $signed({1'b0, lone2_r}) + TREF_W'(gap2_r >>> 5);
    endcase
    t_nom3_r   <= TREF_W'(nom_sum2_r >>> 5);
    lost3_r    <= have2_r == 2'b00;
    ecc3_r     <= ecc2_r;
    missing3_r <= missing2_r;
    double3_r  <= double2_r;
    track3_r   <= track2_r;
    new3_r     <= new2_r;
    shift3_r   <= shift2_r;
    margin3_r  <= margin2_r;
  end

  // stage 4: deviation from the nominal
  logic  [CTX_W-1:0] ctx4_r;
  tref_t             dev4_r;
  tref_t             t_ref4_r;
  tref_t             t_nom4_r;
  logic              track4_r;
  logic              new4_r;
  logic              lost4_r;
  logic              ecc4_r;
  logic  [      7:0] missing4_r;
  logic  [      7:0] double4_r;
  logic  [      3:0] shift4_r;
  logic  [     15:0] margin4_r;

  always_ff @(posedge i_clk) begin
    ctx4_r     <= ctx3_r;
    dev4_r     <= t_ref3_r - t_nom3_r;
    t_ref4_r   <= t_ref3_r;
    t_nom4_r   <= t_nom3_r;
    track4_r   <= track3_r;
    new4_r     <= new3_r;
    lost4_r    <= lost3_r;
    ecc4_r     <= ecc3_r;
    missing4_r <= missing3_r;
    double4_r  <= double3_r;
    shift4_r   <= shift3_r;
    margin4_r  <= margin3_r;
  end

  // a table epoch change since the filter's last update, gathered over the points that left the filter alone,
  // which are those without a reference and the all-channel ECC points
  logic epoch_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_moved_r <= 1'b0;
    end else if (valid_r[4]) begin
      epoch_moved_r <= track4_r && (lost4_r || ecc4_r) && (epoch_moved_r || new4_r);
    end
  end

  // stage 5: filter step, with f + 2^11 held so that rounding needs no add
  filt_t             filt_r;
  logic              filt_valid_r;
  logic              seed5_r;
  logic              use5_r;
  logic  [CTX_W-1:0] ctx5_r;
  tref_t             dev5_r;
  tref_t             t_ref5_r;
  tref_t             t_nom5_r;
  logic              lost5_r;
  logic              ecc5_r;
  logic  [      7:0] missing5_r;
  logic  [      7:0] double5_r;
  logic  [      3:0] shift5_r;
  logic  [     15:0] margin5_r;
  filt_t             dev_scaled4;

  assign dev_scaled4 = {dev4_r, 1'b1, (FILT_FRAC - 1)'(0)};

  // the 34-bit step is formed as two halves, the upper one both with and without the borrow of the lower one,
  // and the borrow picks one in the next stage
  logic  [  LO_W:0] step_lo4;
  logic  [  LO_W:0] step_lo5_r;
  logic  [HI_W-1:0] step_hi5_r;
  logic  [HI_W-1:0] step_hi_less5_r;
  filt_t            step5;

  assign step_lo4 = {1'b0, dev_scaled4[LO_W-1:0]} - {1'b0, filt_r[LO_W-1:0]};

  always_ff @(posedge i_clk) begin
    step_lo5_r      <= step_lo4;
    step_hi5_r      <= dev_scaled4[F_W-1:LO_W] - filt_r[F_W-1:LO_W];
    step_hi_less5_r <= dev_scaled4[F_W-1:LO_W] + ~filt_r[F_W-1:LO_W];
    seed5_r         <= !filt_valid_r || epoch_moved_r || new4_r;
    use5_r          <= track4_r && !lost4_r && !ecc4_r;
    ctx5_r          <= ctx4_r;
    dev5_r          <= dev4_r;
    t_ref5_r        <= t_ref4_r;
    t_nom5_r        <= t_nom4_r;
    lost5_r         <= lost4_r;
    ecc5_r          <= ecc4_r;
    missing5_r      <= missing4_r;
    double5_r       <= double4_r;
    shift5_r        <= shift4_r;
    margin5_r       <= margin4_r;
  end

  assign step5 = {step_lo5_r[LO_W] ? step_hi_less5_r : step_hi5_r, step_lo5_r[LO_W-1:0]};

  // stage 6: scaled filter step
  filt_t             delta6_r;
  logic              seed6_r;
  logic  [CTX_W-1:0] ctx6_r;
  tref_t             dev6_r;
  tref_t             t_ref6_r;
  tref_t             t_nom6_r;
  logic              use6_r;
  logic              lost6_r;
  logic              ecc6_r;
  logic  [      7:0] missing6_r;
  logic  [      7:0] double6_r;
  logic  [     15:0] margin6_r;

  always_ff @(posedge i_clk) begin
    delta6_r   <= step5 >>> shift5_r;
    seed6_r    <= seed5_r;
    ctx6_r     <= ctx5_r;
    dev6_r     <= dev5_r;
    t_ref6_r   <= t_ref5_r;
    t_nom6_r   <= t_nom5_r;
    use6_r     <= use5_r;
    lost6_r    <= lost5_r;
    ecc6_r     <= ecc5_r;
    missing6_r <= missing5_r;
    double6_r  <= double5_r;
    margin6_r  <= margin5_r;
  end

  // filter update in two halves, the low half and its carry in stage 6, the high half in stage 7
  logic [  LO_W:0] lo_sum6;
  logic [LO_W-1:0] lo_next;
  logic            load7_r;
  logic            carry7_r;
  logic            seed7_r;
  logic [HI_W-1:0] delta_hi7_r;
  logic [HI_W-1:0] seed_hi7_r;
  logic [HI_W-1:0] hi_next;

  assign lo_sum6 = {1'b0, filt_r[LO_W-1:0]} + {1'b0, delta6_r[LO_W-1:0]};
  assign lo_next = seed6_r ? {dev6_r[LO_W-FILT_FRAC-1:0], 1'b1, (FILT_FRAC - 1)'(0)} : lo_sum6[LO_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load7_r <= 1'b0;
    end else begin
      load7_r <= valid_r[6] && use6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    carry7_r    <= lo_sum6[LO_W];
    seed7_r     <= seed6_r;
    delta_hi7_r <= delta6_r[F_W-1:LO_W];
    seed_hi7_r  <= dev6_r[TREF_W-1:LO_W-FILT_FRAC];
  end

  assign hi_next = seed7_r ? seed_hi7_r : filt_r[F_W-1:LO_W] + delta_hi7_r + HI_W'(carry7_r);

  // the filter restarts after any point without tracking
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_valid_r <= 1'b0;
      filt_r       <= '0;
    end else begin
      if (valid_r[3] && !track3_r) begin
        filt_valid_r <= 1'b0;
      end else if (valid_r[6] && use6_r) begin
        filt_valid_r <= 1'b1;
      end
      if (valid_r[6] && use6_r) begin
        filt_r[LO_W-1:0] <= lo_next;
      end
      if (load7_r) begin
        filt_r[F_W-1:LO_W] <= hi_next;
      end
    end
  end

  // stage 7: the filter takes its step
  logic  [CTX_W-1:0] ctx7_r;
  tref_t             t_ref7_r;
  tref_t             t_nom7_r;
  logic              use7_r;
  logic              lost7_r;
  logic              ecc7_r;
  logic  [      7:0] missing7_r;
  logic  [      7:0] double7_r;
  logic  [     15:0] margin7_r;

  always_ff @(posedge i_clk) begin
    ctx7_r     <= ctx6_r;
    t_ref7_r   <= t_ref6_r;
    t_nom7_r   <= t_nom6_r;
    use7_r     <= use6_r;
    lost7_r    <= lost6_r;
    ecc7_r     <= ecc6_r;
    missing7_r <= missing6_r;
    double7_r  <= double6_r;
    margin7_r  <= margin6_r;
  end

  // stage 8: filtered deviation, rounded
  logic  [CTX_W-1:0] ctx8_r;
  tref_t             dev8_r;
  tref_t             t_ref8_r;
  tref_t             t_nom8_r;
  logic              use8_r;
  logic              lost8_r;
  logic              ecc8_r;
  logic  [      7:0] missing8_r;
  logic  [      7:0] double8_r;
  logic  [     15:0] margin8_r;
  tref_t             filt_rounded;

  assign filt_rounded = {hi_next, filt_r[LO_W-1:FILT_FRAC]};

  always_ff @(posedge i_clk) begin
    ctx8_r     <= ctx7_r;
    dev8_r     <= use7_r ? filt_rounded : '0;
    t_ref8_r   <= t_ref7_r;
    t_nom8_r   <= t_nom7_r;
    use8_r     <= use7_r;
    lost8_r    <= lost7_r;
    ecc8_r     <= ecc7_r;
    missing8_r <= missing7_r;
    double8_r  <= double7_r;
    margin8_r  <= margin7_r;
  end

  // stage 9: time in use and the margin check
  logic  [CTX_W-1:0] ctx9_r;
  tref_t             t_use9_r;
  logic              drift9_r;
  logic              lost9_r;
  logic              ecc9_r;
  logic  [      7:0] missing9_r;
  logic  [      7:0] double9_r;
  dev_t              margin8;

  assign margin8 = DEV_W'($signed({1'b0, margin8_r}));

  always_ff @(posedge i_clk) begin
    ctx9_r     <= ctx8_r;
    t_use9_r   <= use8_r ? t_nom8_r + dev8_r : t_ref8_r;
    drift9_r   <= use8_r && (DEV_W'(dev8_r) > margin8 || DEV_W'(dev8_r) < -margin8);
    lost9_r    <= lost8_r;
    ecc9_r     <= ecc8_r;
    missing9_r <= missing8_r;
    double9_r  <= double8_r;
  end

  // stage 10: point results
  logic [CONTEXTS-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      o_drift <= 1'b0;
    end else begin
      o_drift <= valid_r[9] && drift9_r;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (i_point_start && int'(i_point_ctx) == c) begin
          ready_r[c] <= 1'b0;
        end else if (valid_r[9] && int'(ctx9_r) == c) begin
          ready_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (valid_r[9] && int'(ctx9_r) == c) begin
        o_t_use[c]      <= t_use9_r;
        o_lost[c]       <= lost9_r;
        o_ecc_point[c]  <= ecc9_r;
        o_fault[c]      <= missing9_r != '0 || double9_r != '0;
        o_drift_flag[c] <= drift9_r;
        o_missing[c]    <= missing9_r;
        o_double[c]     <= double9_r;
      end
    end
  end

  assign o_ready = ready_r;

`ifndef SYNTHESIS
  a_ref_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_ref_valid));

  a_results_spaced :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_ref_valid |-> valid_r == '0);

  a_ecc_point_not_tracked :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) valid_r[5] && ecc5_r |-> !use5_r);

  a_times_without_zoom :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_ref_valid |-> !i_ref.ch_time[0][TIME_W-1] && !i_ref.ch_time[1][TIME_W-1]);
`endif

endmodule
