module lrp_log #(
    parameter int IN_FRAC  = 16,
    parameter int OUT_FRAC = 12,
    parameter int OUT_W    = 20,
    parameter int TAG_W    = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [IN_FRAC:0] i_x,
    input  logic [TAG_W-1:0] i_tag,
    output logic             o_valid,
    output logic [OUT_W-1:0] o_y,
    output logic             o_zero,
    output logic [TAG_W-1:0] o_tag
);

  localparam int LATENCY = 6;

  localparam int IN_W = IN_FRAC + 1;
  localparam int EXP_W = $clog2(IN_W);
  localparam int MANT_W = 16;
  localparam int INDEX_W = 6;
  localparam int STEP_W = MANT_W - INDEX_W;
  localparam int BASE_W = 16;
  localparam int SLOPE_W = 11;
  localparam int ENTRY_W = BASE_W + SLOPE_W;
  localparam int STEP_LO_W = STEP_W / 2;
  localparam int INTERP_W = BASE_W + STEP_W;
  localparam int LN2_W = 16;
  localparam int SCALED_W = BASE_W + LN2_W;
  localparam int SUM_FRAC = 20;
  localparam int SUM_W = EXP_W + SUM_FRAC;
  localparam int DROP = SUM_FRAC - OUT_FRAC;
  localparam int RESULT_W = SUM_W - DROP;

  localparam logic [LN2_W-1:0] LN2_MANT = 16'd45426;
  localparam logic [SUM_W-1:0] LN2_EXP = SUM_W'(726817);
  localparam logic [SUM_W-1:0] HALF_OUT = SUM_W'(1) << (DROP - 1);
  localparam logic [STEP_W-1:0] HALF_STEP = STEP_W'(1) << (STEP_W - 1);

  if (IN_FRAC < 1 || OUT_FRAC < 1 || OUT_FRAC > MANT_W || OUT_W < 1 || TAG_W < 1) begin : g_bad_param
    $error("lrp_log: unsupported IN_FRAC, OUT_FRAC, OUT_W or TAG_W");
  end

  // log2(1 + i/64) and the step to the next entry, both in 2^-16
  function automatic logic [ENTRY_W-1:0] log_entry(input logic [INDEX_W-1:0] index);
    case (index)
      // begin table, written by rtl/gen/lrp_log_table.py
      6'd0:  log_entry = {16'd0, 11'd1466};
      6'd1:  log_entry = {16'd1466, 11'd1443};
      6'd2:  log_entry = {16'd2909, 11'd1422};
      6'd3:  log_entry = {16'd4331, 11'd1401};
      6'd4:  log_entry = {16'd5732, 11'd1380};
      6'd5:  log_entry = {16'd7112, 11'd1361};
      6'd6:  log_entry = {16'd8473, 11'd1341};
      6'd7:  log_entry = {16'd9814, 11'd1322};
      6'd8:  log_entry = {16'd11136, 11'd1304};
      6'd9:  log_entry = {16'd12440, 11'd1287};
      6'd10: log_entry = {16'd13727, 11'd1269};
      6'd11: log_entry = {16'd14996, 11'd1252};
      6'd12: log_entry = {16'd16248, 11'd1236};
      6'd13: log_entry = {16'd17484, 11'd1220};
      6'd14: log_entry = {16'd18704, 11'd1205};
      6'd15: log_entry = {16'd19909, 11'd1189};
      6'd16: log_entry = {16'd21098, 11'd1174};
      6'd17: log_entry = {16'd22272, 11'd1161};
      6'd18: log_entry = {16'd23433, 11'd1146};
      6'd19: log_entry = {16'd24579, 11'd1132};
      6'd20: log_entry = {16'd25711, 11'd1119};
      6'd21: log_entry = {16'd26830, 11'd1106};
      6'd22: log_entry = {16'd27936, 11'd1093};
      6'd23: log_entry = {16'd29029, 11'd1080};
      6'd24: log_entry = {16'd30109, 11'd1069};
      6'd25: log_entry = {16'd31178, 11'd1056};
      6'd26: log_entry = {16'd32234, 11'd1045};
      6'd27: log_entry = {16'd33279, 11'd1033};
      6'd28: log_entry = {16'd34312, 11'd1022};
      6'd29: log_entry = {16'd35334, 11'd1012};
      6'd30: log_entry = {16'd36346, 11'd1000};
      6'd31: log_entry = {16'd37346, 11'd990};
      6'd32: log_entry = {16'd38336, 11'd980};
      6'd33: log_entry = {16'd39316, 11'd970};
      6'd34: log_entry = {16'd40286, 11'd960};
      6'd35: log_entry = {16'd41246, 11'd950};
      6'd36: log_entry = {16'd42196, 11'd941};
      6'd37: log_entry = {16'd43137, 11'd931};
      6'd38: log_entry = {16'd44068, 11'd922};
      6'd39: log_entry = {16'd44990, 11'd914};
      6'd40: log_entry = {16'd45904, 11'd905};
      6'd41: log_entry = {16'd46809, 11'd896};
      6'd42: log_entry = {16'd47705, 11'd888};
      6'd43: log_entry = {16'd48593, 11'd879};
      6'd44: log_entry = {16'd49472, 11'd872};
      6'd45: log_entry = {16'd50344, 11'd863};
      6'd46: log_entry = {16'd51207, 11'd856};
      6'd47: log_entry = {16'd52063, 11'd848};
      6'd48: log_entry = {16'd52911, 11'd840};
      6'd49: log_entry = {16'd53751, 11'd833};
      6'd50: log_entry = {16'd54584, 11'd826};
      6'd51: log_entry = {16'd55410, 11'd819};
      6'd52: log_entry = {16'd56229, 11'd811};
      6'd53: log_entry = {16'd57040, 11'd805};
      6'd54: log_entry = {16'd57845, 11'd798};
      6'd55: log_entry = {16'd58643, 11'd791};
      6'd56: log_entry = {16'd59434, 11'd785};
      6'd57: log_entry = {16'd60219, 11'd778};
      6'd58: log_entry = {16'd60997, 11'd772};
      6'd59: log_entry = {16'd61769, 11'd765};
      6'd60: log_entry = {16'd62534, 11'd760};
      6'd61: log_entry = {16'd63294, 11'd753};
      6'd62: log_entry = {16'd64047, 11'd747};
      6'd63: log_entry = {16'd64794, 11'd742};
      // end table
    endcase
  endfunction

  // control pipeline
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] zero_r;
  logic [LATENCY-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    zero_r <= {zero_r[LATENCY-2:0], ~|i_x};
    tag_r  <= {tag_r[LATENCY-2:0], i_tag};
  end

  // normalise
  logic [  EXP_W-1:0] lead;
  logic [  EXP_W-1:0] shift;
  logic [IN_FRAC-1:0] normal;
  logic [IN_FRAC-1:0] fraction;
  logic [ MANT_W-1:0] mantissa;

  always_comb begin
    lead = '0;
    for (int b = 1; b < IN_W; b++) begin
      if (i_x[b]) begin
        lead = EXP_W'(b);
      end
    end
  end

  assign shift = EXP_W'(IN_FRAC) - lead;
  assign normal = IN_FRAC'(i_x << shift);

  // inputs above 1.0 are read as 1.0
  assign fraction = i_x[IN_FRAC] ? '0 : normal;

  if (IN_FRAC >= MANT_W) begin : g_mant_cut
    assign mantissa = fraction[IN_FRAC-1-:MANT_W];
  end else begin : g_mant_pad
    assign mantissa = {fraction, (MANT_W - IN_FRAC)'(0)};
  end

  logic [ EXP_W-1:0] norm_exp_r;
  logic [MANT_W-1:0] norm_mant_r;

  always_ff @(posedge i_clk) begin
    norm_exp_r  <= shift;
    norm_mant_r <= mantissa;
  end

  // table lookup
  logic [  SUM_W-1:0] table_exp_r;
  logic [ BASE_W-1:0] table_base_r;
  logic [SLOPE_W-1:0] table_slope_r;
  logic [ STEP_W-1:0] table_step_r;

  // the exponent has few bits, so this product reduces to a small constant table
  always_ff @(posedge i_clk) begin
    table_exp_r <= SUM_W'(norm_exp_r) * LN2_EXP + HALF_OUT;
    {table_base_r, table_slope_r} <= log_entry(norm_mant_r[MANT_W-1-:INDEX_W]);
    table_step_r <= norm_mant_r[STEP_W-1:0];
  end

  // interpolation multiply, as two products on the halves of the step
  localparam int PART_W = SLOPE_W + STEP_W - STEP_LO_W;

  logic [ SUM_W-1:0] product_exp_r;
  logic [BASE_W-1:0] product_base_r;
  logic [PART_W-1:0] product_lo_r;
  logic [PART_W-1:0] product_hi_r;

  always_ff @(posedge i_clk) begin
    product_exp_r  <= table_exp_r;
    product_base_r <= table_base_r;
    product_lo_r   <= PART_W'(table_slope_r) * PART_W'(table_step_r[STEP_LO_W-1:0]);
    product_hi_r   <= PART_W'(table_slope_r) * PART_W'(table_step_r[STEP_W-1:STEP_LO_W]);
  end

  // interpolation add
  logic [ SUM_W-1:0] mant_exp_r;
  logic [BASE_W-1:0] mant_log_r;
  logic [BASE_W-1:0] interp;

  // the rounding half takes the empty low bits of the base
  assign interp = BASE_W'(({product_base_r, HALF_STEP} + INTERP_W'(product_lo_r)
      + (INTERP_W'(product_hi_r) << STEP_LO_W)) >> STEP_W);

  always_ff @(posedge i_clk) begin
    mant_exp_r <= product_exp_r;
    mant_log_r <= interp;
  end

  // scale by ln 2 with the constant split at the shift, because the whole part gives an exact
  // multiple of T that can leave the exponent term at once, and only the fraction part is rounded
  localparam int LN2_SHIFT = SCALED_W - SUM_FRAC;
  localparam logic [LN2_W-1:0] LN2_WHOLE = LN2_MANT >> LN2_SHIFT;
  localparam logic [LN2_W-1:0] LN2_FRAC = LN2_MANT & ((LN2_W'(1) << LN2_SHIFT) - 1'b1);

  logic [ SUM_W-1:0] scaled_exp_r;
  logic [BASE_W-1:0] scaled_r;

  always_ff @(posedge i_clk) begin
    scaled_exp_r <= mant_exp_r - SUM_W'(mant_log_r) * SUM_W'(LN2_WHOLE);
    scaled_r     <= BASE_W'((SCALED_W'(mant_log_r) * SCALED_W'(LN2_FRAC)) >> LN2_SHIFT);
  end

  // subtract, round and saturate
  logic [RESULT_W-1:0] result;
  logic [   OUT_W-1:0] result_sat;

  assign result = RESULT_W'((scaled_exp_r - SUM_W'(scaled_r)) >> DROP);

  if (OUT_W >= RESULT_W) begin : g_no_sat
    assign result_sat = zero_r[LATENCY-2] ? '1 : OUT_W'(result);
  end else begin : g_sat
    logic over;
    assign over = |result[RESULT_W-1:OUT_W];
    assign result_sat = (zero_r[LATENCY-2] || over) ? '1 : result[OUT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    o_y <= result_sat;
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_zero  = zero_r[LATENCY-1];
  assign o_tag   = tag_r[LATENCY-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_x_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(i_x));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      valid_r[LATENCY-3] && !zero_r[LATENCY-3]
          |-> mant_exp_r >= SUM_W'((SCALED_W'(mant_log_r) * SCALED_W'(LN2_MANT)) >> LN2_SHIFT));
`endif

endmodule
