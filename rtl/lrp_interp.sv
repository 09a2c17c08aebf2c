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
  localparam int E_W = CF_W + 1;
  localparam int D_W = 24;
  localparam int BM_W = 32;
  localparam int MEAN_BITS = 11;
  localparam int RQ_W = 25;
  localparam int R_W = 28;
  localparam int S1_W = 35;
  localparam int NUM_W = 37;
  localparam int DEN_W = 22;
  localparam int S0_USED_W = 25;
  localparam int QSAT_W = 23;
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
    logic [TBIN_W-1:0] pos;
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
  logic [WIN_BINS-1:0][  CF_W-1:0] wc1_r;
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
  logic        [WIN_BINS-1:0]           used1;
  value_t                               value1    [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused1;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand1;
  logic        [WIN_BINS-1:0][    15:0] mean_num1;
  logic        [WIN_BINS-1:0][    15:0] mean_den1;
  logic signed [         3:0]           dsum1;
  logic        [         2:0]           count1;

  always_comb begin
    dsum1  = '0;
    count1 = '0;
    for (int i = 0; i < WIN_BINS; i++) begin
      used1[i] = wvalid1_r[i] && (i >= 3 - int'(window1_r)) && (i <= 3 + int'(window1_r));
      value1[i] = used1[i] ?
          $signed({2'b00, wc1_r[i], 2'b0}) - $signed({2'b00, carry_r[1].item.bsum}) : '0;
      cused1[i] = used1[i] ? wc1_r[i] : '0;
      if (!fp1_r) begin
        operand1[i]  = used1[i] ? CF_W'({wr1_r[i], 4'b0}) : '0;
        mean_num1[i] = 16'd1;
        mean_den1[i] = 16'd2;
      end else if (!used1[i] || wh1_r[i] == '0) begin
        operand1[i]  = cused1[i];
        mean_num1[i] = '0;
        mean_den1[i] = 16'd1;
      end else if ({1'b0, wr1_r[i]} >= {1'b0, wh1_r[i], 5'b0}) begin
        operand1[i]  = cused1[i];
        mean_num1[i] = 16'd2047;
        mean_den1[i] = 16'd2048;
      end else begin
        operand1[i]  = cused1[i];
        mean_num1[i] = 16'(wr1_r[i]);
        mean_den1[i] = {1'b0, wh1_r[i], 5'b0};
      end
      if (used1[i]) begin
        dsum1  = dsum1 + 4'(i - 3);
        count1 = count1 + 1'b1;
      end
    end
  end

  // stage 2
  logic        [WIN_BINS-1:0]           used2_r;
  value_t                               value2_r    [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused2_r;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand2_r;
  logic        [WIN_BINS-1:0][    15:0] mean_num2_r;
  logic        [WIN_BINS-1:0][    15:0] mean_den2_r;
  logic signed [         3:0]           dsum2_r;
  logic        [         2:0]           count2_r;
  logic        [         1:0]           window2_r;

  always_ff @(posedge i_clk) begin
    used2_r     <= used1;
    value2_r    <= value1;
    cused2_r    <= cused1;
    operand2_r  <= operand1;
    mean_num2_r <= mean_num1;
    mean_den2_r <= mean_den1;
    dsum2_r     <= dsum1;
    count2_r    <= count1;
    window2_r   <= window1_r;
  end

  // mean residual per bin
  // MULTI_EVENT divides 1 by 2, so the product below scales its operand 16 r by 1024 / 64
  logic [WIN_BINS-1:0][MEAN_BITS-1:0] mean13;

  for (genvar i = 0; i < WIN_BINS; i++) begin : g_mean
    lrp_interp_frac #(
        .WIDTH    (16),
        .FRAC_BITS(MEAN_BITS)
    ) u_mean (
        .i_clk(i_clk),
        .i_num(mean_num2_r[i]),
        .i_den(mean_den2_r[i]),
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
        end
      end
      if (!found_l && k <= int'(window2_r)) begin
        if (!used2_r[3-k]) begin
          found_l    = 1'b1;
          edge_left2 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(value2_r[3-k]) < centre) begin
          found_l    = 1'b1;
          edge_left2 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
        end
      end
    end
  end

  // stage 3
  logic        [BSUM_W+1:0] bg_dlo3_r;
  logic signed [BSUM_W+1:0] bg_dhi3_r;
  logic        [BSUM_W+1:0] bg_clo3_r;
  logic        [BSUM_W-1:0] bg_chi3_r;
  diff_t                    diff3_r       [       3];
  s0_t                      s0_pair3_r    [       4];
  edge_t                    edge_right3_r;
  edge_t                    edge_left3_r;
  value_t                   value3_r      [WIN_BINS];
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
    value3_r      <= value2_r;
    peak_ok3_r    <= peak_ok2;
  end

  // stage 3: partial sums and edge fractions
  d_t                     d_part3    [2];
  s0_t                    s0_quad3   [2];
  logic [2:0][FRAC_W-1:0] num_right3;
  logic [2:0][FRAC_W-1:0] den_right3;
  logic [2:0][FRAC_W-1:0] num_left3;
  logic [2:0][FRAC_W-1:0] den_left3;

  assign d_part3[0]  = D_W'(diff3_r[0]) + (D_W'(diff3_r[1]) <<< 1);
  assign d_part3[1]  = D_W'(diff3_r[2]) + (D_W'(diff3_r[2]) <<< 1);
  assign s0_quad3[0] = s0_pair3_r[0] + s0_pair3_r[1];
  assign s0_quad3[1] = s0_pair3_r[2] + s0_pair3_r[3];

  // one fraction per crossing position, the edge search picks one a stage later
  always_comb begin
    for (int k = 1; k <= 3; k++) begin
      num_right3[k-1] = (FRAC_W'(value3_r[3+k-1]) <<< 1) - FRAC_W'(value3_r[3]);
      den_right3[k-1] = (FRAC_W'(value3_r[3+k-1]) - FRAC_W'(value3_r[3+k])) <<< 1;
      num_left3[k-1]  = (FRAC_W'(value3_r[3-k+1]) <<< 1) - FRAC_W'(value3_r[3]);
      den_left3[k-1]  = (FRAC_W'(value3_r[3-k+1]) - FRAC_W'(value3_r[3-k])) <<< 1;
    end
  end

  logic cross_right3;
  logic cross_left3;

  assign cross_right3 = peak_ok3_r && edge_right3_r.kind == EDGE_CROSS;
  assign cross_left3  = peak_ok3_r && edge_left3_r.kind == EDGE_CROSS;

  // stage 4
  logic signed [BSUM_W+3:0]             bg_dsum4_r;
  logic        [BSUM_W+2:0]             bg_count4_r;
  d_t                                   d_part4_r     [2];
  s0_t                                  s0_quad4_r    [2];
  logic        [       2:0][FRAC_W-1:0] num_right4_r;
  logic        [       2:0][FRAC_W-1:0] den_right4_r;
  logic        [       2:0][FRAC_W-1:0] num_left4_r;
  logic        [       2:0][FRAC_W-1:0] den_left4_r;
  logic        [       2:0]             pick_right4_r;
  logic        [       2:0]             pick_left4_r;

  always_ff @(posedge i_clk) begin
    bg_dsum4_r   <= $signed((BSUM_W + 4)'(bg_dlo3_r)) + ((BSUM_W + 4)'(bg_dhi3_r) <<< 2);
    bg_count4_r  <= (BSUM_W + 3)'(bg_clo3_r) + ((BSUM_W + 3)'(bg_chi3_r) << 2);
    d_part4_r    <= d_part3;
    s0_quad4_r   <= s0_quad3;
    num_right4_r <= num_right3;
    den_right4_r <= den_right3;
    num_left4_r  <= num_left3;
    den_left4_r  <= den_left3;
    for (int k = 0; k < 3; k++) begin
      pick_right4_r[k] <= cross_right3 && edge_right3_r.inner == 2'(k);
      pick_left4_r[k]  <= cross_left3 && edge_left3_r.inner == 2'(k);
    end
  end

  // stage 5: fraction operands of the crossing, 0 / 1 without one
  logic [FRAC_W-1:0] num_right5;
  logic [FRAC_W-1:0] den_right5;
  logic [FRAC_W-1:0] num_left5;
  logic [FRAC_W-1:0] den_left5;
  logic [FRAC_W-1:0] num_right5_r;
  logic [FRAC_W-1:0] den_right5_r;
  logic [FRAC_W-1:0] num_left5_r;
  logic [FRAC_W-1:0] den_left5_r;

  always_comb begin
    num_right5 = '0;
    den_right5 = (|pick_right4_r) ? '0 : FRAC_W'(1);
    num_left5  = '0;
    den_left5  = (|pick_left4_r) ? '0 : FRAC_W'(1);
    for (int k = 0; k < 3; k++) begin
      num_right5 = num_right5 | (pick_right4_r[k] ? num_right4_r[k] : '0);
      den_right5 = den_right5 | (pick_right4_r[k] ? den_right4_r[k] : '0);
      num_left5  = num_left5 | (pick_left4_r[k] ? num_left4_r[k] : '0);
      den_left5  = den_left5 | (pick_left4_r[k] ? den_left4_r[k] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    num_right5_r <= num_right5;
    den_right5_r <= den_right5;
    num_left5_r  <= num_left5;
    den_left5_r  <= den_left5;
  end

  // edge fractions, 1/512 bin
  logic [EDGE_BITS-1:0] frac_right14;
  logic [EDGE_BITS-1:0] frac_left14;

  lrp_interp_frac #(
      .WIDTH    (FRAC_W),
      .FRAC_BITS(EDGE_BITS)
  ) u_frac_right (
      .i_clk(i_clk),
      .i_num(num_right5_r),
      .i_den(den_right5_r),
      .o_quo(frac_right14)
  );

  lrp_interp_frac #(
      .WIDTH    (FRAC_W),
      .FRAC_BITS(EDGE_BITS)
  ) u_frac_left (
      .i_clk(i_clk),
      .i_num(num_left5_r),
      .i_den(den_left5_r),
      .o_quo(frac_left14)
  );

  // edge kinds and peak check wait for the fractions
  localparam int EDGE_DELAY = 5 + EDGE_LAT - 3;

  logic  [EDGE_DELAY-1:0] peak_ok_dly_r;
  edge_t [EDGE_DELAY-1:0] edge_right_dly_r;
  edge_t [EDGE_DELAY-1:0] edge_left_dly_r;

  always_ff @(posedge i_clk) begin
    peak_ok_dly_r    <= {peak_ok_dly_r[EDGE_DELAY-2:0], peak_ok3_r};
    edge_right_dly_r <= {edge_right_dly_r[EDGE_DELAY-2:0], edge_right3_r};
    edge_left_dly_r  <= {edge_left_dly_r[EDGE_DELAY-2:0], edge_left3_r};
  end

  // stage 14: width
  logic  [WIDTH_W-1:0] width_sum;
  edge_t               edge_right14;
  edge_t               edge_left14;
  logic                peak_ok14;

  assign edge_right14 = edge_right_dly_r[EDGE_DELAY-1];
  assign edge_left14  = edge_left_dly_r[EDGE_DELAY-1];
  assign peak_ok14    = peak_ok_dly_r[EDGE_DELAY-1];

  always_comb begin
    width_sum = '0;
    if (peak_ok14) begin
      width_sum = (WIDTH_W'(edge_right14.inner) + WIDTH_W'(edge_left14.inner)) << EDGE_BITS;
      if (edge_right14.kind == EDGE_CROSS) begin
        width_sum = width_sum + WIDTH_W'(frac_right14);
      end
      if (edge_left14.kind == EDGE_CROSS) begin
        width_sum = width_sum + WIDTH_W'(frac_left14);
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

  // moment without the residual term, 256 D - B * M
  logic signed [S1_W-1:0] moment7_r;
  d_t                     d6_r;

  always_ff @(posedge i_clk) begin
    d6_r      <= d_5_r;
    moment7_r <= (S1_W'(d6_r) <<< 8) - S1_W'(bg_moment6_r);
  end

  // S0 and the moment wait for the residual sum
  localparam int SUM_STAGE = 19;
  localparam int S0_DELAY = SUM_STAGE - 5;
  localparam int MOMENT_DELAY = SUM_STAGE - 7;

  s0_t                    s0_dly_r    [    S0_DELAY];
  logic signed [S1_W-1:0] moment_dly_r[MOMENT_DELAY];

  always_ff @(posedge i_clk) begin
    s0_dly_r[0]     <= s0_5_r;
    moment_dly_r[0] <= moment7_r;
    for (int i = 1; i < S0_DELAY; i++) begin
      s0_dly_r[i] <= s0_dly_r[i-1];
    end
    for (int i = 1; i < MOMENT_DELAY; i++) begin
      moment_dly_r[i] <= moment_dly_r[i-1];
    end
  end

  // residual operands wait for the mean residual
  localparam int RES_DELAY = RES_LAT;

  logic [RES_DELAY-1:0][WIN_BINS-1:0][CF_W-1:0] operand_dly_r;

  always_ff @(posedge i_clk) begin
    operand_dly_r <= {operand_dly_r[RES_DELAY-2:0], operand2_r};
  end

  // stages 14 to 16: residual product floor(m * X / 64) from four slices per bin
  // with m = 64 m_hi + m_lo and X = 1024 X_hi + X_lo it is
  // 1024 m_hi X_hi + m_hi X_lo + 16 m_lo X_hi + floor(m_lo X_lo / 64)
  localparam int MEAN_LO = 6;
  localparam int MEAN_HI = MEAN_BITS - MEAN_LO;
  localparam int OP_LO = CF_W / 2;
  localparam int OP_HI = CF_W - OP_LO;
  localparam int PAIR_W = CF_W + 1;

  logic [WIN_BINS-1:0][MEAN_HI+OP_HI-1:0] hi_hi14_r;
  logic [WIN_BINS-1:0][MEAN_HI+OP_LO-1:0] hi_lo14_r;
  logic [WIN_BINS-1:0][MEAN_LO+OP_HI-1:0] lo_hi14_r;
  logic [WIN_BINS-1:0][MEAN_LO+OP_LO-1:0] lo_lo14_r;
  logic [WIN_BINS-1:0][         RQ_W-1:0] upper15_r;
  logic [WIN_BINS-1:0][       PAIR_W-1:0] lower15_r;
  logic [WIN_BINS-1:0][         RQ_W-1:0] rq16_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WIN_BINS; i++) begin
      logic [CF_W-1:0] operand;
      operand = operand_dly_r[RES_DELAY-1][i];
      hi_hi14_r[i] <= mean13[i][MEAN_BITS-1:MEAN_LO] * operand[CF_W-1:OP_LO];
      hi_lo14_r[i] <= mean13[i][MEAN_BITS-1:MEAN_LO] * operand[OP_LO-1:0];
      lo_hi14_r[i] <= mean13[i][MEAN_LO-1:0] * operand[CF_W-1:OP_LO];
      lo_lo14_r[i] <= mean13[i][MEAN_LO-1:0] * operand[OP_LO-1:0];
      upper15_r[i] <= (RQ_W'(hi_hi14_r[i]) << OP_LO) + RQ_W'(hi_lo14_r[i]);
      lower15_r[i] <= (PAIR_W'(lo_hi14_r[i]) << (OP_LO - MEAN_LO)) + PAIR_W'(lo_lo14_r[i] >> MEAN_LO);
      rq16_r[i] <= upper15_r[i] + RQ_W'(lower15_r[i]);
    end
  end

  // stages 17 to 19: residual adder tree
  logic [    3:0][R_W-1:0] rq17_r;
  logic [    1:0][R_W-1:0] rq18_r;
  logic [R_W-1:0]          r19_r;

  always_ff @(posedge i_clk) begin
    rq17_r[0] <= R_W'(rq16_r[0]) + R_W'(rq16_r[1]);
    rq17_r[1] <= R_W'(rq16_r[2]) + R_W'(rq16_r[3]);
    rq17_r[2] <= R_W'(rq16_r[4]) + R_W'(rq16_r[5]);
    rq17_r[3] <= R_W'(rq16_r[6]);
    rq18_r[0] <= rq17_r[0] + rq17_r[1];
    rq18_r[1] <= rq17_r[2] + rq17_r[3];
    r19_r     <= rq18_r[0] + rq18_r[1];
  end

  // stages 20 to 23: first moment, magnitude and divider operands
  // the rounding add into the numerator is split into parts of NUM_LO_W bits over stages 22 and 23
  localparam int NUM_LO_W = 11;
  localparam int NUM_HI_W = NUM_W - 2 * NUM_LO_W;

  logic signed [          S1_W-1:0] s1x2_20_r;
  logic        [          S1_W-1:0] abs21_r;
  logic                             neg21_r;
  // S0 of a kept echo is positive and below 2^25, the top bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  s0_t                              s0_20_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [               1:0] shift21_r;
  logic        [         DEN_W-1:0] den21_r;
  logic        [        NUM_LO_W:0] low22_r;
  logic        [      NUM_LO_W-1:0] mid22_r;
  logic        [DEN_W-NUM_LO_W-2:0] half_mid22_r;
  logic        [      NUM_HI_W-1:0] high22_r;
  logic        [      NUM_HI_W-1:0] high_next22_r;
  logic        [         DEN_W-1:0] den22_r;
  logic                             neg22_r;
  logic        [         NUM_W-1:0] num23_r;
  logic        [         DEN_W-1:0] den23_r;
  logic                             neg23_r;

  // a divisor of 2^22 or more is shifted into 22 bits together with the numerator
  logic        [     S0_USED_W-1:0] s0_used20;
  logic        [               1:0] s0_shift20;
  logic        [         NUM_W-1:0] scaled21;
  logic        [        NUM_LO_W:0] mid23;

  assign s0_used20 = S0_USED_W'(unsigned'(s0_20_r));
  assign scaled21  = NUM_W'({abs21_r, 3'b0}) >> shift21_r;

  always_comb begin
    s0_shift20 = '0;
    for (int k = 1; k <= S0_USED_W - DEN_W; k++) begin
      if (s0_used20[DEN_W-1+k]) begin
        s0_shift20 = 2'(k);
      end
    end
  end

  // numerator rounding: scaled plus half the divisor, added in three parts with the top one
  // selected from its two values by the carry
  assign mid23 = (NUM_LO_W + 1)'(mid22_r) + (NUM_LO_W + 1)'(half_mid22_r)
      + (NUM_LO_W + 1)'(low22_r[NUM_LO_W]);

  always_ff @(posedge i_clk) begin
    s1x2_20_r <= moment_dly_r[MOMENT_DELAY-1] + $signed({{(S1_W - R_W - 3) {1'b0}}, r19_r, 3'b0});
    s0_20_r <= s0_dly_r[S0_DELAY-1];
    abs21_r <= s1x2_20_r < 0 ? -s1x2_20_r : s1x2_20_r;
    neg21_r <= s1x2_20_r < 0;
    shift21_r <= s0_shift20;
    den21_r <= DEN_W'(s0_used20 >> s0_shift20);
    low22_r <= (NUM_LO_W + 1)'(scaled21[NUM_LO_W-1:0]) + (NUM_LO_W + 1)'(den21_r[NUM_LO_W:1]);
    mid22_r <= scaled21[2*NUM_LO_W-1:NUM_LO_W];
    half_mid22_r <= den21_r[DEN_W-1:NUM_LO_W+1];
    high22_r <= scaled21[NUM_W-1:2*NUM_LO_W];
    high_next22_r <= scaled21[NUM_W-1:2*NUM_LO_W] + 1'b1;
    den22_r <= den21_r;
    neg22_r <= neg21_r;
    num23_r <= {
      mid23[NUM_LO_W] ? high_next22_r : high22_r, mid23[NUM_LO_W-1:0], low22_r[NUM_LO_W-1:0]
    };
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
    end else if (s == 15) begin : g_width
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

  // offset, signed; a quotient of 2^21 or more is held at 2^21, which clamps the time in every point
  logic                     out1_valid_r;
  carry_t                   out1_carry_r;
  logic signed [QSAT_W-1:0] offset1_r;
  logic        [QSAT_W-2:0] quo_sat;

  assign quo_sat = (|div_quo[NUM_W-1:QSAT_W-2]) ? {1'b1, {(QSAT_W - 2) {1'b0}}} : {1'b0, div_quo[QSAT_W-3:0]};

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
    time2_r      <= $signed({3'b0, out1_carry_r.item.pos, 9'b0}) + offset1_r;
  end

  // clamp and output
  localparam logic [TIME_W-1:0] TIME_MAX = TIME_W'(2 ** (TIME_W - 1) - 1);
  localparam logic [TIME_W-1:0] ZOOM_TIME_MAX = TIME_W'(2 ** TIME_W - 1);

  logic [TIME_W-1:0] time_clamped;
  logic [TIME_W-1:0] time_max;
  logic              has_time;

  // the zoom bit is read as the item leaves, a context keeps it until its records are written
  assign time_max = i_ctx[out2_carry_r.item.ctx].cfg.zoom ? ZOOM_TIME_MAX : TIME_MAX;
  assign has_time = out2_carry_r.item.has_echo && !out2_carry_r.drop;

  always_comb begin
    if (time2_r < 0) begin
      time_clamped = '0;
    end else if (time2_r > $signed({2'b0, time_max})) begin
      time_clamped = time_max;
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
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_cand_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(i_cand));

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> i_ctx[i_cand.ctx].cfg.window != 2'd0);

  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> ##LATENCY o_valid);

  a_no_div0_on_kept :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      div_valid && tag_out.carry.item.has_echo && !tag_out.carry.drop |-> !div_zero);

  a_edge_fraction_below_one :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) valid_r[5] |->
      num_right5_r < den_right5_r && num_left5_r < den_left5_r);
`endif

endmodule
