module lrp_interp_sums
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // window of stage 3
    input  logic                                 i_valid,
    input  logic        [  BSUM_W-1:0]           i_bsum,
    input  value_t                               i_value   [WIN_BINS],
    input  logic        [WIN_BINS-1:0][CF_W-1:0] i_cused,
    input  logic        [WIN_BINS-1:0][CF_W-1:0] i_operand,
    input  logic        [WIN_BINS-1:0][    15:0] i_mean_num,
    input  logic        [WIN_BINS-1:0][    15:0] i_mean_den,
    input  logic signed [         3:0]           i_dsum,
    input  logic        [         2:0]           i_count,
    // sums and signal of stage 21
    output logic                                 o_valid,
    output s1_t                                  o_s1x2,
    output s0_t                                  o_s0,
    output logic                                 o_s0_le0,
    output logic        [   SIG_W-1:0]           o_sig
);

  localparam int IN_STAGE = 3;
  localparam int S0_STAGE = 7;
  localparam int MOMENT_STAGE = 10;
  localparam int EARLY_STAGE = 11;
  localparam int LATE_STAGE = 17;
  localparam int V_LO = 12;
  localparam int V_HI = V_W - V_LO;
  localparam int HALF = 16;
  localparam int LO_W = HALF + 4;
  localparam int HI_W = 18;

  // a sum kept as hi * 2^16 + lo, with the two parts added apart until the last stage
  typedef struct packed {
    logic signed [HI_W-1:0] hi;
    logic [LO_W-1:0]        lo;
  } part_t;

  function automatic part_t part_add(part_t a, part_t b);
    part_t sum;
    sum.hi = a.hi + b.hi;
    sum.lo = a.lo + b.lo;
    return sum;
  endfunction

  logic [SUM_STAGE:IN_STAGE+1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SUM_STAGE-1:IN_STAGE+1], i_valid};
    end
  end

  // stages 4 to 7: S0 over both halves of the values
  logic        [     3:0][  V_LO:0] s0_l4_r;
  logic signed [  V_HI:0]           s0_h4_r [4];
  logic        [     1:0][V_LO+1:0] s0_l5_r;
  logic signed [V_HI+1:0]           s0_h5_r [2];
  logic        [V_LO+2:0]           s0_l6_r;
  logic signed [V_HI+2:0]           s0_h6_r;
  s0_t                              s0_7_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 3; j++) begin
      s0_l4_r[j] <= (V_LO + 1)'(i_value[2*j][V_LO-1:0]) + (V_LO + 1)'(i_value[2*j+1][V_LO-1:0]);
      s0_h4_r[j] <= (V_HI + 1)'(i_value[2*j] >>> V_LO) + (V_HI + 1)'(i_value[2*j+1] >>> V_LO);
    end
    s0_l4_r[3] <= (V_LO + 1)'(i_value[6][V_LO-1:0]);
    s0_h4_r[3] <= (V_HI + 1)'(i_value[6] >>> V_LO);

    for (int j = 0; j < 2; j++) begin
      s0_l5_r[j] <= (V_LO + 2)'(s0_l4_r[2*j]) + (V_LO + 2)'(s0_l4_r[2*j+1]);
      s0_h5_r[j] <= (V_HI + 2)'(s0_h4_r[2*j]) + (V_HI + 2)'(s0_h4_r[2*j+1]);
    end

    s0_l6_r <= (V_LO + 3)'(s0_l5_r[0]) + (V_LO + 3)'(s0_l5_r[1]);
    s0_h6_r <= (V_HI + 3)'(s0_h5_r[0]) + (V_HI + 3)'(s0_h5_r[1]);

    s0_7_r  <= {s0_h6_r + (V_HI + 3)'(s0_l6_r[V_LO+2:V_LO]), s0_l6_r[V_LO-1:0]};
  end

  // S0 waits for the first moment
  localparam int S0_DELAY = SUM_STAGE - 1 - S0_STAGE;

  s0_t s0_dly_r[S0_DELAY];
  s0_t s0_last;

  always_ff @(posedge i_clk) begin
    s0_dly_r[0] <= s0_7_r;
    for (int i = 1; i < S0_DELAY; i++) begin
      s0_dly_r[i] <= s0_dly_r[i-1];
    end
  end

  assign s0_last = s0_dly_r[S0_DELAY-1];

  // moment without the residual term
  logic moment_valid;
  s1_t  moment;

  lrp_interp_moment u_moment (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_bsum  (i_bsum),
      .i_cused (i_cused),
      .i_dsum  (i_dsum),
      .i_count (i_count),
      .o_valid (moment_valid),
      .o_moment(moment)
  );

  // residual term of each bin
  logic [WIN_BINS-1:0]              mean_valid;
  logic [WIN_BINS-1:0][EARLY_W-1:0] early;
  logic [WIN_BINS-1:0][ LATE_W-1:0] late;

  for (genvar i = 0; i < WIN_BINS; i++) begin : g_mean
    lrp_interp_mean u_mean (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (i_valid),
        .i_num    (i_mean_num[i]),
        .i_den    (i_mean_den[i]),
        .i_operand(i_operand[i]),
        .o_early  (early[i]),
        .o_valid  (mean_valid[i]),
        .o_late   (late[i])
    );
  end

  // the moment waits for the early residual parts; its low three bits stay out of the sums,
  // so the tree adds R + floor(moment / 8) and S1x2 = 8 (R + floor(moment / 8)) + moment[2:0]
  localparam int MOMENT_DELAY = EARLY_STAGE - MOMENT_STAGE;
  localparam int LOW_DELAY = SUM_STAGE - 1 - EARLY_STAGE;

  s1_t        moment_dly_r[MOMENT_DELAY];
  logic [2:0] moment_low_r[   LOW_DELAY];

  always_ff @(posedge i_clk) begin
    moment_dly_r[0] <= moment;
    for (int i = 1; i < MOMENT_DELAY; i++) begin
      moment_dly_r[i] <= moment_dly_r[i-1];
    end
    moment_low_r[0] <= moment_dly_r[MOMENT_DELAY-1][2:0];
    for (int i = 1; i < LOW_DELAY; i++) begin
      moment_low_r[i] <= moment_low_r[i-1];
    end
  end

  // stages 12 to 14: early residual parts and the moment
  part_t early_part[WIN_BINS+1];
  part_t early12_r[4];
  part_t early13_r[2];
  part_t early14_r;

  always_comb begin
    for (int i = 0; i < WIN_BINS; i++) begin
      early_part[i].hi = HI_W'(early[i][EARLY_W-1:HALF]);
      early_part[i].lo = LO_W'(early[i][HALF-1:0]);
    end
    early_part[WIN_BINS].hi = HI_W'(moment_dly_r[MOMENT_DELAY-1] >>> (HALF + 3));
    early_part[WIN_BINS].lo = LO_W'(moment_dly_r[MOMENT_DELAY-1][HALF+2:3]);
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 4; j++) begin
      early12_r[j] <= part_add(early_part[2*j], early_part[2*j+1]);
    end
    for (int j = 0; j < 2; j++) begin
      early13_r[j] <= part_add(early12_r[2*j], early12_r[2*j+1]);
    end
    early14_r <= part_add(early13_r[0], early13_r[1]);
  end

  // the early sum waits for the late residual parts
  localparam int EARLY_DELAY = LATE_STAGE - EARLY_STAGE - 3;

  part_t early_dly_r[EARLY_DELAY];

  always_ff @(posedge i_clk) begin
    early_dly_r[0] <= early14_r;
    for (int i = 1; i < EARLY_DELAY; i++) begin
      early_dly_r[i] <= early_dly_r[i-1];
    end
  end

  // stages 18 to 20: late residual parts and the early sum
  part_t late_part[WIN_BINS+1];
  part_t late18_r[4];
  part_t late19_r[2];
  part_t late20_r;

  always_comb begin
    for (int i = 0; i < WIN_BINS; i++) begin
      late_part[i].hi = HI_W'(late[i][LATE_W-1:HALF]);
      late_part[i].lo = LO_W'(late[i][HALF-1:0]);
    end
    late_part[WIN_BINS] = early_dly_r[EARLY_DELAY-1];
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 4; j++) begin
      late18_r[j] <= part_add(late_part[2*j], late_part[2*j+1]);
    end
    for (int j = 0; j < 2; j++) begin
      late19_r[j] <= part_add(late18_r[2*j], late18_r[2*j+1]);
    end
    late20_r <= part_add(late19_r[0], late19_r[1]);
  end

  // stage 21: both parts joined, S0 and the signal count
  logic [S1_W-HALF-4:0] upper;

  assign upper = (S1_W - HALF - 3)'(late20_r.hi + HI_W'(late20_r.lo[LO_W-1:HALF]));

  always_ff @(posedge i_clk) begin
    o_s1x2 <= {upper, late20_r.lo[HALF-1:0], moment_low_r[LOW_DELAY-1]};
    o_s0 <= s0_last;
    o_s0_le0 <= s0_last <= 0;
    o_sig    <= s0_last <= 0 ? '0 : s0_last[S0_W-1:10] > (S0_W - 10)'(16'hffff) ? 16'hffff : SIG_W'(s0_last[S0_W-1:10]);
  end

  assign o_valid = valid_r[SUM_STAGE];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  // the moment and the residual terms reach the sums at their own stages
  a_moment_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) moment_valid == valid_r[MOMENT_STAGE]);

  a_mean_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      mean_valid == {WIN_BINS{valid_r[LATE_STAGE]}});

`endif

endmodule
