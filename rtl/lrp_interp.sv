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

  localparam int LATENCY = 63;

  // stages at which the width and the sums meet the item
  localparam int SIG_STAGE = 6;
  localparam int WIDTH_STAGE = 15;
  localparam int SUM_STAGE = 20;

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

  // stage 1: used bins and background-corrected values
  logic        [WIN_BINS-1:0]           used1;
  value_t                               value1    [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused1;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand1;
  logic        [WIN_BINS-1:0][    15:0] mean_num1;
  logic        [WIN_BINS-1:0][    15:0] mean_den1;
  logic signed [         3:0]           dsum1;
  logic        [         2:0]           count1;

  always_comb begin
    dsum1  = '0;
    count1 = '0;
    for (int i = 0; i < WIN_BINS; i++) begin
      used1[i] = wvalid1_r[i] && (i >= 3 - int'(window1_r)) && (i <= 3 + int'(window1_r));
      value1[i] = used1[i] ?
          $signed({2'b00, wc1_r[i], 2'b0}) - $signed({2'b00, carry_r[1].item.bsum}) : '0;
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
  value_t                               value2_r    [WIN_BINS];
  logic        [WIN_BINS-1:0][CF_W-1:0] cused2_r;
  logic        [WIN_BINS-1:0][CF_W-1:0] operand2_r;
  logic        [WIN_BINS-1:0][    15:0] mean_num2_r;
  logic        [WIN_BINS-1:0][    15:0] mean_den2_r;
  logic signed [         3:0]           dsum2_r;
  logic        [         2:0]           count2_r;
  logic        [         1:0]           window2_r;

  always_ff @(posedge i_clk) begin
    used2_r     <= used1;
    value2_r    <= value1;
    cused2_r    <= cused1;
    operand2_r  <= operand1;
    mean_num2_r <= mean_num1;
    mean_den2_r <= mean_den1;
    dsum2_r     <= dsum1;
    count2_r    <= count1;
    window2_r   <= window1_r;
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
      .i_valid   (valid_r[2]),
      .i_bsum    (carry_r[2].item.bsum),
      .i_value   (value2_r),
      .i_cused   (cused2_r),
      .i_operand (operand2_r),
      .i_mean_num(mean_num2_r),
      .i_mean_den(mean_den2_r),
      .i_dsum    (dsum2_r),
      .i_count   (count2_r),
      .o_s0_le0  (s0_le0),
      .o_sig     (sig),
      .o_valid   (sums_valid),
      .o_s1x2    (s1x2),
      .o_s0      (s0)
  );

  // pulse width
  logic               width_valid;
  logic [WIDTH_W-1:0] width;

  lrp_interp_width u_width (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_r[2]),
      .i_window(window2_r),
      .i_used  (used2_r),
      .i_value (value2_r),
      .o_valid (width_valid),
      .o_width (width)
  );

  // item fields up to the sums
  for (genvar s = 2; s <= SUM_STAGE; s++) begin : g_carry
    if (s == SIG_STAGE) begin : g_sig
      always_ff @(posedge i_clk) begin
        carry_r[s]      <= carry_r[s-1];
        carry_r[s].drop <= carry_r[s-1].item.has_echo && s0_le0;
        carry_r[s].sig  <= sig;
      end
    end else if (s == WIDTH_STAGE + 1) begin : g_width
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

  // centroid time and output
  lrp_interp_time u_time (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctx  (i_ctx),
      .i_valid(valid_r[SUM_STAGE]),
      .i_carry(carry_r[SUM_STAGE]),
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

  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> ##LATENCY o_valid);

  // the width and the sums reach the item at their own stages
  a_width_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) width_valid == valid_r[WIDTH_STAGE]);

  a_sums_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) sums_valid == valid_r[SUM_STAGE]);
`endif

endmodule
