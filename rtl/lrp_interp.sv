module lrp_interp
  import lrp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_t       [CONTEXTS-1:0] i_ctx,
    input  logic                      i_valid,
    input  echo_cand_t                i_cand,
    output logic                      o_valid,
    output echo_meas_t                o_meas
);

  localparam int V_W = 24;
  localparam int S0_W = 27;
  localparam int E_W = 17;
  localparam int D_W = 20;
  localparam int BM_W = 32;
  localparam int MEAN_BITS = 11;
  localparam int RQ_W = 21;
  localparam int R_W = 24;
  localparam int S1_W = 35;
  localparam int NUM_W = 37;
  localparam int DEN_W = 22;
  localparam int S0_USED_W = 25;
  localparam int QSAT_W = 22;
  localparam int T_W = 23;
  localparam int FRAC_W = 26;
  localparam int EDGE_BITS = 9;

  // stage of the main divider and the latencies around it
  localparam int RES_LAT = MEAN_BITS;
  localparam int EDGE_LAT = EDGE_BITS;
  localparam int DIV_STAGE = 23;
  localparam int LATENCY = DIV_STAGE + NUM_W + 3;

  typedef enum logic [1:0] {
    EDGE_OPEN  = 2'd0,
    EDGE_CUT   = 2'd1,
    EDGE_CROSS = 2'd2
  } edge_e;

  typedef logic signed [V_W-1:0] value_t;
  typedef logic signed [S0_W-1:0] s0_t;
  typedef logic signed [E_W-1:0] diff_t;
  typedef logic signed [D_W-1:0] d_t;
  typedef logic signed [BM_W-1:0] bm_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [CH_W-1:0]   chan;
    logic              last;
    logic              has_echo;
    ch_flags_t         flags;
    logic [BSUM_W-1:0] bsum;
    logic [BIN_W-1:0]  pos;
  } item_t;

  typedef struct packed {
    item_t              item;
    logic               drop;
    logic [SIG_W-1:0]   sig;
    logic [WIDTH_W-1:0] width;
  } carry_t;

  typedef struct packed {
    carry_t carry;
    logic   neg;
  } tag_t;

  typedef struct packed {
    edge_e      kind;
    logic [1:0] inner;
  } edge_t;

  localparam int TAG_BITS = $bits(tag_t);

  function automatic logic signed [V_W:0] twice(value_t value);
    return $signed({value, 1'b0});
  endfunction

  // valid chain up to the divider
  logic   [DIV_STAGE:1] valid_r;
  carry_t [DIV_STAGE:1] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DIV_STAGE-1:1], i_valid};
    end
  end

  // stage 1: capture
  logic [WIN_BINS-1:0]             wvalid1_r;
  logic [WIN_BINS-1:0][ CNT_W-1:0] wh1_r;
  logic [WIN_BINS-1:0][RSUM_W-1:0] wr1_r;
  logic [WIN_BINS-1:0][   C_W-1:0] wc1_r;
  logic [         1:0]             window1_r;
  logic                            fp1_r;

  always_ff @(posedge i_clk) begin
    carry_r[1].item.ctx      <= i_cand.ctx;
    carry_r[1].item.chan     <= i_cand.chan;
    carry_r[1].item.last     <= i_cand.last;
    carry_r[1].item.has_echo <= i_cand.has_echo;
    carry_r[1].item.flags    <= i_cand.flags;
    carry_r[1].item.bsum     <= i_cand.bsum;
    carry_r[1].item.pos      <= i_cand.pos;
    carry_r[1].drop          <= 1'b0;
    carry_r[1].sig           <= '0;
    carry_r[1].width         <= '0;
    wvalid1_r                <= i_cand.wvalid;
    wh1_r                    <= i_cand.wh;
    wr1_r                    <= i_cand.wr;
    wc1_r                    <= i_cand.wc;
    window1_r                <= i_ctx[i_cand.ctx].cfg.window;
    fp1_r                    <= i_ctx[i_cand.ctx].cfg.mode == MODE_FIRST_PHOTON;
  end

  // stage 1: used bins and background-corrected values
  logic        [WIN_BINS-1:0]          used1;
  value_t                              value1 [WIN_BINS];
  logic        [WIN_BINS-1:0][C_W-1:0] cused1;
  logic        [WIN_BINS-1:0]          hzero1;
  logic        [WIN_BINS-1:0]          rsat1;
  logic signed [         3:0]          dsum1;
  logic        [         2:0]          count1;

  always_comb begin
    dsum1  = '0;
    count1 = '0;
    for (int i = 0; i < WIN_BINS; i++) begin
      used1[i] = wvalid1_r[i] && (i >= 3 - int'(window1_r)) && (i <= 3 + int'(window1_r));
      value1[i] = used1[i] ?
          $signed({2'b00, wc1_r[i], 6'b0}) - $signed({2'b00, carry_r[1].item.bsum}) : '0;
      cused1[i] = used1[i] ? wc1_r[i] : '0;
      hzero1[i] = wh1_r[i] == '0;
      rsat1[i] = {1'b0, wr1_r[i]} >= {1'b0, wh1_r[i], 5'b0};
      if (used1[i]) begin
        dsum1  = dsum1 + 4'(i - 3);
        count1 = count1 + 1'b1;
      end
    end
  end

  // stage 2
  logic        [WIN_BINS-1:0]             used2_r;
  value_t                                 value2_r     [WIN_BINS];
  logic        [WIN_BINS-1:0][   C_W-1:0] cused2_r;
  logic        [WIN_BINS-1:0][ CNT_W-1:0] wh2_r;
  logic        [WIN_BINS-1:0][RSUM_W-1:0] wr2_r;
  logic        [WIN_BINS-1:0]             mean_zero2_r;
  logic        [WIN_BINS-1:0]             mean_sat2_r;
  logic signed [         3:0]             dsum2_r;
  logic        [         2:0]             count2_r;
  logic        [         1:0]             window2_r;
  logic                                   fp2_r;

  always_ff @(posedge i_clk) begin
    used2_r   <= used1;
    value2_r  <= value1;
    cused2_r  <= cused1;
    wh2_r     <= wh1_r;
    wr2_r     <= wr1_r;
    dsum2_r   <= dsum1;
    count2_r  <= count1;
    window2_r <= window1_r;
    fp2_r     <= fp1_r;
    for (int i = 0; i < WIN_BINS; i++) begin
      mean_zero2_r[i] <= !used1[i] || hzero1[i];
      mean_sat2_r[i]  <= used1[i] && !hzero1[i] && rsat1[i];
    end
  end

  // mean residual per used bin, FIRST_PHOTON only
  logic [WIN_BINS-1:0][MEAN_BITS-1:0] mean13;

  for (genvar i = 0; i < WIN_BINS; i++) begin : g_mean
    logic [15:0] mean_num;
    logic [15:0] mean_den;

    // the forced cases come out of the divider itself: 0 / 1 and 2047 / 2048
    assign mean_num = mean_zero2_r[i] ? '0 : mean_sat2_r[i] ? 16'd2047 : 16'(wr2_r[i]);
    assign mean_den = mean_zero2_r[i] ? 16'd1 : mean_sat2_r[i] ? 16'd2048 : {1'b0, wh2_r[i], 5'b0};

    lrp_interp_frac #(
        .WIDTH    (16),
        .FRAC_BITS(MEAN_BITS)
    ) u_mean (
        .i_clk(i_clk),
        .i_num(mean_num),
        .i_den(mean_den),
        .o_quo(mean13[i])
    );
  end

  // stage 2: background moment, centre-weighted sum, weight pairs, edge search
  logic        [BSUM_W+1:0] bg_dlo2;
  logic signed [BSUM_W+1:0] bg_dhi2;
  logic        [BSUM_W+1:0] bg_clo2;
  logic        [BSUM_W-1:0] bg_chi2;
  diff_t                    diff2       [3];
  s0_t                      s0_pair2    [4];
  edge_t                    edge_right2;
  edge_t                    edge_left2;
  logic signed [   V_W-1:0] in_right2;
  logic signed [   V_W-1:0] out_right2;
  logic signed [   V_W-1:0] in_left2;
  logic signed [   V_W-1:0] out_left2;
  logic                     peak_ok2;

  // B * M = 64 B sum(d) + 31 B n, each product taken two bits of sum(d) or n at a time
  always_comb begin
    logic [BSUM_W+1:0] bsum;

    bsum    = (BSUM_W + 2)'(carry_r[2].item.bsum);
    bg_dlo2 = (dsum2_r[1] ? bsum << 1 : '0) + (dsum2_r[0] ? bsum : '0);
    bg_dhi2 = $signed(dsum2_r[2] ? bsum : '0) - $signed(dsum2_r[3] ? bsum << 1 : '0);
    bg_clo2 = (count2_r[1] ? bsum << 1 : '0) + (count2_r[0] ? bsum : '0);
    bg_chi2 = count2_r[2] ? carry_r[2].item.bsum : '0;
  end

  always_comb begin
    for (int k = 1; k <= 3; k++) begin
      diff2[k-1] = $signed({1'b0, cused2_r[3+k]}) - $signed({1'b0, cused2_r[3-k]});
    end
    s0_pair2[0] = S0_W'(value2_r[0]) + S0_W'(value2_r[1]);
    s0_pair2[1] = S0_W'(value2_r[2]) + S0_W'(value2_r[3]);
    s0_pair2[2] = S0_W'(value2_r[4]) + S0_W'(value2_r[5]);
    s0_pair2[3] = S0_W'(value2_r[6]);
  end

  // nearest bin on each side that is unused or below half the centre value
  always_comb begin
    logic signed [V_W:0] centre;
    logic                found_r;
    logic                found_l;

    centre      = (V_W + 1)'(value2_r[3]);
    peak_ok2    = used2_r[3] && value2_r[3] > 0;
    edge_right2 = '{kind: EDGE_OPEN, inner: window2_r};
    edge_left2  = '{kind: EDGE_OPEN, inner: window2_r};
    in_right2   = '0;
    out_right2  = '0;
    in_left2    = '0;
    out_left2   = '0;
    found_r     = 1'b0;
    found_l     = 1'b0;
    for (int k = 1; k <= 3; k++) begin
      if (!found_r && k <= int'(window2_r)) begin
        if (!used2_r[3+k]) begin
          found_r     = 1'b1;
          edge_right2 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(value2_r[3+k]) < centre) begin
          found_r     = 1'b1;
          edge_right2 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
          in_right2   = value2_r[3+k-1];
          out_right2  = value2_r[3+k];
        end
      end
      if (!found_l && k <= int'(window2_r)) begin
        if (!used2_r[3-k]) begin
          found_l    = 1'b1;
          edge_left2 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(value2_r[3-k]) < centre) begin
          found_l    = 1'b1;
          edge_left2 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
          in_left2   = value2_r[3-k+1];
          out_left2  = value2_r[3-k];
        end
      end
    end
  end

  // stage 3
  logic        [BSUM_W+1:0] bg_dlo3_r;
  logic signed [BSUM_W+1:0] bg_dhi3_r;
  logic        [BSUM_W+1:0] bg_clo3_r;
  logic        [BSUM_W-1:0] bg_chi3_r;
  diff_t                    diff3_r       [3];
  s0_t                      s0_pair3_r    [4];
  edge_t                    edge_right3_r;
  edge_t                    edge_left3_r;
  logic signed [   V_W-1:0] in_right3_r;
  logic signed [   V_W-1:0] out_right3_r;
  logic signed [   V_W-1:0] in_left3_r;
  logic signed [   V_W-1:0] out_left3_r;
  logic signed [   V_W-1:0] centre3_r;
  logic                     peak_ok3_r;

  always_ff @(posedge i_clk) begin
    bg_dlo3_r     <= bg_dlo2;
    bg_dhi3_r     <= bg_dhi2;
    bg_clo3_r     <= bg_clo2;
    bg_chi3_r     <= bg_chi2;
    diff3_r       <= diff2;
    s0_pair3_r    <= s0_pair2;
    edge_right3_r <= edge_right2;
    edge_left3_r  <= edge_left2;
    in_right3_r   <= in_right2;
    out_right3_r  <= out_right2;
    in_left3_r    <= in_left2;
    out_left3_r   <= out_left2;
    centre3_r     <= value2_r[3];
    peak_ok3_r    <= peak_ok2;
  end

  // stage 3: partial sums and edge fractions
  d_t                d_part3    [2];
  s0_t               s0_quad3   [2];
  logic [FRAC_W-1:0] num_right3;
  logic [FRAC_W-1:0] den_right3;
  logic [FRAC_W-1:0] num_left3;
  logic [FRAC_W-1:0] den_left3;

  assign d_part3[0]  = D_W'(diff3_r[0]) + (D_W'(diff3_r[1]) <<< 1);
  assign d_part3[1]  = D_W'(diff3_r[2]) + (D_W'(diff3_r[2]) <<< 1);
  assign s0_quad3[0] = s0_pair3_r[0] + s0_pair3_r[1];
  assign s0_quad3[1] = s0_pair3_r[2] + s0_pair3_r[3];
  assign num_right3  = (FRAC_W'(in_right3_r) <<< 1) - FRAC_W'(centre3_r);
  assign den_right3  = (FRAC_W'(in_right3_r) - FRAC_W'(out_right3_r)) <<< 1;
  assign num_left3   = (FRAC_W'(in_left3_r) <<< 1) - FRAC_W'(centre3_r);
  assign den_left3   = (FRAC_W'(in_left3_r) - FRAC_W'(out_left3_r)) <<< 1;

  logic cross_right3;
  logic cross_left3;

  assign cross_right3 = peak_ok3_r && edge_right3_r.kind == EDGE_CROSS;
  assign cross_left3  = peak_ok3_r && edge_left3_r.kind == EDGE_CROSS;

  // stage 4
  logic signed [BSUM_W+3:0] bg_dsum4_r;
  logic        [BSUM_W+2:0] bg_count4_r;
  d_t                       d_part4_r    [2];
  s0_t                      s0_quad4_r   [2];
  logic        [FRAC_W-1:0] num_right4_r;
  logic        [FRAC_W-1:0] den_right4_r;
  logic        [FRAC_W-1:0] num_left4_r;
  logic        [FRAC_W-1:0] den_left4_r;

  always_ff @(posedge i_clk) begin
    bg_dsum4_r   <= $signed((BSUM_W + 4)'(bg_dlo3_r)) + ((BSUM_W + 4)'(bg_dhi3_r) <<< 2);
    bg_count4_r  <= (BSUM_W + 3)'(bg_clo3_r) + ((BSUM_W + 3)'(bg_chi3_r) << 2);
    d_part4_r    <= d_part3;
    s0_quad4_r   <= s0_quad3;
    num_right4_r <= cross_right3 ? num_right3 : '0;
    den_right4_r <= cross_right3 ? den_right3 : FRAC_W'(1);
    num_left4_r  <= cross_left3 ? num_left3 : '0;
    den_left4_r  <= cross_left3 ? den_left3 : FRAC_W'(1);
  end

  // edge fractions, 1/512 bin
  logic [EDGE_BITS-1:0] frac_right13;
  logic [EDGE_BITS-1:0] frac_left13;

  lrp_interp_frac #(
      .WIDTH    (FRAC_W),
      .FRAC_BITS(EDGE_BITS)
  ) u_frac_right (
      .i_clk(i_clk),
      .i_num(num_right4_r),
      .i_den(den_right4_r),
      .o_quo(frac_right13)
  );

  lrp_interp_frac #(
      .WIDTH    (FRAC_W),
      .FRAC_BITS(EDGE_BITS)
  ) u_frac_left (
      .i_clk(i_clk),
      .i_num(num_left4_r),
      .i_den(den_left4_r),
      .o_quo(frac_left13)
  );

  // edge kinds and peak check wait for the fractions
  localparam int EDGE_DELAY = 4 + EDGE_LAT - 3;

  logic  [EDGE_DELAY-1:0] peak_ok_dly_r;
  edge_t [EDGE_DELAY-1:0] edge_right_dly_r;
  edge_t [EDGE_DELAY-1:0] edge_left_dly_r;

  always_ff @(posedge i_clk) begin
    peak_ok_dly_r    <= {peak_ok_dly_r[EDGE_DELAY-2:0], peak_ok3_r};
    edge_right_dly_r <= {edge_right_dly_r[EDGE_DELAY-2:0], edge_right3_r};
    edge_left_dly_r  <= {edge_left_dly_r[EDGE_DELAY-2:0], edge_left3_r};
  end

  // stage 13: width
  logic  [WIDTH_W-1:0] width_sum;
  edge_t               edge_right13;
  edge_t               edge_left13;
  logic                peak_ok13;

  assign edge_right13 = edge_right_dly_r[EDGE_DELAY-1];
  assign edge_left13  = edge_left_dly_r[EDGE_DELAY-1];
  assign peak_ok13    = peak_ok_dly_r[EDGE_DELAY-1];

  always_comb begin
    width_sum = '0;
    if (peak_ok13) begin
      width_sum = (WIDTH_W'(edge_right13.inner) + WIDTH_W'(edge_left13.inner)) << EDGE_BITS;
      if (edge_right13.kind == EDGE_CROSS) begin
        width_sum = width_sum + WIDTH_W'(frac_right13);
      end
      if (edge_left13.kind == EDGE_CROSS) begin
        width_sum = width_sum + WIDTH_W'(frac_left13);
      end
    end
  end

  // stage 4: weight and centre-weighted sum complete
  d_t  d_sum4;
  s0_t s0_sum4;

  assign d_sum4  = d_part4_r[0] + d_part4_r[1];
  assign s0_sum4 = s0_quad4_r[0] + s0_quad4_r[1];

  // stage 5
  s0_t               s0_5_r;
  d_t                d_5_r;
  bm_t               bg_part5_r;
  logic [BSUM_W+2:0] bg_count5_r;
  bm_t               bg_moment6_r;
  logic              s0_sum_le0;
  logic [ SIG_W-1:0] s0_sig;

  always_ff @(posedge i_clk) begin
    s0_5_r       <= s0_sum4;
    d_5_r        <= d_sum4;
    bg_part5_r   <= (BM_W'(bg_dsum4_r) <<< 6) - BM_W'(bg_count4_r);
    bg_count5_r  <= bg_count4_r;
    bg_moment6_r <= bg_part5_r + (BM_W'(bg_count5_r) << 5);
  end

  assign s0_sum_le0 = s0_5_r <= 0;
  assign s0_sig = s0_sum_le0 ? '0 : s0_5_r[S0_W-1:10] > (S0_W - 10)'(16'hffff) ? 16'hffff : SIG_W'(s0_5_r[S0_W-1:10]);

  // S0, D and B*M wait for the residual sum
  localparam int SUM_STAGE = 18;
  localparam int SUM_DELAY = SUM_STAGE - 5;
  localparam int BM_DELAY = SUM_STAGE - 6;

  s0_t s0_dly_r       [SUM_DELAY];
  d_t  d_dly_r        [SUM_DELAY];
  bm_t bg_moment_dly_r[ BM_DELAY];

  always_ff @(posedge i_clk) begin
    s0_dly_r[0]        <= s0_5_r;
    d_dly_r[0]         <= d_5_r;
    bg_moment_dly_r[0] <= bg_moment6_r;
    for (int i = 1; i < SUM_DELAY; i++) begin
      s0_dly_r[i] <= s0_dly_r[i-1];
      d_dly_r[i]  <= d_dly_r[i-1];
    end
    for (int i = 1; i < BM_DELAY; i++) begin
      bg_moment_dly_r[i] <= bg_moment_dly_r[i-1];
    end
  end

  // residual inputs wait for the mean residual
  localparam int RES_DELAY = RES_LAT;

  logic [RES_DELAY-1:0][WIN_BINS-1:0][   C_W-1:0] cused_dly_r;
  logic [RES_DELAY-1:0][WIN_BINS-1:0][RSUM_W-1:0] rused_dly_r;

  logic [RES_DELAY-1:0]                           fp_dly_r;
  logic [ WIN_BINS-1:0][  RSUM_W-1:0]             rused2;

  always_comb begin
    for (int i = 0; i < WIN_BINS; i++) begin
      rused2[i] = used2_r[i] ? wr2_r[i] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    cused_dly_r <= {cused_dly_r[RES_DELAY-2:0], cused2_r};
    rused_dly_r <= {rused_dly_r[RES_DELAY-2:0], rused2};

    fp_dly_r    <= {fp_dly_r[RES_DELAY-2:0], fp2_r};
  end

  // stages 13 and 14: residual products in two parts, FIRST_PHOTON only
  localparam int PROD_W = MEAN_BITS + C_W;
  localparam int MEAN_LO = 6;

  logic [WIN_BINS-1:0][          MEAN_LO+C_W-1:0] part_lo14_r;
  logic [WIN_BINS-1:0][MEAN_BITS-MEAN_LO+C_W-1:0] part_hi14_r;
  logic [WIN_BINS-1:0][               RSUM_W-1:0] rused14_r;
  logic                                           fp14_r;
  logic [WIN_BINS-1:0][               PROD_W-1:0] product15_r;
  logic [WIN_BINS-1:0][               RSUM_W-1:0] rused15_r;
  logic                                           fp15_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WIN_BINS; i++) begin
      part_lo14_r[i] <= mean13[i][MEAN_LO-1:0] * cused_dly_r[RES_DELAY-1][i];
      part_hi14_r[i] <= mean13[i][MEAN_BITS-1:MEAN_LO] * cused_dly_r[RES_DELAY-1][i];
      product15_r[i] <= (PROD_W'(part_hi14_r[i]) << MEAN_LO) + PROD_W'(part_lo14_r[i]);
    end
    rused14_r <= rused_dly_r[RES_DELAY-1];
    fp14_r    <= fp_dly_r[RES_DELAY-1];
    rused15_r <= rused14_r;
    fp15_r    <= fp14_r;
  end

  // stage 15: residual term per bin
  logic [WIN_BINS-1:0][RQ_W-1:0] rq15;

  always_comb begin
    for (int i = 0; i < WIN_BINS; i++) begin
      rq15[i] = fp15_r ? RQ_W'(product15_r[i] >> 6) : RQ_W'({rused15_r[i], 4'b0});
    end
  end

  // stages 16 and 17: residual adder tree
  logic [    3:0][R_W-1:0] rq16_r;
  logic [    1:0][R_W-1:0] rq17_r;
  logic [R_W-1:0]          r18_r;

  always_ff @(posedge i_clk) begin
    rq16_r[0] <= R_W'(rq15[0]) + R_W'(rq15[1]);
    rq16_r[1] <= R_W'(rq15[2]) + R_W'(rq15[3]);
    rq16_r[2] <= R_W'(rq15[4]) + R_W'(rq15[5]);
    rq16_r[3] <= R_W'(rq15[6]);
    rq17_r[0] <= rq16_r[0] + rq16_r[1];
    rq17_r[1] <= rq16_r[2] + rq16_r[3];
    r18_r     <= rq17_r[0] + rq17_r[1];
  end

  // stages 18 to 21: first moment, magnitude and divider operands
  logic signed [     S1_W-1:0] moment19_r;
  logic signed [     S1_W-1:0] s1x2_20_r;
  logic        [     S1_W-1:0] abs21_r;
  logic                        neg21_r;
  s0_t                         s0_19_r;
  bm_t                         bm19_r;
  s0_t                         s0_20_r;
  // S0 of a kept echo is positive and below 2^25, the top bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  s0_t                         s0_21_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    NUM_W-1:0] scaled22_r;
  logic        [    DEN_W-1:0] den22_r;
  logic                        neg22_r;
  logic        [    NUM_W-1:0] num23_r;
  logic        [    DEN_W-1:0] den23_r;
  logic                        neg23_r;

  // a divisor of 2^22 or more is shifted into 22 bits together with the numerator
  logic        [S0_USED_W-1:0] s0_used21;
  logic        [          1:0] s0_shift21;

  assign s0_used21 = S0_USED_W'(unsigned'(s0_21_r));

  always_comb begin
    s0_shift21 = '0;
    for (int k = 1; k <= S0_USED_W - DEN_W; k++) begin
      if (s0_used21[DEN_W-1+k]) begin
        s0_shift21 = 2'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    moment19_r <= (S1_W'(d_dly_r[SUM_DELAY-1]) <<< 12) + $signed(
        {{(S1_W - R_W - 7) {1'b0}}, r18_r, 7'b0}
    );
    s0_19_r <= s0_dly_r[SUM_DELAY-1];
    bm19_r <= bg_moment_dly_r[BM_DELAY-1];
    s1x2_20_r <= moment19_r - S1_W'(bm19_r);
    s0_20_r <= s0_19_r;
    abs21_r <= s1x2_20_r < 0 ? -s1x2_20_r : s1x2_20_r;
    neg21_r <= s1x2_20_r < 0;
    s0_21_r <= s0_20_r;
    scaled22_r <= NUM_W'({abs21_r, 3'b0}) >> s0_shift21;
    den22_r <= DEN_W'(s0_used21 >> s0_shift21);
    neg22_r <= neg21_r;
    num23_r <= scaled22_r + NUM_W'(den22_r >> 1);
    den23_r <= den22_r;
    neg23_r <= neg22_r;
  end

  // item fields up to the divider
  for (genvar s = 2; s <= DIV_STAGE; s++) begin : g_carry
    if (s == 6) begin : g_sig
      always_ff @(posedge i_clk) begin
        carry_r[s]      <= carry_r[s-1];
        carry_r[s].drop <= carry_r[s-1].item.has_echo && s0_sum_le0;
        carry_r[s].sig  <= s0_sig;
      end
    end else if (s == 14) begin : g_width
      always_ff @(posedge i_clk) begin
        carry_r[s]       <= carry_r[s-1];
        carry_r[s].width <= width_sum;
      end
    end else begin : g_plain
      always_ff @(posedge i_clk) begin
        carry_r[s] <= carry_r[s-1];
      end
    end
  end

  // centroid division
  logic                div_valid;
  logic [   NUM_W-1:0] div_quo;
  // the remainder is not needed, halves are rounded in the numerator
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   DEN_W-1:0] div_rem;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_BITS-1:0] div_tag;
  logic                div_zero;
  tag_t                tag_in;
  tag_t                tag_out;

  assign tag_in  = '{carry: carry_r[DIV_STAGE], neg: neg23_r};
  assign tag_out = tag_t'(div_tag);

  lrp_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .TAG_W(TAG_BITS)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[DIV_STAGE]),
      .i_num  (num23_r),
      .i_den  (den23_r),
      .i_tag  (tag_in),
      .o_valid(div_valid),
      .o_quo  (div_quo),
      .o_rem  (div_rem),
      .o_tag  (div_tag),
      .o_div0 (div_zero)
  );

  // offset saturated, signed
  logic                     out1_valid_r;
  carry_t                   out1_carry_r;
  logic signed [QSAT_W-1:0] offset1_r;
  logic        [QSAT_W-2:0] quo_sat;

  assign quo_sat = (|div_quo[NUM_W-1:QSAT_W-1]) ? {1'b1, {(QSAT_W - 2) {1'b0}}} : div_quo[QSAT_W-2:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out1_valid_r <= 1'b0;
    end else begin
      out1_valid_r <= div_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out1_carry_r <= tag_out.carry;
    offset1_r    <= tag_out.neg ? -$signed({1'b0, quo_sat}) : $signed({1'b0, quo_sat});
  end

  // time before clamping
  logic                  out2_valid_r;
  carry_t                out2_carry_r;
  logic signed [T_W-1:0] time2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out2_valid_r <= 1'b0;
    end else begin
      out2_valid_r <= out1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out2_carry_r <= out1_carry_r;
    time2_r      <= $signed({4'b0, out1_carry_r.item.pos, 9'b0}) + T_W'(offset1_r);
  end

  // clamp and output
  logic [TIME_W-1:0] time_clamped;
  logic              has_time;

  assign has_time = out2_carry_r.item.has_echo && !out2_carry_r.drop;

  always_comb begin
    if (time2_r < 0) begin
      time_clamped = '0;
    end else if (time2_r > T_W'(2 ** TIME_W - 1)) begin
      time_clamped = '1;
    end else begin
      time_clamped = TIME_W'(time2_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= out2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_meas.ctx      <= out2_carry_r.item.ctx;
    o_meas.chan     <= out2_carry_r.item.chan;
    o_meas.last     <= out2_carry_r.item.last;
    o_meas.has_echo <= out2_carry_r.item.has_echo;
    o_meas.dropped  <= out2_carry_r.drop;
    o_meas.flags    <= out2_carry_r.item.flags;
    o_meas.bsum     <= out2_carry_r.item.bsum;
    o_meas.time16   <= has_time ? time_clamped : '0;
    o_meas.sig      <= has_time ? out2_carry_r.sig : '0;
    o_meas.width    <= has_time ? out2_carry_r.width : '0;
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_cand_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_cand));

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_ctx[i_cand.ctx].cfg.window != 2'd0);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  a_no_div0_on_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_valid && tag_out.carry.item.has_echo && !tag_out.carry.drop |-> !div_zero);

  a_edge_fraction_below_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |->
      num_right4_r < den_right4_r && num_left4_r < den_left4_r);
`endif

endmodule
