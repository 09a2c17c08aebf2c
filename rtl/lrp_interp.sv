module lrp_interp
  import lrp_pkg::*;
  import lrp_interp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_t       [CONTEXTS-1:0] i_ctx,
    input  logic                      i_valid,
    input  echo_cand_t                i_cand,
    output logic                      o_valid,
    output echo_meas_t                o_meas
);

  localparam int V_LO = 12;
  localparam int V_HI = V_W - V_LO;

  // stage at which the width meets the item
  localparam int WIDTH_STAGE = 17;

  // valid chain up to the sums
  logic   [SUM_STAGE:1] valid_r;
  carry_t [SUM_STAGE:1] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SUM_STAGE-1:1], i_valid};
    end
  end

  // stage 1: capture
  logic [WIN_BINS-1:0]             wvalid1_r;
  logic [WIN_BINS-1:0][ CNT_W-1:0] wh1_r;
  logic [WIN_BINS-1:0][RSUM_W-1:0] wr1_r;
  logic [WIN_BINS-1:0][  CF_W-1:0] wc1_r;
  logic [         1:0]             window1_r;
  logic                            fp1_r;

  always_ff @(posedge i_clk) begin
    carry_r[1].item.ctx      <= i_cand.ctx;
    carry_r[1].item.chan     <= i_cand.chan;
    carry_r[1].item.last     <= i_cand.last;
    carry_r[1].item.has_echo <= i_cand.has_echo;
    carry_r[1].item.rank     <= i_cand.rank;
    carry_r[1].item.flags    <= i_cand.flags;
    carry_r[1].item.bsum     <= i_cand.bsum;
    carry_r[1].item.pos      <= i_cand.pos;
    carry_r[1].drop          <= 1'b0;
    carry_r[1].sig           <= '0;
    carry_r[1].width         <= '0;
    wvalid1_r                <= i_cand.wvalid;
    wh1_r                    <= i_cand.wh;
    wr1_r                    <= i_cand.wr;
    wc1_r                    <= i_cand.wc;
    window1_r                <= i_ctx[i_cand.ctx].cfg.window;
    fp1_r                    <= i_ctx[i_cand.ctx].cfg.mode == MODE_FIRST_PHOTON;
  end

  // stage 1: used bins, halves of the background-corrected values and residual operands
  logic        [WIN_BINS-1:0]           used1;
  logic        [WIN_BINS-1:0][  V_LO:0] value_l1;
  logic signed [    V_HI-1:0]           value_h1  [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused1;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand1;
  logic        [WIN_BINS-1:0][    15:0] mean_num1;
  logic        [WIN_BINS-1:0][    15:0] mean_den1;
  logic signed [         3:0]           dsum1;
  logic        [         2:0]           count1;

  // v = 4 cf - B, each half without the borrow of the lower one
  always_comb begin
    dsum1  = '0;
    count1 = '0;
    for (int i = 0; i < WIN_BINS; i++) begin
      logic [BSUM_W-1:0] scaled;
      logic [BSUM_W-1:0] bsum;

      used1[i] = wvalid1_r[i] && (i >= 3 - int'(window1_r)) && (i <= 3 + int'(window1_r));
      scaled = used1[i] ? {wc1_r[i], 2'b0} : '0;
      bsum = used1[i] ? carry_r[1].item.bsum : '0;
      value_l1[i] = {1'b0, scaled[V_LO-1:0]} - {1'b0, bsum[V_LO-1:0]};
      value_h1[i] = $signed({1'b0, scaled[BSUM_W-1:V_LO]}) - $signed({1'b0, bsum[BSUM_W-1:V_LO]});
      cused1[i] = used1[i] ? wc1_r[i] : '0;
      if (!fp1_r) begin
        operand1[i]  = used1[i] ? CF_W'({wr1_r[i], 4'b0}) : '0;
        mean_num1[i] = 16'd1;
        mean_den1[i] = 16'd2;
      end else if (!used1[i] || wh1_r[i] == '0) begin
        operand1[i]  = cused1[i];
        mean_num1[i] = '0;
        mean_den1[i] = 16'd1;
      end else if ({1'b0, wr1_r[i]} >= {1'b0, wh1_r[i], 5'b0}) begin
        operand1[i]  = cused1[i];
        mean_num1[i] = 16'd2047;
        mean_den1[i] = 16'd2048;
      end else begin
        operand1[i]  = cused1[i];
        mean_num1[i] = 16'(wr1_r[i]);
        mean_den1[i] = {1'b0, wh1_r[i], 5'b0};
      end
      if (used1[i]) begin
        dsum1  = dsum1 + 4'(i - 3);
        count1 = count1 + 1'b1;
      end
    end
  end

  // stage 2
  logic        [WIN_BINS-1:0]           used2_r;
  logic        [WIN_BINS-1:0][  V_LO:0] value_l2_r;
  logic signed [    V_HI-1:0]           value_h2_r  [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused2_r;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand2_r;
  logic        [WIN_BINS-1:0][    15:0] mean_num2_r;
  logic        [WIN_BINS-1:0][    15:0] mean_den2_r;
  logic signed [         3:0]           dsum2_r;
  logic        [         2:0]           count2_r;
  logic        [         1:0]           window2_r;

  always_ff @(posedge i_clk) begin
    used2_r     <= used1;
    value_l2_r  <= value_l1;
    value_h2_r  <= value_h1;
    cused2_r    <= cused1;
    operand2_r  <= operand1;
    mean_num2_r <= mean_num1;
    mean_den2_r <= mean_den1;
    dsum2_r     <= dsum1;
    count2_r    <= count1;
    window2_r   <= window1_r;
  end

  // stage 3: values whole
  logic        [WIN_BINS-1:0]           used3_r;
  value_t                               value3_r    [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused3_r;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand3_r;
  logic        [WIN_BINS-1:0][    15:0] mean_num3_r;
  logic        [WIN_BINS-1:0][    15:0] mean_den3_r;
  logic signed [         3:0]           dsum3_r;
  logic        [         2:0]           count3_r;
  logic        [         1:0]           window3_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WIN_BINS; i++) begin
      value3_r[i] <= {value_h2_r[i] - V_HI'(value_l2_r[i][V_LO]), value_l2_r[i][V_LO-1:0]};
    end
    used3_r     <= used2_r;
    cused3_r    <= cused2_r;
    operand3_r  <= operand2_r;
    mean_num3_r <= mean_num2_r;
    mean_den3_r <= mean_den2_r;
    dsum3_r     <= dsum2_r;
    count3_r    <= count2_r;
    window3_r   <= window2_r;
  end

  // S0, S1x2 and the signal count
  logic             s0_le0;
  logic [SIG_W-1:0] sig;
  logic             sums_valid;
  s1_t              s1x2;
  s0_t              s0;

  lrp_interp_sums u_sums (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (valid_r[3]),
      .i_bsum    (carry_r[3].item.bsum),
      .i_value   (value3_r),
      .i_cused   (cused3_r),
      .i_operand (operand3_r),
      .i_mean_num(mean_num3_r),
      .i_mean_den(mean_den3_r),
      .i_dsum    (dsum3_r),
      .i_count   (count3_r),
      .o_valid   (sums_valid),
      .o_s1x2    (s1x2),
      .o_s0      (s0),
      .o_s0_le0  (s0_le0),
      .o_sig     (sig)
  );

  // pulse width
  logic               width_valid;
  logic [WIDTH_W-1:0] width;

  lrp_interp_width u_width (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_r[3]),
      .i_window(window3_r),
      .i_used  (used3_r),
      .i_value (value3_r),
      .o_valid (width_valid),
      .o_width (width)
  );

  // item fields up to the sums, which add the drop and the signal count
  carry_t carry_sums;

  for (genvar s = 2; s <= SUM_STAGE; s++) begin : g_carry
    if (s == WIDTH_STAGE + 1) begin : g_width
      always_ff @(posedge i_clk) begin
        carry_r[s]       <= carry_r[s-1];
        carry_r[s].width <= width;
      end
    end else begin : g_plain
      always_ff @(posedge i_clk) begin
        carry_r[s] <= carry_r[s-1];
      end
    end
  end

  always_comb begin
    carry_sums      = carry_r[SUM_STAGE];
    carry_sums.drop = carry_r[SUM_STAGE].item.has_echo && s0_le0;
    carry_sums.sig  = sig;
  end

  // centroid time and output
  lrp_interp_time u_time (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx  (i_ctx),
      .i_valid(valid_r[SUM_STAGE]),
      .i_carry(carry_sums),
      .i_s1x2 (s1x2),
      .i_s0   (s0),
      .o_valid(o_valid),
      .o_meas (o_meas)
  );

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_cand_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(i_cand));

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> i_ctx[i_cand.ctx].cfg.window != 2'd0);

  // An item in the cycle of a one-cycle reset is dropped, and the disable condition reads the reset
  // after the clock edge and misses that cycle, so the antecedent takes the sampled reset.
  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rst_n && i_valid |-> ##LATENCY o_valid);

  // the width and the sums reach the item at their own stages
  a_width_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) width_valid == valid_r[WIDTH_STAGE]);

  a_sums_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) sums_valid == valid_r[SUM_STAGE]);
`endif

endmodule
