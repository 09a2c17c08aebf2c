module lrp_interp_time
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_t       [CONTEXTS-1:0] i_ctx,
    // item and sums of stage 20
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
  localparam int S0_USED_W = 25;
  localparam int QSAT_W = 23;
  localparam int T_W = 23;

  // operand stages before the divider, the divider and the output stages
  localparam int PREP_STAGES = 3;
  localparam int LATENCY = PREP_STAGES + NUM_W + 3;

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

  // stages 21 to 23: magnitude and divider operands
  // the rounding add into the numerator is split into parts of NUM_LO_W bits over stages 22 and 23
  localparam int NUM_LO_W = 11;
  localparam int NUM_HI_W = NUM_W - 2 * NUM_LO_W;

  logic [          S1_W-1:0] abs21_r;
  logic                      neg21_r;
  logic [               1:0] shift21_r;
  logic [         DEN_W-1:0] den21_r;
  logic [        NUM_LO_W:0] low22_r;
  logic [      NUM_LO_W-1:0] mid22_r;
  logic [DEN_W-NUM_LO_W-2:0] half_mid22_r;
  logic [      NUM_HI_W-1:0] high22_r;
  logic [      NUM_HI_W-1:0] high_next22_r;
  logic [         DEN_W-1:0] den22_r;
  logic                      neg22_r;
  logic [         NUM_W-1:0] num23_r;
  logic [         DEN_W-1:0] den23_r;
  logic                      neg23_r;

  // a divisor of 2^22 or more is shifted into 22 bits together with the numerator
  logic [     S0_USED_W-1:0] s0_used;
  logic [               1:0] s0_shift;
  logic [         NUM_W-1:0] scaled21;
  logic [        NUM_LO_W:0] mid23;

  assign s0_used  = S0_USED_W'(unsigned'(i_s0));
  assign scaled21 = NUM_W'({abs21_r, 3'b0}) >> shift21_r;

  always_comb begin
    s0_shift = '0;
    for (int k = 1; k <= S0_USED_W - DEN_W; k++) begin
      if (s0_used[DEN_W-1+k]) begin
        s0_shift = 2'(k);
      end
    end
  end

  // numerator rounding: scaled plus half the divisor, added in three parts with the top one
  // selected from its two values by the carry
  assign mid23 = (NUM_LO_W + 1)'(mid22_r) + (NUM_LO_W + 1)'(half_mid22_r)
      + (NUM_LO_W + 1)'(low22_r[NUM_LO_W]);

  always_ff @(posedge i_clk) begin
    abs21_r <= i_s1x2 < 0 ? -i_s1x2 : i_s1x2;
    neg21_r <= i_s1x2 < 0;
    shift21_r <= s0_shift;
    den21_r <= DEN_W'(s0_used >> s0_shift);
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

  assign tag_in  = '{carry: carry_r[PREP_STAGES], neg: neg23_r};
  assign tag_out = tag_t'(div_tag);

  lrp_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .TAG_W(TAG_BITS)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[PREP_STAGES]),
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

  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> ##LATENCY o_valid);

  // a kept echo has a positive S0, so the divisor is never zero
  a_kept_s0_positive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_valid && i_carry.item.has_echo && !i_carry.drop |-> i_s0 > 0);

  a_no_div0_on_kept :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      div_valid && tag_out.carry.item.has_echo && !tag_out.carry.drop |-> !div_zero);
`endif

endmodule
