module lrp_regs_count
  import lrp_pkg::*;
#(
    parameter int unsigned COUNTERS = 17
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_clear,
    input  cnt_inc_t                                                i_cnt,
    input  logic     [           BANKS-1:0][            HITS_W-1:0] i_sat_events,
    input  logic                                                    i_point_close,
    input  logic                                                    i_ref_missing_inc,
    input  logic                                                    i_ref_double_inc,
    input  logic                                                    i_drop_inc,
    input  logic     [COINC_DROP_INC_W-1:0]                         i_coinc_drop_inc,
    input  logic     [      PROC_LANES-1:0][LOCAL_REJECT_INC_W-1:0] i_local_reject_inc,
    output logic     [        COUNTERS-1:0][                  31:0] o_value
);

  localparam int unsigned SAT_SUM_W = 6;
  localparam int unsigned REJECT_SUM_W = $clog2(PROC_LANES * CANDIDATES + 1);

  typedef enum int unsigned {
    CNT_ACCEPTED,
    CNT_TAG_ERR,
    CNT_CHAN_ERR,
    CNT_TDC_ERR,
    CNT_GATED,
    CNT_DISARMED,
    CNT_SATURATED,
    CNT_MARKER_ERR,
    CNT_MARKER_DISARMED,
    CNT_OVERRUN,
    CNT_POINTS,
    CNT_REF_MISSING,
    CNT_REF_DOUBLE,
    CNT_ZOOM_GUARD,
    CNT_ZOOM_OUT,
    CNT_DROP,
    CNT_COINC_DROP,
    CNT_LOCAL_REJECT,
    COUNTER_KINDS
  } counter_e;

  if (COUNTER_KINDS != COUNTERS) begin : g_bad_param
    $error("lrp_regs_count: COUNTERS must match the counter list");
  end

  // saturated hits of all banks, one cycle late
  logic [SAT_SUM_W-1:0] sat_sum;

  always_comb begin
    sat_sum = '0;
    for (int b = 0; b < BANKS; b++) begin
      sat_sum = sat_sum + SAT_SUM_W'(i_sat_events[b]);
    end
  end

  logic [SAT_SUM_W-1:0] sat_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_sum_r <= '0;
    end else begin
      sat_sum_r <= sat_sum;
    end
  end

  // rejected entries of all lanes, one cycle late
  logic [REJECT_SUM_W-1:0] reject_sum;
  logic [REJECT_SUM_W-1:0] reject_sum_r;

  always_comb begin
    reject_sum = '0;
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      reject_sum = reject_sum + REJECT_SUM_W'(i_local_reject_inc[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_sum_r <= '0;
    end else begin
      reject_sum_r <= reject_sum;
    end
  end

  // increments
  localparam int unsigned INC_W = SAT_SUM_W > REJECT_SUM_W ? SAT_SUM_W : REJECT_SUM_W;

  logic [COUNTERS-1:0][INC_W-1:0] increment;

  always_comb begin
    increment = '0;
    increment[CNT_ACCEPTED] = INC_W'(i_cnt.accepted);
    increment[CNT_TAG_ERR] = INC_W'(i_cnt.tag_err);
    increment[CNT_CHAN_ERR] = INC_W'(i_cnt.chan_err);
    increment[CNT_TDC_ERR] = INC_W'(i_cnt.tdc_err);
    increment[CNT_GATED] = INC_W'(i_cnt.gated);
    increment[CNT_DISARMED] = INC_W'(i_cnt.disarmed);
    increment[CNT_SATURATED] = INC_W'(sat_sum_r);
    increment[CNT_MARKER_ERR] = INC_W'(i_cnt.marker_err);
    increment[CNT_MARKER_DISARMED] = INC_W'(i_cnt.marker_disarmed);
    increment[CNT_OVERRUN] = INC_W'(i_cnt.overrun);
    increment[CNT_POINTS] = INC_W'(i_point_close);
    increment[CNT_REF_MISSING] = INC_W'(i_ref_missing_inc);
    increment[CNT_REF_DOUBLE] = INC_W'(i_ref_double_inc);
    increment[CNT_ZOOM_GUARD] = INC_W'(i_cnt.zoom_guard);
    increment[CNT_ZOOM_OUT] = INC_W'(i_cnt.zoom_out);
    increment[CNT_DROP] = INC_W'(i_drop_inc);
    increment[CNT_COINC_DROP] = INC_W'(i_coinc_drop_inc);
    increment[CNT_LOCAL_REJECT] = reject_sum_r;
  end

  // increments and clear, registered together so that a clear still keeps the increment of its cycle
  logic [COUNTERS-1:0][INC_W-1:0] increment_r;
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      increment_r <= '0;
      clear_r <= 1'b0;
    end else begin
      increment_r <= increment;
      clear_r <= i_clear;
    end
  end

  // saturating counters
  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = 32 - LOW_W;

  for (genvar n = 0; n < COUNTERS; n++) begin : g_counter
    logic [31:0] value_r;
    logic [LOW_W:0] low_sum;
    logic [HIGH_W:0] high_next;
    logic [31:0] sum;

    // carry select: the high part is incremented beside the low sum, so no carry runs through all 32 bits
    assign low_sum = {1'b0, value_r[LOW_W-1:0]} + (LOW_W + 1)'(increment_r[n]);
    assign high_next = {1'b0, value_r[31:LOW_W]} + (HIGH_W + 1)'(1);
    assign sum = low_sum[LOW_W] ? {high_next[HIGH_W-1:0], low_sum[LOW_W-1:0]} : {value_r[31:LOW_W], low_sum[LOW_W-1:0]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        value_r <= '0;
      end else if (clear_r) begin
        value_r <= 32'(increment_r[n]);
      end else if (low_sum[LOW_W] && high_next[HIGH_W]) begin
        value_r <= '1;
      end else begin
        value_r <= sum;
      end
    end

    assign o_value[n] = value_r;
  end

`ifndef SYNTHESIS
  a_increments_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_cnt.accepted <= 3'd4 && i_cnt.tag_err <= 3'd4 && i_cnt.chan_err <= 3'd4
      && i_cnt.tdc_err <= 3'd4 && i_cnt.gated <= 3'd4 && i_cnt.disarmed <= 3'd4
      && i_cnt.zoom_guard <= 3'd4 && i_cnt.zoom_out <= 3'd4
      && i_coinc_drop_inc <= COINC_DROP_INC_W'(CANDIDATES));

  for (genvar lane = 0; lane < PROC_LANES; lane++) begin : g_reject_in_range
    a_reject_in_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        i_local_reject_inc[lane] <= LOCAL_REJECT_INC_W'(CANDIDATES));
  end

  // The previous value is compared only across a cycle out of reset and without a clear, because
  // a reset of one cycle clears the counters while the property over two cycles is still open.
  logic [31:0] accepted_prev_r;
  logic        accepted_prev_ok_r;

  always_ff @(posedge i_clk) begin
    accepted_prev_r    <= o_value[CNT_ACCEPTED];
    accepted_prev_ok_r <= i_rst_n === 1'b1 && !clear_r;
  end

  a_counters_monotonic :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      accepted_prev_ok_r |-> o_value[CNT_ACCEPTED] >= accepted_prev_r);
`endif

endmodule
