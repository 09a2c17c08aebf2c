module lrp_interp_time
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_t       [CONTEXTS-1:0] i_ctx,
    // item and sums of stage 21
    input  logic                      i_valid,
    input  carry_t                    i_carry,
    input  s1_t                       i_s1x2,
    // S0 of a kept echo is positive and below 2^25, the top bits are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  s0_t                       i_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_valid,
    output echo_meas_t                o_meas
);

  localparam int NUM_W = 37;
  localparam int DEN_W = 22;
  localparam int QUO_W = 21;
  localparam int S0_USED_W = 25;
  localparam int QSAT_W = QUO_W + 2;
  localparam int T_W = 23;

  // the operands take four stages and the divider QUO_W; the quotient then waits so that
  // the item leaves after the unit's latency
  localparam int PREP_STAGES = 4;
  localparam int QUO_DELAY = LATENCY - SUM_STAGE - PREP_STAGES - QUO_W - 3;

  typedef struct packed {
    carry_t carry;
    logic   neg;
  } tag_t;

  localparam int TAG_BITS = $bits(tag_t);

  logic   [PREP_STAGES:1] valid_r;
  carry_t [PREP_STAGES:1] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PREP_STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r <= {carry_r[PREP_STAGES-1:1], i_carry};
  end

  // stage 22: sign and ones' complement of S1x2, divisor and its shift
  // a divisor of 2^22 or more is shifted into 22 bits together with the numerator
  logic [S0_USED_W-1:0] s0_used;
  logic [          1:0] s0_shift;
  logic                 neg22_r;
  logic [     S1_W-1:0] mag22_r;
  logic [          1:0] shift22_r;
  logic [    DEN_W-1:0] den22_r;

  assign s0_used = S0_USED_W'(unsigned'(i_s0));

  always_comb begin
    s0_shift = '0;
    for (int k = 1; k <= S0_USED_W - DEN_W; k++) begin
      if (s0_used[DEN_W-1+k]) begin
        s0_shift = 2'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    neg22_r   <= i_s1x2 < 0;
    mag22_r   <= i_s1x2 < 0 ? ~i_s1x2 : i_s1x2;
    shift22_r <= s0_shift;
    den22_r   <= DEN_W'(s0_used >> s0_shift);
  end

  // stage 23: scaled magnitude; a negative S1x2 is ~S1x2 + 1, so 8 / 2^k joins the rounding
  logic [NUM_W-1:0] scaled23_r;
  logic [      3:0] plus23_r;
  logic [DEN_W-1:0] den23_r;
  logic             neg23_r;

  always_ff @(posedge i_clk) begin
    scaled23_r <= NUM_W'({mag22_r, 3'b0}) >> shift22_r;
    plus23_r   <= neg22_r ? 4'd8 >> shift22_r : '0;
    den23_r    <= den22_r;
    neg23_r    <= neg22_r;
  end

  // stages 24 and 25: scaled plus half the divisor, in three parts with the upper two
  // taken for both carries and selected a stage later
  localparam int LOW_W = 13;
  localparam int MID_W = 13;
  localparam int HIGH_W = NUM_W - LOW_W - MID_W;

  logic [      LOW_W:0] low24_r;
  logic [      MID_W:0] mid24_r;
  logic [      MID_W:0] mid_next24_r;
  logic [   HIGH_W-1:0] high24_r;
  logic [   HIGH_W-1:0] high_next24_r;
  logic [    DEN_W-1:0] den24_r;
  logic                 neg24_r;
  logic [LOW_W+MID_W:0] low_mid;
  logic [    NUM_W-1:0] num25_r;
  logic [    DEN_W-1:0] den25_r;
  logic                 neg25_r;

  always_ff @(posedge i_clk) begin
    low24_r <= (LOW_W + 1)'(scaled23_r[LOW_W-1:0]) + (LOW_W + 1)'(den23_r[LOW_W:1])
        + (LOW_W + 1)'(plus23_r);
    mid24_r <= (MID_W + 1)'(scaled23_r[LOW_W+MID_W-1:LOW_W]) + (MID_W + 1)'(den23_r[DEN_W-1:LOW_W+1]);
    mid_next24_r <= (MID_W + 1)'(scaled23_r[LOW_W+MID_W-1:LOW_W])
        + (MID_W + 1)'(den23_r[DEN_W-1:LOW_W+1]) + (MID_W + 1)'(1);
    high24_r <= scaled23_r[NUM_W-1:LOW_W+MID_W];
    high_next24_r <= scaled23_r[NUM_W-1:LOW_W+MID_W] + HIGH_W'(1);
    den24_r <= den23_r;
    neg24_r <= neg23_r;
  end

  assign low_mid = {low24_r[LOW_W] ? mid_next24_r : mid24_r, low24_r[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    num25_r <= {low_mid[LOW_W+MID_W] ? high_next24_r : high24_r, low_mid[LOW_W+MID_W-1:0]};
    den25_r <= den24_r;
    neg25_r <= neg24_r;
  end

  // centroid division, saturated at 2^21
  logic                div_valid;
  logic [  QSAT_W-2:0] div_quo;
  logic [TAG_BITS-1:0] div_tag;
  tag_t                tag_in;

  assign tag_in = '{carry: carry_r[PREP_STAGES], neg: neg25_r};

  lrp_interp_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUO_W),
      .TAG_W(TAG_BITS)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[PREP_STAGES]),
      .i_num  (num25_r),
      .i_den  (den25_r),
      .i_tag  (tag_in),
      .o_valid(div_valid),
      .o_quo  (div_quo),
      .o_tag  (div_tag)
  );

  // the quotient waits
  logic [QUO_DELAY-1:0]             wait_valid_r;
  logic [QUO_DELAY-1:0][QSAT_W-2:0] wait_quo_r;
  tag_t [QUO_DELAY-1:0]             wait_tag_r;
  logic [   QSAT_W-2:0]             quo_sat;
  tag_t                             tag_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
    end else begin
      wait_valid_r <= {wait_valid_r[QUO_DELAY-2:0], div_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    wait_quo_r <= {wait_quo_r[QUO_DELAY-2:0], div_quo};
    wait_tag_r <= {wait_tag_r[QUO_DELAY-2:0], tag_t'(div_tag)};
  end

  assign quo_sat = wait_quo_r[QUO_DELAY-1];
  assign tag_out = wait_tag_r[QUO_DELAY-1];

  // offset, signed; a quotient of 2^21 or more is held at 2^21, which clamps the time in every point
  logic                     out1_valid_r;
  carry_t                   out1_carry_r;
  logic signed [QSAT_W-1:0] offset1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out1_valid_r <= 1'b0;
    end else begin
      out1_valid_r <= wait_valid_r[QUO_DELAY-1];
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
    o_meas.rank     <= out2_carry_r.item.rank;
    o_meas.flags    <= out2_carry_r.item.flags;
    o_meas.bsum     <= out2_carry_r.item.bsum;
    o_meas.time16   <= has_time ? time_clamped : '0;
    o_meas.sig      <= has_time ? out2_carry_r.sig : '0;
    o_meas.width    <= has_time ? out2_carry_r.width : '0;
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  // An item in the cycle of a one-cycle reset is dropped, and the disable condition reads the reset
  // after the clock edge and misses that cycle, so the antecedent takes the sampled reset.
  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && i_valid |-> ##(LATENCY - SUM_STAGE) o_valid);

  // a kept echo has a positive S0, so the divisor is never zero
  a_kept_s0_positive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_valid && i_carry.item.has_echo && !i_carry.drop |-> i_s0 > 0);

  a_no_div0_on_kept :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      valid_r[PREP_STAGES] && carry_r[PREP_STAGES].item.has_echo && !carry_r[PREP_STAGES].drop
      |-> den25_r != '0);
`endif

endmodule
