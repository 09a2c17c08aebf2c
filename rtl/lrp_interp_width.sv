module lrp_interp_width
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // window of stage 2
    input  logic                  i_valid,
    input  logic   [         1:0] i_window,
    input  logic   [WIN_BINS-1:0] i_used,
    input  value_t                i_value [WIN_BINS],
    // width of stage 15
    output logic                  o_valid,
    output logic   [ WIDTH_W-1:0] o_width
);

  localparam int FRAC_W = 26;
  localparam int EDGE_BITS = 9;
  localparam int WIDTH_STAGE = 15;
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

  logic [WIDTH_STAGE:3] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[WIDTH_STAGE-1:3], i_valid};
    end
  end

  // stage 2: nearest bin on each side that is unused or below half the centre value
  edge_t edge_right2;
  edge_t edge_left2;
  logic  peak_ok2;

  always_comb begin
    logic signed [V_W:0] centre;
    logic                found_r;
    logic                found_l;

    centre      = (V_W + 1)'(i_value[3]);
    peak_ok2    = i_used[3] && i_value[3] > 0;
    edge_right2 = '{kind: EDGE_OPEN, inner: i_window};
    edge_left2  = '{kind: EDGE_OPEN, inner: i_window};
    found_r     = 1'b0;
    found_l     = 1'b0;
    for (int k = 1; k <= 3; k++) begin
      if (!found_r && k <= int'(i_window)) begin
        if (!i_used[3+k]) begin
          found_r     = 1'b1;
          edge_right2 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(i_value[3+k]) < centre) begin
          found_r     = 1'b1;
          edge_right2 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
        end
      end
      if (!found_l && k <= int'(i_window)) begin
        if (!i_used[3-k]) begin
          found_l    = 1'b1;
          edge_left2 = '{kind: EDGE_CUT, inner: 2'(k - 1)};
        end else if (twice(i_value[3-k]) < centre) begin
          found_l    = 1'b1;
          edge_left2 = '{kind: EDGE_CROSS, inner: 2'(k - 1)};
        end
      end
    end
  end

  // stage 3
  edge_t  edge_right3_r;
  edge_t  edge_left3_r;
  value_t value3_r      [WIN_BINS];
  logic   peak_ok3_r;

  always_ff @(posedge i_clk) begin
    edge_right3_r <= edge_right2;
    edge_left3_r  <= edge_left2;
    value3_r      <= i_value;
    peak_ok3_r    <= peak_ok2;
  end

  // stage 3: one fraction per crossing position, the edge search picks one a stage later
  logic [2:0][FRAC_W-1:0] num_right3;
  logic [2:0][FRAC_W-1:0] den_right3;
  logic [2:0][FRAC_W-1:0] num_left3;
  logic [2:0][FRAC_W-1:0] den_left3;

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
  logic [2:0][FRAC_W-1:0] num_right4_r;
  logic [2:0][FRAC_W-1:0] den_right4_r;
  logic [2:0][FRAC_W-1:0] num_left4_r;
  logic [2:0][FRAC_W-1:0] den_left4_r;
  logic [2:0]             pick_right4_r;
  logic [2:0]             pick_left4_r;

  always_ff @(posedge i_clk) begin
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
  localparam int EDGE_DELAY = 5 + EDGE_BITS - 3;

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
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) valid_r[5] |->
      num_right5_r < den_right5_r && num_left5_r < den_left5_r);

  a_width_in_window :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_valid |-> o_width <= WIDTH_W'(WIDTH_MAX));
`endif

endmodule
