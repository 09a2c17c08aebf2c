module lrp_interp_moment
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // window of stage 3
    input  logic                                 i_valid,
    input  logic        [  BSUM_W-1:0]           i_bsum,
    // the centre bin has no weight in D
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [WIN_BINS-1:0][CF_W-1:0] i_cused,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [         3:0]           i_dsum,
    input  logic        [         2:0]           i_count,
    // moment without the residual term, 256 D - B * M, of stage 10
    output logic                                 o_valid,
    output s1_t                                  o_moment
);

  localparam int IN_STAGE = 3;
  localparam int OUT_STAGE = IN_STAGE + 7;
  localparam int C_LO = CF_W / 2;
  localparam int C_HI = CF_W - C_LO;
  localparam int B_LO = BSUM_W / 2;
  localparam int B_HI = BSUM_W - B_LO;
  localparam int D_W = 24;
  localparam int P_W = BSUM_W + 5;
  localparam int Q_W = BSUM_W + 3;
  localparam int HALF = 16;

  logic [OUT_STAGE:IN_STAGE+1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[OUT_STAGE-1:IN_STAGE+1], i_valid};
    end
  end

  // stage 4: D = (c4 + 2 c5 + 3 c6) - (c2 + 2 c1 + 3 c0) in pairs of both halves of c,
  // and the rows of B * sum(d) and B * n
  logic [3:0][  C_LO+1:0] d_pair_l4_r;
  logic [3:0][  C_HI+1:0] d_pair_h4_r;
  logic [3:0][BSUM_W-1:0] b_dsum4_r;
  logic [2:0][BSUM_W-1:0] b_count4_r;

  always_ff @(posedge i_clk) begin
    logic [3:0][CF_W-1:0] first;
    logic [3:0][CF_W-1:0] second;

    first  = {i_cused[0], i_cused[2], i_cused[6], i_cused[4]};
    second = {i_cused[0], i_cused[1], i_cused[6], i_cused[5]};
    for (int j = 0; j < 4; j++) begin
      d_pair_l4_r[j] <= (C_LO + 2)'(first[j][C_LO-1:0]) + ((C_LO + 2)'(second[j][C_LO-1:0]) << 1);
      d_pair_h4_r[j] <= (C_HI + 2)'(first[j][CF_W-1:C_LO]) + ((C_HI + 2)'(second[j][CF_W-1:C_LO]) << 1);
    end
    for (int j = 0; j < 4; j++) begin
      b_dsum4_r[j] <= i_dsum[j] ? i_bsum : '0;
    end
    for (int j = 0; j < 3; j++) begin
      b_count4_r[j] <= i_count[j] ? i_bsum : '0;
    end
  end

  // stage 5: positive and negative halves of D, pairs of the B rows
  logic        [     1:0][C_LO+2:0] d_side_l5_r;
  logic        [     1:0][C_HI+2:0] d_side_h5_r;
  logic        [B_LO+1:0]           p_low_l5_r;
  logic        [B_HI+1:0]           p_low_h5_r;
  logic signed [B_LO+4:0]           p_top_l5_r;
  logic signed [B_HI+4:0]           p_top_h5_r;
  logic        [B_LO+1:0]           q_low_l5_r;
  logic        [B_HI+1:0]           q_low_h5_r;
  logic        [B_LO+1:0]           q_top_l5_r;
  logic        [B_HI+1:0]           q_top_h5_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      d_side_l5_r[j] <= (C_LO + 3)'(d_pair_l4_r[2*j]) + (C_LO + 3)'(d_pair_l4_r[2*j+1]);
      d_side_h5_r[j] <= (C_HI + 3)'(d_pair_h4_r[2*j]) + (C_HI + 3)'(d_pair_h4_r[2*j+1]);
    end

    p_low_l5_r <= (B_LO + 2)'(b_dsum4_r[0][B_LO-1:0]) + ((B_LO + 2)'(b_dsum4_r[1][B_LO-1:0]) << 1);
    p_low_h5_r <= (B_HI + 2)'(b_dsum4_r[0][BSUM_W-1:B_LO])
        + ((B_HI + 2)'(b_dsum4_r[1][BSUM_W-1:B_LO]) << 1);
    p_top_l5_r <= $signed(
        {3'b000, b_dsum4_r[2][B_LO-1:0], 2'b00}
    ) - $signed(
        {2'b00, b_dsum4_r[3][B_LO-1:0], 3'b000}
    );
    p_top_h5_r <= $signed(
        {3'b000, b_dsum4_r[2][BSUM_W-1:B_LO], 2'b00}
    ) - $signed(
        {2'b00, b_dsum4_r[3][BSUM_W-1:B_LO], 3'b000}
    );
    q_low_l5_r <= (B_LO + 2)'(b_count4_r[0][B_LO-1:0]) + ((B_LO + 2)'(b_count4_r[1][B_LO-1:0]) << 1);
    q_low_h5_r <= (B_HI + 2)'(b_count4_r[0][BSUM_W-1:B_LO])
        + ((B_HI + 2)'(b_count4_r[1][BSUM_W-1:B_LO]) << 1);
    q_top_l5_r <= (B_LO + 2)'(b_count4_r[2][B_LO-1:0]) << 2;
    q_top_h5_r <= (B_HI + 2)'(b_count4_r[2][BSUM_W-1:B_LO]) << 2;
  end

  // stage 6: halves of D, P = B * sum(d) and Q = B * n
  logic signed [C_LO+3:0] d_l6_r;
  logic signed [C_HI+3:0] d_h6_r;
  logic signed [B_LO+4:0] p_l6_r;
  logic signed [B_HI+4:0] p_h6_r;
  logic        [B_LO+2:0] q_l6_r;
  logic        [B_HI+2:0] q_h6_r;

  always_ff @(posedge i_clk) begin
    d_l6_r <= $signed({1'b0, d_side_l5_r[0]}) - $signed({1'b0, d_side_l5_r[1]});
    d_h6_r <= $signed({1'b0, d_side_h5_r[0]}) - $signed({1'b0, d_side_h5_r[1]});
    p_l6_r <= $signed({3'b000, p_low_l5_r}) + p_top_l5_r;
    p_h6_r <= $signed({3'b000, p_low_h5_r}) + p_top_h5_r;
    q_l6_r <= (B_LO + 3)'(q_low_l5_r) + (B_LO + 3)'(q_top_l5_r);
    q_h6_r <= (B_HI + 3)'(q_low_h5_r) + (B_HI + 3)'(q_top_h5_r);
  end

  // stage 7: D, P and Q whole
  logic signed [D_W-1:0] d7_r;
  logic signed [P_W-1:0] p7_r;
  logic        [Q_W-1:0] q7_r;

  always_ff @(posedge i_clk) begin
    d7_r <= {d_h6_r + (d_l6_r >>> C_LO), d_l6_r[C_LO-1:0]};
    p7_r <= {p_h6_r + (p_l6_r >>> B_LO), p_l6_r[B_LO-1:0]};
    q7_r <= {q_h6_r + (q_l6_r >> B_LO), q_l6_r[B_LO-1:0]};
  end

  // stages 8 to 10: 256 D - 64 P - 31 Q, as 256 D - 64 P and Q - 32 Q in halves of 16 bits,
  // since B * M = 64 P + 31 Q
  logic signed [  HALF:0] a_l8_r;
  logic signed [HALF+1:0] a_h8_r;
  logic signed [  HALF:0] b_l8_r;
  logic signed [Q_W-11:0] b_h8_r;
  logic signed [HALF+1:0] m_l9_r;
  logic signed [HALF+2:0] m_h9_r;

  always_ff @(posedge i_clk) begin
    a_l8_r   <= $signed({1'b0, d7_r[7:0], 8'h00}) - $signed({1'b0, p7_r[9:0], 6'h00});
    a_h8_r   <= (HALF + 2)'(d7_r >>> 8) - (HALF + 2)'(p7_r >>> 10);
    b_l8_r   <= $signed({1'b0, q7_r[HALF-1:0]}) - $signed({1'b0, q7_r[10:0], 5'h00});
    b_h8_r   <= $signed((Q_W - 10)'(q7_r[Q_W-1:HALF])) - $signed({1'b0, q7_r[Q_W-1:11]});
    m_l9_r   <= (HALF + 2)'(a_l8_r) + (HALF + 2)'(b_l8_r);
    m_h9_r   <= (HALF + 3)'(a_h8_r) + (HALF + 3)'(b_h8_r);
    o_moment <= {m_h9_r + (HALF + 3)'(m_l9_r >>> HALF), m_l9_r[HALF-1:0]};
  end

  assign o_valid = valid_r[OUT_STAGE];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  // the window holds at most three bins on each side of the peak
  a_weights_in_window :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_valid |-> i_dsum >= -4'sd6 && i_dsum <= 4'sd6);
`endif

endmodule
