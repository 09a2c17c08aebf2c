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
  localparam int REST_SHIFT = CORDIC_ANGLE_W - ANGLE_W;

  if (VALUE_W > CORDIC_W || VALUE_W < 2) begin : g_bad_param
    $error("lrp_cordic: VALUE_W must lie in 2 to CORDIC_W");
  end

  // stage k holds x_k, y_k and z_k, stage 0 the result of the quadrant step
  logic   [CORDIC_STEPS:0] valid_r;
  coord_t                  x_r       [CORDIC_STEPS+1];
  coord_t                  y_r       [CORDIC_STEPS+1];
  rest_t                   z_r       [  CORDIC_STEPS];

  // quadrant step
  logic   [           1:0] quadrant;
  logic   [QUARTER_LSB-1:0] rest;
  coord_t                  value;
  coord_t                  negated;

  assign quadrant = i_angle[ANGLE_W-1:QUARTER_LSB] + 2'(i_angle[QUARTER_LSB-1]);
  assign rest     = i_angle[QUARTER_LSB-1:0];
  assign negated  = -value;

  if (VALUE_W < CORDIC_W) begin : g_extend
    assign value = CORDIC_W'(i_value);
  end else begin : g_full
    assign value = i_value;
  end

  always_ff @(posedge i_clk) begin
    case (quadrant)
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
    z_r[0] <= rest_t'($signed(rest)) <<< REST_SHIFT;
  end

  // micro-rotations
  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : g_step
    logic turn_up;

    assign turn_up = !z_r[step][CORDIC_ANGLE_W-1];

    always_ff @(posedge i_clk) begin
      if (turn_up) begin
        x_r[step+1] <= x_r[step] - (y_r[step] >>> step);
        y_r[step+1] <= y_r[step] + (x_r[step] >>> step);
      end else begin
        x_r[step+1] <= x_r[step] + (y_r[step] >>> step);
        y_r[step+1] <= y_r[step] - (x_r[step] >>> step);
      end
    end

    // the last rest is never used
    if (step < CORDIC_STEPS - 1) begin : g_rest
      always_ff @(posedge i_clk) begin
        z_r[step+1] <= turn_up ? z_r[step] - ATAN[step] : z_r[step] + ATAN[step];
      end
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
  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> ##LATENCY o_valid);

  // rotations in flight, which an output without its input would take below zero
  logic [$clog2(LATENCY+1)-1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + i_valid - o_valid;
    end
  end

  a_no_extra_output :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> flight_r != '0);

  a_flight_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(flight_r) <= LATENCY);

  a_input_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(
      {i_value, i_angle}
  ));

  // every micro-rotation leaves the rest within its own angle
  for (genvar step = 1; step < CORDIC_STEPS; step++) begin : g_rest_check
    a_rest_in_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        valid_r[step] |-> z_r[step] >= -ATAN[step-1] && z_r[step] <= ATAN[step-1]);
  end

  a_output_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> !$isunknown({o_x, o_y}));
`endif

endmodule
