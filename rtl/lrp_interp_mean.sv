module lrp_interp_mean
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // bin of stage 3
    input  logic               i_valid,
    input  logic [       15:0] i_num,
    input  logic [       15:0] i_den,
    input  logic [   CF_W-1:0] i_operand,
    // residual term floor(m * X / 64) = m_hi * X + floor(m_lo * X / 64), m = 64 m_hi + m_lo
    output logic [EARLY_W-1:0] o_early,
    output logic               o_valid,
    output logic [ LATE_W-1:0] o_late
);

  localparam int IN_STAGE = 3;
  localparam int LO_STAGE = IN_STAGE + MEAN_BITS;
  localparam int LATE_STAGE = LO_STAGE + 3;
  localparam int OP_LO = CF_W / 2;
  localparam int OP_HI = CF_W - OP_LO;

  logic [LATE_STAGE:IN_STAGE+1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATE_STAGE-1:IN_STAGE+1], i_valid};
    end
  end

  // mean residual m = floor(2048 num / den), one restoring step per stage; m_hi is
  // complete after MEAN_HI steps and is used from then on, m_lo after all of them.
  // MULTI_EVENT divides 1 by 2, so the term scales its operand 16 r by 1024 / 64
  logic [MEAN_BITS-2:0][15:0] rem_r;
  logic [MEAN_BITS-2:0][15:0] den_r;
  logic [MEAN_HI-1:0][MEAN_HI-1:0] hi_r;
  logic [MEAN_BITS-1:MEAN_HI][MEAN_LO-1:0] lo_r;

  for (genvar k = 0; k < MEAN_BITS; k++) begin : g_step
    logic [15:0] rem_in;
    logic [15:0] den_in;
    logic [16:0] shifted;
    logic        fits;

    if (k == 0) begin : g_first
      assign rem_in = i_num;
      assign den_in = i_den;
    end else begin : g_next
      assign rem_in = rem_r[k-1];
      assign den_in = den_r[k-1];
    end

    assign shifted = {rem_in, 1'b0};
    assign fits    = shifted >= {1'b0, den_in};

    if (k < MEAN_BITS - 1) begin : g_rem
      always_ff @(posedge i_clk) begin
        rem_r[k] <= fits ? 16'(shifted - {1'b0, den_in}) : 16'(shifted);
        den_r[k] <= den_in;
      end
    end

    if (k == 0) begin : g_hi_first
      always_ff @(posedge i_clk) begin
        hi_r[k] <= MEAN_HI'(fits);
      end
    end else if (k < MEAN_HI) begin : g_hi
      always_ff @(posedge i_clk) begin
        hi_r[k] <= (hi_r[k-1] << 1) | MEAN_HI'(fits);
      end
    end else if (k == MEAN_HI) begin : g_lo_first
      always_ff @(posedge i_clk) begin
        lo_r[k] <= MEAN_LO'(fits);
      end
    end else begin : g_lo
      always_ff @(posedge i_clk) begin
        lo_r[k] <= (lo_r[k-1] << 1) | MEAN_LO'(fits);
      end
    end
  end

  // the operand waits for the mean residual
  logic [MEAN_BITS-1:0][CF_W-1:0] operand_r;

  always_ff @(posedge i_clk) begin
    operand_r <= {operand_r[MEAN_BITS-2:0], i_operand};
  end

  // m_hi * X: a row of X halves per bit, then partial sums of both halves
  logic [      MEAN_HI-1:0][OP_HI-1:0] hi_row_h;
  logic [      MEAN_HI-1:0][OP_LO-1:0] hi_row_l;
  logic [              1:0][OP_HI+1:0] hi_pair_h_r;
  logic [              1:0][OP_LO+1:0] hi_pair_l_r;
  logic [        OP_HI-1:0]            hi_last_h_r;
  logic [        OP_LO-1:0]            hi_last_l_r;
  logic [OP_HI+MEAN_HI-1:0]            hi_sum_h_r;
  logic [OP_LO+MEAN_HI-1:0]            hi_sum_l_r;

  always_comb begin
    for (int j = 0; j < MEAN_HI; j++) begin
      hi_row_h[j] = hi_r[MEAN_HI-1][j] ? operand_r[MEAN_HI-1][CF_W-1:OP_LO] : '0;
      hi_row_l[j] = hi_r[MEAN_HI-1][j] ? operand_r[MEAN_HI-1][OP_LO-1:0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      hi_pair_h_r[j] <= (OP_HI + 2)'(hi_row_h[2*j]) + ((OP_HI + 2)'(hi_row_h[2*j+1]) << 1);
      hi_pair_l_r[j] <= (OP_LO + 2)'(hi_row_l[2*j]) + ((OP_LO + 2)'(hi_row_l[2*j+1]) << 1);
    end
    hi_last_h_r <= hi_row_h[4];
    hi_last_l_r <= hi_row_l[4];

    hi_sum_h_r <= (OP_HI + MEAN_HI)'(hi_pair_h_r[0]) + ((OP_HI + MEAN_HI)'(hi_pair_h_r[1]) << 2)
        + ((OP_HI + MEAN_HI)'(hi_last_h_r) << 4);
    hi_sum_l_r <= (OP_LO + MEAN_HI)'(hi_pair_l_r[0]) + ((OP_LO + MEAN_HI)'(hi_pair_l_r[1]) << 2)
        + ((OP_LO + MEAN_HI)'(hi_last_l_r) << 4);

    o_early <= {
      hi_sum_h_r + (OP_HI + MEAN_HI)'(hi_sum_l_r[OP_LO+MEAN_HI-1:OP_LO]), hi_sum_l_r[OP_LO-1:0]
    };
  end

  // floor(m_lo * X / 64) = 16 * (m_lo * X_hi) + floor(m_lo * X_lo / 64)
  logic [      MEAN_LO-1:0][OP_HI-1:0] lo_row_h;
  logic [      MEAN_LO-1:0][OP_LO-1:0] lo_row_l;
  logic [              2:0][OP_HI+1:0] lo_pair_h_r;
  logic [              2:0][OP_LO+1:0] lo_pair_l_r;
  logic [OP_HI+MEAN_LO-1:0]            lo_sum_h_r;
  logic [        OP_LO-1:0]            lo_floor_r;

  always_comb begin
    for (int j = 0; j < MEAN_LO; j++) begin
      lo_row_h[j] = lo_r[MEAN_BITS-1][j] ? operand_r[MEAN_BITS-1][CF_W-1:OP_LO] : '0;
      lo_row_l[j] = lo_r[MEAN_BITS-1][j] ? operand_r[MEAN_BITS-1][OP_LO-1:0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 3; j++) begin
      lo_pair_h_r[j] <= (OP_HI + 2)'(lo_row_h[2*j]) + ((OP_HI + 2)'(lo_row_h[2*j+1]) << 1);
      lo_pair_l_r[j] <= (OP_LO + 2)'(lo_row_l[2*j]) + ((OP_LO + 2)'(lo_row_l[2*j+1]) << 1);
    end

    lo_sum_h_r <= (OP_HI + MEAN_LO)'(lo_pair_h_r[0]) + ((OP_HI + MEAN_LO)'(lo_pair_h_r[1]) << 2)
        + ((OP_HI + MEAN_LO)'(lo_pair_h_r[2]) << 4);
    lo_floor_r <= OP_LO'(((OP_LO + MEAN_LO)'(lo_pair_l_r[0]) + ((OP_LO + MEAN_LO)'(lo_pair_l_r[1]) << 2)
        + ((OP_LO + MEAN_LO)'(lo_pair_l_r[2]) << 4)) >> MEAN_LO);

    o_late <= {
      lo_sum_h_r + (OP_HI + MEAN_LO)'(lo_floor_r[OP_LO-1:OP_LO-MEAN_LO]),
      lo_floor_r[OP_LO-MEAN_LO-1:0]
    };
  end

  assign o_valid = valid_r[LATE_STAGE];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_fraction_below_one :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> i_num < i_den);
`endif

endmodule
