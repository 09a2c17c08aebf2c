module lrp_interp_sums
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // window of stage 2
    input  logic                                 i_valid,
    input  logic        [  BSUM_W-1:0]           i_bsum,
    input  value_t                               i_value   [WIN_BINS],
    input  logic        [WIN_BINS-1:0][CF_W-1:0] i_cused,
    input  logic        [WIN_BINS-1:0][CF_W-1:0] i_operand,
    input  logic        [WIN_BINS-1:0][    15:0] i_mean_num,
    input  logic        [WIN_BINS-1:0][    15:0] i_mean_den,
    input  logic signed [         3:0]           i_dsum,
    input  logic        [         2:0]           i_count,
    // signal of stage 5
    output logic                                 o_s0_le0,
    output logic        [   SIG_W-1:0]           o_sig,
    // sums of stage 20
    output logic                                 o_valid,
    output s1_t                                  o_s1x2,
    output s0_t                                  o_s0
);

  localparam int E_W = CF_W + 1;
  localparam int D_W = 24;
  localparam int BM_W = 32;
  localparam int MEAN_BITS = 11;
  localparam int RQ_W = 25;
  localparam int R_W = 28;

  localparam int SUM_STAGE = 20;

  typedef logic signed [E_W-1:0] diff_t;
  typedef logic signed [D_W-1:0] d_t;
  typedef logic signed [BM_W-1:0] bm_t;

  logic [SUM_STAGE:3] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SUM_STAGE-1:3], i_valid};
    end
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
        .i_num(i_mean_num[i]),
        .i_den(i_mean_den[i]),
        .o_quo(mean13[i])
    );
  end

  // stage 2: background moment, centre-weighted sum, weight pairs
  logic [BSUM_W+1:0] bg_dlo2;
  logic signed [BSUM_W+1:0] bg_dhi2;
  logic [BSUM_W+1:0] bg_clo2;
  logic [BSUM_W-1:0] bg_chi2;
  diff_t diff2[3];
  s0_t s0_pair2[4];

  // B * M = 64 B sum(d) + 31 B n, each product taken two bits of sum(d) or n at a time
  always_comb begin
    logic [BSUM_W+1:0] bsum;

    bsum    = (BSUM_W + 2)'(i_bsum);
    bg_dlo2 = (i_dsum[1] ? bsum << 1 : '0) + (i_dsum[0] ? bsum : '0);
    bg_dhi2 = $signed(i_dsum[2] ? bsum : '0) - $signed(i_dsum[3] ? bsum << 1 : '0);
    bg_clo2 = (i_count[1] ? bsum << 1 : '0) + (i_count[0] ? bsum : '0);
    bg_chi2 = i_count[2] ? i_bsum : '0;
  end

  always_comb begin
    for (int k = 1; k <= 3; k++) begin
      diff2[k-1] = $signed({1'b0, i_cused[3+k]}) - $signed({1'b0, i_cused[3-k]});
    end
    s0_pair2[0] = S0_W'(i_value[0]) + S0_W'(i_value[1]);
    s0_pair2[1] = S0_W'(i_value[2]) + S0_W'(i_value[3]);
    s0_pair2[2] = S0_W'(i_value[4]) + S0_W'(i_value[5]);
    s0_pair2[3] = S0_W'(i_value[6]);
  end

  // stage 3
  logic [BSUM_W+1:0] bg_dlo3_r;
  logic signed [BSUM_W+1:0] bg_dhi3_r;
  logic [BSUM_W+1:0] bg_clo3_r;
  logic [BSUM_W-1:0] bg_chi3_r;
  diff_t diff3_r[3];
  s0_t s0_pair3_r[4];

  always_ff @(posedge i_clk) begin
    bg_dlo3_r  <= bg_dlo2;
    bg_dhi3_r  <= bg_dhi2;
    bg_clo3_r  <= bg_clo2;
    bg_chi3_r  <= bg_chi2;
    diff3_r    <= diff2;
    s0_pair3_r <= s0_pair2;
  end

  // stage 3: partial sums
  d_t  d_part3 [2];
  s0_t s0_quad3[2];

  assign d_part3[0]  = D_W'(diff3_r[0]) + (D_W'(diff3_r[1]) <<< 1);
  assign d_part3[1]  = D_W'(diff3_r[2]) + (D_W'(diff3_r[2]) <<< 1);
  assign s0_quad3[0] = s0_pair3_r[0] + s0_pair3_r[1];
  assign s0_quad3[1] = s0_pair3_r[2] + s0_pair3_r[3];

  // stage 4
  logic signed [BSUM_W+3:0] bg_dsum4_r;
  logic        [BSUM_W+2:0] bg_count4_r;
  d_t                       d_part4_r   [2];
  s0_t                      s0_quad4_r  [2];

  always_ff @(posedge i_clk) begin
    bg_dsum4_r  <= $signed((BSUM_W + 4)'(bg_dlo3_r)) + ((BSUM_W + 4)'(bg_dhi3_r) <<< 2);
    bg_count4_r <= (BSUM_W + 3)'(bg_clo3_r) + ((BSUM_W + 3)'(bg_chi3_r) << 2);
    d_part4_r   <= d_part3;
    s0_quad4_r  <= s0_quad3;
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

  always_ff @(posedge i_clk) begin
    s0_5_r       <= s0_sum4;
    d_5_r        <= d_sum4;
    bg_part5_r   <= (BM_W'(bg_dsum4_r) <<< 6) - BM_W'(bg_count4_r);
    bg_count5_r  <= bg_count4_r;
    bg_moment6_r <= bg_part5_r + (BM_W'(bg_count5_r) << 5);
  end

  assign o_s0_le0 = s0_5_r <= 0;
  assign o_sig = o_s0_le0 ? '0 : s0_5_r[S0_W-1:10] > (S0_W - 10)'(16'hffff) ? 16'hffff : SIG_W'(s0_5_r[S0_W-1:10]);

  // moment without the residual term, 256 D - B * M
  s1_t moment7_r;
  d_t  d6_r;

  always_ff @(posedge i_clk) begin
    d6_r      <= d_5_r;
    moment7_r <= (S1_W'(d6_r) <<< 8) - S1_W'(bg_moment6_r);
  end

  // S0 and the moment wait for the residual sum
  localparam int S0_DELAY = SUM_STAGE - 6;
  localparam int MOMENT_DELAY = SUM_STAGE - 8;

  s0_t s0_dly_r    [    S0_DELAY];
  s1_t moment_dly_r[MOMENT_DELAY];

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
  localparam int RES_DELAY = MEAN_BITS;

  logic [RES_DELAY-1:0][WIN_BINS-1:0][CF_W-1:0] operand_dly_r;

  always_ff @(posedge i_clk) begin
    operand_dly_r <= {operand_dly_r[RES_DELAY-2:0], i_operand};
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

  // stage 20: first moment
  always_ff @(posedge i_clk) begin
    o_s1x2 <= moment_dly_r[MOMENT_DELAY-1] + $signed({{(S1_W - R_W - 3) {1'b0}}, r19_r, 3'b0});
    o_s0   <= s0_dly_r[S0_DELAY-1];
  end

  assign o_valid = valid_r[SUM_STAGE];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  // each mean residual divider returns a fraction below one
  for (genvar i = 0; i < WIN_BINS; i++) begin : g_mean_check
    a_mean_below_one :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        i_valid |-> i_mean_num[i] < i_mean_den[i]);
  end
`endif

endmodule
