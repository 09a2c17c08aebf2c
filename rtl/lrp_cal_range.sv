module lrp_cal_range
  import lrp_pkg::*;
#(
    localparam int TREF_W  = TIME_W + 1,
    localparam int COEF_W  = OFFS_I_W + GDEV_I_W,
    localparam int RX_CH_W = $clog2(RX_CHANNELS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  ctx_t        [CONTEXTS-1:0]                  i_ctx,
    input  logic                                        i_meas_valid,
    input  echo_meas_t                                  i_meas,
    // point values
    input  logic        [CONTEXTS-1:0]                  i_ref_ready,
    input  logic        [CONTEXTS-1:0][     TREF_W-1:0] i_t_use,
    input  logic        [CONTEXTS-1:0]                  i_lost,
    input  logic        [CONTEXTS-1:0]                  i_fault,
    input  logic        [CONTEXTS-1:0]                  i_drift,
    input  logic        [CONTEXTS-1:0][            7:0] i_missing,
    input  logic        [CONTEXTS-1:0][            7:0] i_double,
    input  logic        [CONTEXTS-1:0]                  i_snap_ready,
    input  logic        [CONTEXTS-1:0]                  i_clamped,
    input  logic        [CONTEXTS-1:0][RX_CHANNELS-1:0] i_ecc_chan,
    input  logic        [CONTEXTS-1:0]                  i_ecc_all,
    // coefficient set reads
    output logic                                        o_rd,
    output logic        [   CTX_W-1:0]                  o_rd_ctx,
    output logic        [ RX_CH_W-1:0]                  o_rd_chan,
    output logic        [         3:0]                  o_rd_even,
    output logic        [         3:0]                  o_rd_odd,
    input  logic        [  COEF_W-1:0]                  i_coef,
    input  logic        [  WALK_W-1:0]                  i_walk_even,
    input  logic        [  WALK_W-1:0]                  i_walk_odd,
    input  logic                                        i_coef_ue,
    // record items
    output logic                                        o_rec_valid,
    output cand_rec_t                                   o_rec,
    // gain * (time16 - t_use) - walk in 1/16 LSB, for factory runs
    output logic signed [        31:0]                  o_uncal
);

  localparam int U_W = SIG_W + 4;
  localparam int IDX_W = 5;
  localparam int WW_W = 7;
  localparam int SLICES = 3;
  localparam int SLICE_W = 7;
  localparam int SUM_W = 2 * SLICE_W + 4;
  localparam int W_SLICE = 2;
  localparam int WS_W = WW_W + 1;
  localparam int W_SLICES = WS_W / W_SLICE;
  localparam int GDEV_SHIFT = 19;
  localparam int X_W = 32;
  localparam int WD_W = WALK_W + 1;
  localparam int WP_W = WD_W + WW_W + 1;
  localparam int WPART_W = WD_W + W_SLICE + 1;
  localparam int WPAIR_W = WD_W + 2 * W_SLICE + 1;
  localparam int WI_W = WALK_W + INTERP_EXTRA + 2;
  localparam int HALF = X_W / 2;
  localparam int LOW_W = HALF + 3;
  localparam int DIV_LAT = U_W;
  localparam int LATENCY = 1 + DIV_LAT + 10;

  typedef logic signed [DT_W-1:0] dt_t;
  typedef logic signed [2*SLICE_W+1:0] slice_prod_t;
  typedef logic signed [SUM_W-1:0] wsum_t;
  typedef logic signed [X_W-1:0] x_t;
  typedef logic signed [OFFS_I_W-1:0] off_t;
  typedef logic signed [WD_W-1:0] wd_t;
  typedef logic signed [WPART_W-1:0] wpart_t;
  typedef logic signed [WPAIR_W-1:0] wpair_t;
  typedef logic signed [WP_W-1:0] wp_t;
  typedef logic signed [WI_W-1:0] wi_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic [HALF-1:0] half_t;

  typedef struct packed {
    echo_meas_t meas;
    logic [2:0] walk_shift;
    pt_flags_t  pt_flags;
    logic       factory;
    logic       zoom;
    logic       zoom_short;
  } tag_t;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [CH_W-1:0]        chan;
    logic                   last;
    logic                   has_echo;
    logic                   dropped;
    logic [CAND_RANK_W-1:0] rank;
    rec_flags_t             flags;
    logic [BSUM_W-1:0]      bsum;
    logic [7:0]             ref_missing;
    logic [7:0]             ref_double;
    logic [TIME_W-1:0]      time16;
    logic [SIG_W-1:0]       sig;
    logic [WIDTH_W-1:0]     width;
  } item_t;

  localparam int TAG_BITS = $bits(tag_t);

  // a slice as a signed operand, sign-extended only for the top slice
  function automatic logic signed [SLICE_W:0] slice_ext(input logic [SLICE_W-1:0] slice,
                                                        input logic top);
    return $signed({top && slice[SLICE_W-1], slice});
  endfunction
  localparam x_t ROUND_HALF = x_t'(2 ** (INTERP_EXTRA - 1));

  // stage 1: capture, with N of the walk argument the fine-shot count in a zoom point
  logic valid1_r;
  tag_t tag1_r;
  logic [SHOTS_W-1:0] shots1_r;
  logic [SHOTS_W-1:0] walk_shots;

  assign walk_shots = i_ctx[i_meas.ctx].cfg.zoom ? i_ctx[i_meas.ctx].n_fine : i_ctx[i_meas.ctx].cfg.shots;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_meas_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    tag1_r.meas       <= i_meas;
    tag1_r.walk_shift <= i_ctx[i_meas.ctx].cfg.walk_shift;
    tag1_r.pt_flags   <= i_ctx[i_meas.ctx].flags;
    tag1_r.factory    <= i_ctx[i_meas.ctx].factory;
    tag1_r.zoom       <= i_ctx[i_meas.ctx].cfg.zoom;
    tag1_r.zoom_short <= i_ctx[i_meas.ctx].zoom_short;
    shots1_r          <= walk_shots;
  end

  // signal per shot
  logic                div_valid;
  logic [     U_W-1:0] div_quo;
  logic [TAG_BITS-1:0] div_tag;
  tag_t                tag_d;

  // the remainder is not used, and N is zero only in a ZOOM_SHORT point, which has no echo
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SHOTS_W-1:0] div_rem;
  logic                div_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  lrp_div #(
      .NUM_W(U_W),
      .DEN_W(SHOTS_W),
      .TAG_W(TAG_BITS)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid1_r),
      .i_num  ({tag1_r.meas.sig, 4'b0}),
      .i_den  (shots1_r),
      .i_tag  (tag1_r),
      .o_valid(div_valid),
      .o_quo  (div_quo),
      .o_rem  (div_rem),
      .o_tag  (div_tag),
      .o_div0 (div_zero)
  );

  assign tag_d = tag_t'(div_tag);

  // stage d: walk index and table reads, only for an echo that is measured; every WALK_SHIFT gives its own index and read addresses, so the
  // shift only selects, and the walk weight follows from the quotient later
  localparam int SHIFTS = 8;

  logic [SHIFTS-1:0]            last_of;
  logic [SHIFTS-1:0][IDX_W-1:0] idx_of;
  logic [SHIFTS-1:0][      3:0] even_of;
  logic [ CTX_W-1:0]            ctx_d;

  always_comb begin
    for (int k = 0; k < SHIFTS; k++) begin
      last_of[k] = (div_quo >> k) >= U_W'(WALK_ENTRIES - 1);
      idx_of[k]  = last_of[k] ? IDX_W'(WALK_ENTRIES - 1) : IDX_W'(div_quo >> k);
      even_of[k] = 4'((idx_of[k] + 1'b1) >> 1);
    end
  end

  assign ctx_d     = tag_d.meas.ctx;

  assign o_rd      = div_valid && tag_d.meas.has_echo && !tag_d.meas.dropped;
  assign o_rd_ctx  = ctx_d;
  assign o_rd_chan = RX_CH_W'(tag_d.meas.chan);
  assign o_rd_even = even_of[tag_d.walk_shift];
  assign o_rd_odd  = 4'(idx_of[tag_d.walk_shift] >> 1);

  // stage e: the item waits a cycle for the coefficient decode; point values are taken here
  logic                valid_e_r;
  logic  [    U_W-1:0] quo_e_r;
  tag_t                tag_e_r;
  logic                walk_last;
  logic                walk_odd;
  logic  [  CTX_W-1:0] ctx_e;
  logic  [RX_CH_W-1:0] chan_e;
  item_t               item_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_e_r <= 1'b0;
    end else begin
      valid_e_r <= div_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    quo_e_r <= div_quo;
    tag_e_r <= tag_d;
  end

  assign ctx_e     = tag_e_r.meas.ctx;
  assign chan_e    = RX_CH_W'(tag_e_r.meas.chan);
  assign walk_last = (quo_e_r >> tag_e_r.walk_shift) >= U_W'(WALK_ENTRIES - 1);
  assign walk_odd  = walk_last || quo_e_r[5'(tag_e_r.walk_shift)];

  always_comb begin
    item_d.ctx                = ctx_e;
    item_d.chan               = tag_e_r.meas.chan;
    item_d.last               = tag_e_r.meas.last;
    item_d.has_echo           = tag_e_r.meas.has_echo;
    item_d.dropped            = tag_e_r.meas.dropped;
    item_d.rank               = tag_e_r.meas.rank;
    item_d.flags              = '0;
    item_d.flags.ref_lost     = i_lost[ctx_e];
    item_d.flags.ref_fault    = i_fault[ctx_e];
    item_d.flags.temp_clamped = i_clamped[ctx_e];
    item_d.flags.drift        = i_drift[ctx_e];
    item_d.flags.saturated    = tag_e_r.meas.flags.saturated;
    item_d.flags.no_block     = tag_e_r.meas.flags.no_block;
    item_d.flags.tag_err      = tag_e_r.pt_flags.tag_err;
    item_d.flags.marker_err   = tag_e_r.pt_flags.marker_err;
    item_d.flags.event_err    = tag_e_r.pt_flags.event_err;
    item_d.flags.pileup_sat   = tag_e_r.meas.flags.pileup_sat;
    item_d.flags.floor_hit    = tag_e_r.meas.flags.floor_hit;
    item_d.flags.hist_ecc     = tag_e_r.meas.flags.hist_ecc;
    item_d.flags.factory      = tag_e_r.factory;
    item_d.flags.zoom_short   = tag_e_r.zoom_short;
    item_d.flags.cal_ecc      = i_ecc_all[ctx_e] || i_ecc_chan[ctx_e][chan_e];
    item_d.bsum               = tag_e_r.meas.bsum;
    item_d.ref_missing        = i_missing[ctx_e];
    item_d.ref_double         = i_double[ctx_e];
    item_d.time16             = tag_e_r.meas.time16;
    item_d.sig                = tag_e_r.meas.sig;
    item_d.width              = tag_e_r.meas.width;
  end

  // item fields to the output
  localparam int TAIL = LATENCY - 3 - DIV_LAT;

  logic  [TAIL:1] valid_r;
  item_t [TAIL:1] item_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[TAIL-1:1], valid_e_r};
    end
  end

  always_ff @(posedge i_clk) begin
    item_r <= {item_r[TAIL-1:1], item_d};
  end

  // stage 1 after the divider: reference time of the point, the time difference of the low bits
  localparam int DT_LO_W = TIME_W / 2;

  logic signed [    TREF_W-1:0] t_use_d;
  logic        [     DT_LO_W:0] dt_lo1_r;
  logic signed [TREF_W:DT_LO_W] time_hi1_r;
  logic signed [TREF_W:DT_LO_W] t_use_hi1_r;
  logic        [       U_W-1:0] quo1_r;
  logic                         walk_last1_r;
  logic                         walk_odd1_r;
  logic        [           2:0] walk_shift1_r;
  logic                         zoom1_r;

  assign t_use_d = i_t_use[ctx_e];

  always_ff @(posedge i_clk) begin
    dt_lo1_r      <= {1'b0, tag_e_r.meas.time16[DT_LO_W-1:0]} - {1'b0, t_use_d[DT_LO_W-1:0]};
    time_hi1_r    <= $signed({2'b00, tag_e_r.meas.time16[TIME_W-1:DT_LO_W]});
    t_use_hi1_r   <= $signed({t_use_d[TREF_W-1], t_use_d[TREF_W-1:DT_LO_W]});
    zoom1_r       <= tag_e_r.zoom;
    quo1_r        <= quo_e_r;
    walk_last1_r  <= walk_last;
    walk_odd1_r   <= walk_odd;
    walk_shift1_r <= tag_e_r.walk_shift;
  end

  // stage 2: time difference of the high bits with the borrow, saturated to 21 bits, or to 22 bits in a zoom
  // point; the walk weight w = u mod 2^WALK_SHIFT is held as w * 2^(7 - WALK_SHIFT), which is exact, so the
  // walk product is shifted by the constant 7
  localparam dt_t DT_MAX = dt_t'(2 ** (DT_W - 2) - 1);
  localparam dt_t ZOOM_DT_MAX = dt_t'(2 ** (DT_W - 1) - 1);

  logic signed [TREF_W:DT_LO_W] dt_hi;
  logic signed [      TREF_W:0] dt_full;
  logic                         dt_high;
  logic                         dt_low;
  dt_t                          dt2_r;
  logic                         walk_odd2_r;
  logic        [      WW_W-1:0] walk_weight2_r;

  assign dt_hi = time_hi1_r - t_use_hi1_r - (TREF_W - DT_LO_W + 1)'(dt_lo1_r[DT_LO_W]);
  assign dt_full = {dt_hi, dt_lo1_r[DT_LO_W-1:0]};
  assign dt_high = !dt_full[TREF_W] && (dt_full[TREF_W-1:DT_W-1] != '0 || (!zoom1_r && dt_full[DT_W-2]));
  assign dt_low  = dt_full[TREF_W] && (dt_full[TREF_W-1:DT_W-1] != '1 || (!zoom1_r && !dt_full[DT_W-2]));

  always_ff @(posedge i_clk) begin
    if (dt_high) begin
      dt2_r <= zoom1_r ? ZOOM_DT_MAX : DT_MAX;
    end else if (dt_low) begin
      dt2_r <= zoom1_r ? ~ZOOM_DT_MAX : ~DT_MAX;
    end else begin
      dt2_r <= DT_W'(dt_full);
    end
    walk_odd2_r    <= walk_odd1_r;
    walk_weight2_r <= walk_last1_r ? '0 : WW_W'(quo1_r << (3'(WW_W) - walk_shift1_r));
  end

  // stage 3: coefficients and walk entries arrive; the walk difference is always the odd entry less the even
  // one, and for an odd index, where the two swap roles, the weight takes the sign instead
  logic signed [GDEV_I_W-1:0] gain_i;
  off_t                       off_i;
  logic        [  WALK_W-1:0] walk_lo;
  wd_t                        odd_entry;
  wd_t                        even_entry;
  logic signed [    WS_W-1:0] weight2;

  assign gain_i     = i_coef[COEF_W-1:OFFS_I_W];
  assign off_i      = i_coef[OFFS_I_W-1:0];
  assign walk_lo    = walk_odd2_r ? i_walk_odd : i_walk_even;
  assign odd_entry  = wd_t'($signed(i_walk_odd));
  assign even_entry = wd_t'($signed(i_walk_even));
  assign weight2    = {1'b0, walk_weight2_r};

  // gain and time difference in three slices each, the top slice signed; each of the nine slice products has
  // its own copy of its operands to keep the fanout low, and the copies carry keep because synthesis would
  // join equal registers again
  // the time difference has one bit more than the slices, which becomes the sign of its top slice
  (* keep *)logic        [SLICES-1:0][SLICES-1:0][SLICE_W-1:0] dt_slice3_r;
  (* keep *)logic        [SLICES-1:0]                          dt_sign3_r;
  (* keep *)logic        [SLICES-1:0][SLICES-1:0][SLICE_W-1:0] gain_slice3_r;
  dt_t                                               dt3_r;
  logic                                              ue3_r;
  off_t                                              off3_r;
  logic signed [WALK_W-1:0]                          wlo3_r;
  wd_t                                               wdiff3_r;
  logic signed [  WS_W-1:0]                          walk_weight3_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLICES; i++) begin
      for (int j = 0; j < SLICES; j++) begin
        dt_slice3_r[i][j]   <= dt2_r[SLICE_W*i+:SLICE_W];
        gain_slice3_r[i][j] <= gain_i[SLICE_W*j+:SLICE_W];
      end
      dt_sign3_r[i] <= dt2_r[DT_W-1];
    end
    dt3_r <= dt2_r;
    ue3_r <= i_coef_ue;
    off3_r <= off_i;
    wlo3_r <= walk_lo;
    wdiff3_r <= odd_entry - even_entry;
    walk_weight3_r <= walk_odd2_r ? -weight2 : weight2;
  end

  // stage 4: nine slice products, walk product in four 2-bit slices of the weight, the top one signed
  slice_prod_t [  SLICES-1:0][SLICES-1:0] prod4_r;
  dt_t                                    dt4_r;
  logic                                   ue4_r;
  off_t                                   off4_r;
  logic signed [  WALK_W-1:0]             wlo4_r;
  wpart_t      [W_SLICES-1:0]             wpart4_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLICES; i++) begin
      for (int j = 0; j < SLICES; j++) begin
        prod4_r[i][j] <= $signed({i == SLICES - 1 && dt_sign3_r[j], dt_slice3_r[i][j]}) *
            slice_ext(gain_slice3_r[i][j], j == SLICES - 1);
      end
    end
    dt4_r  <= dt3_r;
    ue4_r  <= ue3_r;
    off4_r <= off3_r;
    wlo4_r <= wlo3_r;
    for (int k = 0; k < W_SLICES; k++) begin
      wpart4_r[k] <= wdiff3_r * $signed({k == W_SLICES - 1 && walk_weight3_r[W_SLICE*k+W_SLICE-1],
                                         walk_weight3_r[W_SLICE*k+:W_SLICE]});
    end
  end

  // stage 5: products of equal weight 2^(7 k) added, walk slice products added in pairs
  wsum_t       [2*SLICES-2:0] wsum5_r;
  dt_t                        dt5_r;
  logic                       ue5_r;
  off_t                       off5_r;
  logic signed [  WALK_W-1:0] wlo5_r;
  wpair_t      [         1:0] wpair5_r;

  always_ff @(posedge i_clk) begin
    wsum5_r[0] <= SUM_W'(prod4_r[0][0]);
    wsum5_r[1] <= SUM_W'(prod4_r[0][1]) + SUM_W'(prod4_r[1][0]);
    wsum5_r[2] <= SUM_W'(prod4_r[0][2]) + SUM_W'(prod4_r[1][1]) + SUM_W'(prod4_r[2][0]);
    wsum5_r[3] <= SUM_W'(prod4_r[1][2]) + SUM_W'(prod4_r[2][1]);
    wsum5_r[4] <= SUM_W'(prod4_r[2][2]);
    dt5_r      <= dt4_r;
    ue5_r      <= ue4_r;
    off5_r     <= off4_r;
    wlo5_r     <= wlo4_r;
    for (int k = 0; k < 2; k++) begin
      wpair5_r[k] <= wpair_t'(wpart4_r[2*k]) + (wpair_t'(wpart4_r[2*k+1]) <<< W_SLICE);
    end
  end

  // stage 6: the three low weights, whose sum is shifted down by 19 next, and the two high weights with the
  // time difference; the high weights are multiples of 2^19, so the floor of the whole is exact; the walk
  // product is complete
  x_t                       low6_r;
  x_t                       hb6_r;
  off_t                     off6_r;
  logic                     ue6_r;
  logic signed [WALK_W-1:0] wlo6_r;
  wi_t                      wstep6_r;
  wp_t                      wprod5;

  assign wprod5 = wp_t'(wpair5_r[0]) + (wp_t'(wpair5_r[1]) <<< (2 * W_SLICE));

  always_ff @(posedge i_clk) begin
    low6_r <= (X_W'(wsum5_r[2]) <<< (2 * SLICE_W)) + (X_W'(wsum5_r[1]) <<< SLICE_W) + X_W'(wsum5_r[0]);
    hb6_r <= (X_W'(wsum5_r[4]) <<< (4 * SLICE_W - GDEV_SHIFT)) + (X_W'(wsum5_r[3]) <<< (3 * SLICE_W - GDEV_SHIFT))
        + X_W'($signed(
        {dt5_r, ROUND_HALF[INTERP_EXTRA-1:0]}
    ));
    off6_r <= off5_r;
    ue6_r <= ue5_r;
    wlo6_r <= wlo5_r;
    wstep6_r <= WI_W'((WP_W + INTERP_EXTRA)'(wprod5) <<< INTERP_EXTRA >>> WW_W);
  end

  // stages 7 and 8: X = gain term - walk - offset, and the same without the offset for factory runs, added in
  // halves of 16 bits; stage 7 sums the low halves of the terms, taken as unsigned, into a signed sum whose
  // upper bits carry into the high halves, and adds the high halves common to both
  x_t    gain_term;
  x_t    floor_term;
  x_t    base_term;
  x_t    step_term;
  x_t    offset_term;
  low_t  gain_low;
  low_t  floor_low;
  low_t  base_low;
  low_t  step_low;
  low_t  offset_low;
  low_t  x_low7_r;
  low_t  uncal_low7_r;
  half_t common_high7_r;
  half_t offset_high7_r;
  logic  ue7_r;

  assign gain_term   = hb6_r;
  assign floor_term  = low6_r >>> GDEV_SHIFT;
  assign base_term   = X_W'(wlo6_r) <<< INTERP_EXTRA;
  assign step_term   = X_W'(wstep6_r);
  assign offset_term = X_W'(off6_r);
  assign gain_low    = $signed({3'b000, gain_term[HALF-1:0]});
  assign floor_low   = $signed({3'b000, floor_term[HALF-1:0]});
  assign base_low    = $signed({3'b000, base_term[HALF-1:0]});
  assign step_low    = $signed({3'b000, step_term[HALF-1:0]});
  assign offset_low  = $signed({3'b000, offset_term[HALF-1:0]});

  always_ff @(posedge i_clk) begin
    x_low7_r <= gain_low + floor_low - base_low - step_low - offset_low;
    uncal_low7_r <= gain_low + floor_low - base_low - step_low;
    common_high7_r <= gain_term[X_W-1:HALF] + floor_term[X_W-1:HALF] - base_term[X_W-1:HALF]
        - step_term[X_W-1:HALF];
    offset_high7_r <= offset_term[X_W-1:HALF];
    ue7_r <= ue6_r;
  end

  // stage 8: high halves with the carries of the low ones
  x_t   x8_r;
  x_t   uncal8_r;
  logic ue8_r;

  always_ff @(posedge i_clk) begin
    x8_r <= {common_high7_r - offset_high7_r + half_t'(x_low7_r >>> HALF), x_low7_r[HALF-1:0]};
    uncal8_r <= {common_high7_r + half_t'(uncal_low7_r >>> HALF), uncal_low7_r[HALF-1:0]};
    ue8_r <= ue7_r;
  end

  // stage 9: 1/16 LSB, the rounding half is already in
  x_t range_rounded;
  x_t uncal_rounded;

  assign range_rounded = x8_r >>> INTERP_EXTRA;
  assign uncal_rounded = uncal8_r >>> INTERP_EXTRA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rec_valid <= 1'b0;
    end else begin
      o_rec_valid <= valid_r[TAIL];
    end
  end

  always_ff @(posedge i_clk) begin
    o_rec.ctx <= item_r[TAIL].ctx;
    o_rec.chan <= item_r[TAIL].chan;
    o_rec.last <= item_r[TAIL].last;
    o_rec.has_echo <= item_r[TAIL].has_echo;
    o_rec.dropped <= item_r[TAIL].dropped;
    o_rec.rank <= item_r[TAIL].rank;
    o_rec.flags <= item_r[TAIL].flags;
    o_rec.flags.cal_ecc <= item_r[TAIL].flags.cal_ecc || (ue8_r && item_r[TAIL].has_echo && !item_r[TAIL].dropped);
    o_rec.bsum <= item_r[TAIL].bsum;
    o_rec.ref_missing <= item_r[TAIL].ref_missing;
    o_rec.ref_double <= item_r[TAIL].ref_double;
    o_rec.time16 <= item_r[TAIL].time16;
    o_rec.sig <= item_r[TAIL].sig;
    o_rec.width <= item_r[TAIL].width;
    o_rec.range16 <= item_r[TAIL].has_echo && !item_r[TAIL].dropped ? range_rounded : '0;
    o_uncal <= uncal_rounded;
  end

`ifndef SYNTHESIS
  a_meas_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_meas_valid));

  a_point_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_meas_valid |-> i_ref_ready[i_meas.ctx] && i_snap_ready[i_meas.ctx]);

  a_shots_nonzero :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) valid1_r && !tag1_r.zoom_short |-> shots1_r != '0);

  a_short_without_echo :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) valid1_r && tag1_r.zoom_short |->
      !tag1_r.meas.has_echo && tag1_r.zoom);

  a_coefficients_with_their_item :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_rd |-> ##ECC_READ_LAT valid_r[2]);

  // An item in the cycle of a one-cycle reset is dropped, and the disable condition reads the reset
  // after the clock edge and misses that cycle, so the antecedent takes the sampled reset.
  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && i_meas_valid |-> ##LATENCY o_rec_valid);
`endif

endmodule
