module lrp_interp_width
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // window of stage 3
    input  logic                  i_valid,
    input  logic   [         1:0] i_window,
    input  logic   [WIN_BINS-1:0] i_used,
    input  value_t                i_value [WIN_BINS],
    // width of stage 17
    output logic                  o_valid,
    output logic   [ WIDTH_W-1:0] o_width
);

  localparam int FRAC_W = 26;
  localparam int EDGE_BITS = 9;
  localparam int IN_STAGE = 3;
  localparam int WIDTH_STAGE = 17;
  localparam int V_LO = 12;
  localparam int V_HI = V_W - V_LO;
  localparam int SIDES = 2;
  localparam int RIGHT = 0;
  localparam int LEFT = 1;
  localparam int WIDTH_MAX = 2 * WIN_HALF << EDGE_BITS;

  typedef enum logic [1:0] {
    EDGE_OPEN  = 2'd0,
    EDGE_CUT   = 2'd1,
    EDGE_CROSS = 2'd2
  } edge_e;

  typedef struct packed {
    edge_e      kind;
    logic [1:0] inner;
  } edge_t;

  function automatic logic signed [V_W:0] twice(value_t value);
    return $signed({value, 1'b0});
  endfunction

  logic [WIDTH_STAGE:IN_STAGE+1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[WIDTH_STAGE-1:IN_STAGE+1], i_valid};
    end
  end

  // stage 3: nearest bin on each side that is unused or below half the centre value
  edge_t edge_right3;
  edge_t edge_left3;
  logic  peak_ok3;

  always_comb begin
    logic signed [V_W:0] centre;
    logic                found_r;
    logic                found_l;

    centre      = (V_W + 1)'(i_value[3]);
    peak_ok3    = i_used[3] && i_value[3] > 0;
    edge_right3 = '{kind: EDGE_OPEN, inner: i_window};
    edge_left3  = '{kind: EDGE_OPEN, inner: i_window};
    found_r     = 1'b0;
    found_l     = 1'b0;
    for (int k = 1; k <= 3; k++) begin
      if (!found_r && k <= int'(i_window)) begin
        if (!i_used[3+k]) begin
          found_r     = 1'b1;
          edge_right3 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(i_value[3+k]) < centre) begin
          found_r     = 1'b1;
          edge_right3 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
        end
      end
      if (!found_l && k <= int'(i_window)) begin
        if (!i_used[3-k]) begin
          found_l    = 1'b1;
          edge_left3 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(i_value[3-k]) < centre) begin
          found_l    = 1'b1;
          edge_left3 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
        end
      end
    end
  end

  // stage 4
  edge_t  edge_right4_r;
  edge_t  edge_left4_r;
  logic   peak_ok4_r;
  value_t value4_r      [WIN_BINS];

  always_ff @(posedge i_clk) begin
    edge_right4_r <= edge_right3;
    edge_left4_r  <= edge_left3;
    peak_ok4_r    <= peak_ok3;
    value4_r      <= i_value;
  end

  // stage 5: values of each crossing, the bin inside it and the one outside
  logic   [SIDES-1:0] cross5_r;
  value_t             inner5_r  [SIDES];
  value_t             outer5_r  [SIDES];
  value_t             centre5_r;
  value_t             inner4    [SIDES];
  value_t             outer4    [SIDES];

  always_comb begin
    case (edge_right4_r.inner)
      2'd0: begin
        inner4[RIGHT] = value4_r[3];
        outer4[RIGHT] = value4_r[4];
      end
      2'd1: begin
        inner4[RIGHT] = value4_r[4];
        outer4[RIGHT] = value4_r[5];
      end
      default: begin
        inner4[RIGHT] = value4_r[5];
        outer4[RIGHT] = value4_r[6];
      end
    endcase
    case (edge_left4_r.inner)
      2'd0: begin
        inner4[LEFT] = value4_r[3];
        outer4[LEFT] = value4_r[2];
      end
      2'd1: begin
        inner4[LEFT] = value4_r[2];
        outer4[LEFT] = value4_r[1];
      end
      default: begin
        inner4[LEFT] = value4_r[1];
        outer4[LEFT] = value4_r[0];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    cross5_r[RIGHT] <= peak_ok4_r && edge_right4_r.kind == EDGE_CROSS;
    cross5_r[LEFT]  <= peak_ok4_r && edge_left4_r.kind == EDGE_CROSS;
    inner5_r        <= inner4;
    outer5_r        <= outer4;
    centre5_r       <= value4_r[3];
  end

  // stages 6 and 7: a = 2 v_(k-1) - V and b = 2 (v_(k-1) - v_k) in halves, then whole;
  // 0 / 1 without a crossing
  logic signed [   V_LO:0]             num_l6_r [SIDES];
  logic signed [ V_HI+1:0]             num_h6_r [SIDES];
  logic signed [   V_LO:0]             den_l6_r [SIDES];
  logic signed [   V_HI:0]             den_h6_r [SIDES];
  logic        [SIDES-1:0]             cross6_r;
  logic        [SIDES-1:0][FRAC_W-1:0] num7_r;
  logic        [SIDES-1:0][FRAC_W-1:0] den7_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SIDES; s++) begin
      num_l6_r[s] <= $signed(
          {1'b0, inner5_r[s][V_LO-2:0], 1'b0}
      ) - $signed(
          {1'b0, centre5_r[V_LO-1:0]}
      );
      num_h6_r[s] <= (V_HI + 2)'(inner5_r[s] >>> (V_LO - 1)) - (V_HI + 2)'(centre5_r >>> V_LO);
      den_l6_r[s] <= $signed(
          {1'b0, inner5_r[s][V_LO-1:0]}
      ) - $signed(
          {1'b0, outer5_r[s][V_LO-1:0]}
      );
      den_h6_r[s] <= (V_HI + 1)'(inner5_r[s] >>> V_LO) - (V_HI + 1)'(outer5_r[s] >>> V_LO);
    end
    cross6_r <= cross5_r;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SIDES; s++) begin
      num7_r[s] <= '0;
      den7_r[s] <= FRAC_W'(1);
      if (cross6_r[s]) begin
        num7_r[s] <= {num_h6_r[s] + (V_HI + 2)'(num_l6_r[s] >>> V_LO), num_l6_r[s][V_LO-1:0]};
        den7_r[s] <= {den_h6_r[s] + (den_l6_r[s] >>> V_LO), den_l6_r[s][V_LO-1:0], 1'b0};
      end
    end
  end

  // edge fractions, 1/512 bin
  logic [EDGE_BITS-1:0] frac_right16;
  logic [EDGE_BITS-1:0] frac_left16;

  lrp_interp_frac #(
      .WIDTH    (FRAC_W),
      .FRAC_BITS(EDGE_BITS)
  ) u_frac_right (
      .i_clk(i_clk),
      .i_num(num7_r[RIGHT]),
      .i_den(den7_r[RIGHT]),
      .o_quo(frac_right16)
  );

  lrp_interp_frac #(
      .WIDTH    (FRAC_W),
      .FRAC_BITS(EDGE_BITS)
  ) u_frac_left (
      .i_clk(i_clk),
      .i_num(num7_r[LEFT]),
      .i_den(den7_r[LEFT]),
      .o_quo(frac_left16)
  );

  // edge kinds and peak check wait for the fractions
  localparam int EDGE_DELAY = 7 + EDGE_BITS - 4;

  logic  [EDGE_DELAY-1:0] peak_ok_dly_r;
  edge_t [EDGE_DELAY-1:0] edge_right_dly_r;
  edge_t [EDGE_DELAY-1:0] edge_left_dly_r;

  always_ff @(posedge i_clk) begin
    peak_ok_dly_r    <= {peak_ok_dly_r[EDGE_DELAY-2:0], peak_ok4_r};
    edge_right_dly_r <= {edge_right_dly_r[EDGE_DELAY-2:0], edge_right4_r};
    edge_left_dly_r  <= {edge_left_dly_r[EDGE_DELAY-2:0], edge_left4_r};
  end

  // stage 16: width
  logic  [WIDTH_W-1:0] width_sum;
  edge_t               edge_right16;
  edge_t               edge_left16;
  logic                peak_ok16;

  assign edge_right16 = edge_right_dly_r[EDGE_DELAY-1];
  assign edge_left16  = edge_left_dly_r[EDGE_DELAY-1];
  assign peak_ok16    = peak_ok_dly_r[EDGE_DELAY-1];

  always_comb begin
    width_sum = '0;
    if (peak_ok16) begin
      width_sum = (WIDTH_W'(edge_right16.inner) + WIDTH_W'(edge_left16.inner)) << EDGE_BITS;
      if (edge_right16.kind == EDGE_CROSS) begin
        width_sum = width_sum + WIDTH_W'(frac_right16);
      end
      if (edge_left16.kind == EDGE_CROSS) begin
        width_sum = width_sum + WIDTH_W'(frac_left16);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_width <= width_sum;
  end

  assign o_valid = valid_r[WIDTH_STAGE];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> i_window != 2'd0);

  a_edge_fraction_below_one :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) valid_r[7] |->
      num7_r[RIGHT] < den7_r[RIGHT] && num7_r[LEFT] < den7_r[LEFT]);

  a_width_in_window :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_valid |-> o_width <= WIDTH_W'(WIDTH_MAX));
`endif

endmodule
