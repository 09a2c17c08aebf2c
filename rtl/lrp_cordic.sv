module lrp_cordic
  import lrp_pkg::*;
#(
    parameter  int VALUE_W = CORDIC_W,
    localparam int LATENCY = CORDIC_STEPS + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [ VALUE_W-1:0] i_value,
    // one cycle ahead of its value
    input  logic        [ ANGLE_W-1:0] i_angle,
    output logic                       o_valid,
    output logic signed [CORDIC_W-1:0] o_x,
    output logic signed [CORDIC_W-1:0] o_y
);

  typedef logic signed [CORDIC_W-1:0] coord_t;
  typedef logic signed [CORDIC_ANGLE_W-1:0] rest_t;

  // round(2^30 atan(2^-i) / 2 pi), in 2^-30 turn
  localparam rest_t ATAN[CORDIC_STEPS] = '{
      rest_t'(134217728),
      rest_t'(79233351),
      rest_t'(41864727),
      rest_t'(21251189),
      rest_t'(10666833),
      rest_t'(5338616),
      rest_t'(2669960),
      rest_t'(1335061),
      rest_t'(667541),
      rest_t'(333772),
      rest_t'(166886),
      rest_t'(83443),
      rest_t'(41722),
      rest_t'(20861),
      rest_t'(10430),
      rest_t'(5215),
      rest_t'(2608),
      rest_t'(1304),
      rest_t'(652),
      rest_t'(326),
      rest_t'(163),
      rest_t'(81),
      rest_t'(41),
      rest_t'(20)
  };

  localparam int QUARTER_LSB = ANGLE_W - 2;
  localparam int SUM_SEGMENTS = 4;
  localparam int SEGMENT_W = CORDIC_W / SUM_SEGMENTS;
  localparam int REST_SHIFT = CORDIC_ANGLE_W - ANGLE_W;

  if (VALUE_W > CORDIC_W || VALUE_W < 2) begin : g_bad_param
    $error("lrp_cordic: VALUE_W must lie in 2 to CORDIC_W");
  end

  // stage k holds x_k and y_k, stage 0 the result of the quadrant step
  logic   [ CORDIC_STEPS:0] valid_r;
  coord_t                   x_r        [CORDIC_STEPS+1];
  coord_t                   y_r        [CORDIC_STEPS+1];

  // The rests run one cycle ahead of x and y, so that each stage takes its direction from registers
  // of its own and not from the sign of z_k, which also drives the next rest.
  logic   [            1:0] quadrant_r;
  rest_t                    z_r        [  CORDIC_STEPS];

  // quadrant step
  logic   [QUARTER_LSB-1:0] rest;
  coord_t                   value;
  coord_t                   negated;

  assign rest    = i_angle[QUARTER_LSB-1:0];
  assign negated = -value;

  if (VALUE_W < CORDIC_W) begin : g_extend
    assign value = CORDIC_W'(i_value);
  end else begin : g_full
    assign value = i_value;
  end

  always_ff @(posedge i_clk) begin
    quadrant_r <= i_angle[ANGLE_W-1:QUARTER_LSB] + 2'(i_angle[QUARTER_LSB-1]);
    z_r[0]     <= rest_t'($signed(rest)) <<< REST_SHIFT;
  end

  always_ff @(posedge i_clk) begin
    case (quadrant_r)
      2'd0: begin
        x_r[0] <= value;
        y_r[0] <= '0;
      end
      2'd1: begin
        x_r[0] <= '0;
        y_r[0] <= value;
      end
      2'd2: begin
        x_r[0] <= negated;
        y_r[0] <= '0;
      end
      default: begin
        x_r[0] <= '0;
        y_r[0] <= negated;
      end
    endcase
  end

  // one segment of a shifted word, inverted for a difference
  function automatic logic [SEGMENT_W-1:0] segment_operand(coord_t shifted, int segment, logic subtract);
    return shifted[segment*SEGMENT_W+:SEGMENT_W] ^ {SEGMENT_W{subtract}};
  endfunction

  // bits that hold the rest z_k, whose size is at most A_(k-1) after the first micro-rotation
  function automatic int rest_width(int step);
    if (step == 0) begin
      return QUARTER_LSB + REST_SHIFT;
    end
    return $clog2(int'(ATAN[step-1]) + 1) + 1;
  endfunction

  // micro-rotations, s = +1 while z_k >= 0
  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : g_step
    localparam int REST_W = rest_width(step);
    localparam logic signed [REST_W-1:0] ANGLE = REST_W'(ATAN[step]);

    logic signed [REST_W-1:0] rest_now;
    logic                     negative;

    assign rest_now = z_r[step][REST_W-1:0];
    assign negative = rest_now[REST_W-1];

    // one copy of the direction for each segment of each sum, kept apart for a low fanout
    (* keep *)logic [SUM_SEGMENTS-1:0] x_down_r;
    (* keep *)logic [SUM_SEGMENTS-1:0] y_down_r;

    always_ff @(posedge i_clk) begin
      x_down_r <= {SUM_SEGMENTS{!negative}};
      y_down_r <= {SUM_SEGMENTS{negative}};
    end

    // the last rest is never used, and A_0 = 2^27 wraps in the 28 bits of z_0 to the same sum
    if (step < CORDIC_STEPS - 1) begin : g_rest
      logic signed [REST_W-1:0] rest_next;

      assign rest_next = negative ? rest_now + ANGLE : rest_now - ANGLE;

      always_ff @(posedge i_clk) begin
        z_r[step+1] <= CORDIC_ANGLE_W'(rest_next);
      end
    end

    // Each sum is a carry select of four 8-bit segments. Every upper segment is summed for both
    // carries in, and the carries then choose from the lowest segment up. The segment sums are kept,
    // because synthesis otherwise builds one ripple chain of 32 bits, which the estimate of the
    // layout passes and the netlist timing does not.
    coord_t x_operand;
    coord_t y_operand;
    coord_t x_next;
    coord_t y_next;
    logic [SEGMENT_W:0] x_low;
    logic [SEGMENT_W:0] y_low;
    (* keep *) logic [SUM_SEGMENTS-1:1][SEGMENT_W:0] x_plain;
    (* keep *) logic [SUM_SEGMENTS-1:1][SEGMENT_W:0] x_carried;
    (* keep *) logic [SUM_SEGMENTS-1:1][SEGMENT_W:0] y_plain;
    (* keep *) logic [SUM_SEGMENTS-1:1][SEGMENT_W:0] y_carried;

    for (genvar segment = 0; segment < SUM_SEGMENTS; segment++) begin : g_operand
      assign x_operand[segment*SEGMENT_W+:SEGMENT_W] = segment_operand(y_r[step] >>> step, segment, x_down_r[segment]);
      assign y_operand[segment*SEGMENT_W+:SEGMENT_W] = segment_operand(x_r[step] >>> step, segment, y_down_r[segment]);
    end

    assign x_low = {1'b0, x_r[step][SEGMENT_W-1:0]} + {1'b0, x_operand[SEGMENT_W-1:0]} + (SEGMENT_W + 1)'(x_down_r[0]);
    assign y_low = {1'b0, y_r[step][SEGMENT_W-1:0]} + {1'b0, y_operand[SEGMENT_W-1:0]} + (SEGMENT_W + 1)'(y_down_r[0]);

    for (genvar segment = 1; segment < SUM_SEGMENTS; segment++) begin : g_segment
      localparam int LSB = segment * SEGMENT_W;

      assign x_plain[segment]   = {1'b0, x_r[step][LSB+:SEGMENT_W]} + {1'b0, x_operand[LSB+:SEGMENT_W]};
      assign x_carried[segment] = {1'b0, x_r[step][LSB+:SEGMENT_W]} + {1'b0, x_operand[LSB+:SEGMENT_W]} + 1'b1;
      assign y_plain[segment]   = {1'b0, y_r[step][LSB+:SEGMENT_W]} + {1'b0, y_operand[LSB+:SEGMENT_W]};
      assign y_carried[segment] = {1'b0, y_r[step][LSB+:SEGMENT_W]} + {1'b0, y_operand[LSB+:SEGMENT_W]} + 1'b1;
    end

    // carry chain through the segments
    always_comb begin
      logic x_carry;
      logic y_carry;

      x_carry = x_low[SEGMENT_W];
      y_carry = y_low[SEGMENT_W];
      x_next[SEGMENT_W-1:0] = x_low[SEGMENT_W-1:0];
      y_next[SEGMENT_W-1:0] = y_low[SEGMENT_W-1:0];
      for (int segment = 1; segment < SUM_SEGMENTS; segment++) begin
        x_next[segment*SEGMENT_W+:SEGMENT_W] = x_carry ? x_carried[segment][SEGMENT_W-1:0] : x_plain[segment][SEGMENT_W-1:0];
        y_next[segment*SEGMENT_W+:SEGMENT_W] = y_carry ? y_carried[segment][SEGMENT_W-1:0] : y_plain[segment][SEGMENT_W-1:0];
        x_carry = x_carry ? x_carried[segment][SEGMENT_W] : x_plain[segment][SEGMENT_W];
        y_carry = y_carry ? y_carried[segment][SEGMENT_W] : y_plain[segment][SEGMENT_W];
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[step+1] <= x_next;
      y_r[step+1] <= y_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CORDIC_STEPS-1:0], i_valid};
    end
  end

  assign o_valid = valid_r[CORDIC_STEPS];
  assign o_x     = x_r[CORDIC_STEPS];
  assign o_y     = y_r[CORDIC_STEPS];

`ifndef SYNTHESIS
  // the valid bits as the latency says they must be, cleared by reset like the pipeline
  logic [LATENCY-1:0] sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else begin
      sent_r <= {sent_r[LATENCY-2:0], i_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) sent_r[LATENCY-1] |-> o_valid);

  a_no_extra_output :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> sent_r[LATENCY-1]);

  a_input_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(
      {i_value, quadrant_r, z_r[0]}
  ));

  // every micro-rotation leaves the rest within its own angle
  for (genvar step = 1; step < CORDIC_STEPS; step++) begin : g_rest_check
    a_rest_in_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        valid_r[step-1] |-> z_r[step] >= -ATAN[step-1] && z_r[step] <= ATAN[step-1]);
  end

  a_output_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> !$isunknown({o_x, o_y}));
`endif

endmodule
