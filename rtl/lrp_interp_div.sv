module lrp_interp_div #(
    parameter int NUM_W = 37,
    parameter int DEN_W = 22,
    parameter int QUO_W = 21,
    parameter int TAG_W = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    input  logic [TAG_W-1:0] i_tag,
    output logic             o_valid,
    output logic [  QUO_W:0] o_quo,
    output logic [TAG_W-1:0] o_tag
);

  localparam int LATENCY = QUO_W;
  localparam int TOP_W = NUM_W - QUO_W;
  localparam int LOW_W = (DEN_W + 1) / 2;
  localparam int HIGH_W = DEN_W + 1 - LOW_W;

  if (TOP_W < 1 || TOP_W > DEN_W || QUO_W < 2 || TAG_W < 1) begin : g_bad_param
    $error("lrp_interp_div: unsupported NUM_W, DEN_W, QUO_W or TAG_W");
  end

  // a quotient of 2^QUO_W or more is known from the top numerator bits alone
  logic saturated;

  assign saturated = {{(DEN_W - TOP_W) {1'b0}}, i_num[NUM_W-1:QUO_W]} >= i_den;

  // stage k holds the numerator bits not yet used above the quotient bits found so far;
  // without saturation the top bits are below the divisor and start as the remainder
  logic [LATENCY-1:0]            valid_r;
  logic [LATENCY-1:0]            sat_r;
  logic [LATENCY-1:0][QUO_W-1:0] work_r;
  logic [LATENCY-2:0][DEN_W-1:0] rem_r;
  logic [LATENCY-2:0][DEN_W-1:0] den_r;
  logic [LATENCY-1:0][TAG_W-1:0] tag_r;

  for (genvar k = 0; k < LATENCY; k++) begin : g_stage
    logic             valid_in;
    logic             sat_in;
    logic [QUO_W-1:0] work_in;
    logic [DEN_W-1:0] rem_in;
    logic [DEN_W-1:0] den_in;
    logic [TAG_W-1:0] tag_in;
    logic [  DEN_W:0] shifted;
    logic [  LOW_W:0] low;
    logic [ HIGH_W:0] high_keep;
    logic [ HIGH_W:0] high_borrow;
    logic             fits;

    if (k == 0) begin : g_first
      assign valid_in = i_valid;
      assign sat_in   = saturated;
      assign work_in  = i_num[QUO_W-1:0];
      assign rem_in   = DEN_W'(i_num[NUM_W-1:QUO_W]);
      assign den_in   = i_den;
      assign tag_in   = i_tag;
    end else begin : g_next
      assign valid_in = valid_r[k-1];
      assign sat_in   = sat_r[k-1];
      assign work_in  = work_r[k-1];
      assign rem_in   = rem_r[k-1];
      assign den_in   = den_r[k-1];
      assign tag_in   = tag_r[k-1];
    end

    // restoring step, the upper half of the trial subtraction taken for both borrows
    assign shifted = {rem_in, work_in[QUO_W-1]};
    assign low = {1'b0, shifted[LOW_W-1:0]} - {1'b0, den_in[LOW_W-1:0]};
    assign high_keep = {1'b0, shifted[DEN_W:LOW_W]} - {2'b00, den_in[DEN_W-1:LOW_W]};
    assign high_borrow = {1'b0, shifted[DEN_W:LOW_W]} - {2'b00, den_in[DEN_W-1:LOW_W]}
        - (HIGH_W + 1)'(1);
    assign fits = low[LOW_W] ? !high_borrow[HIGH_W] : !high_keep[HIGH_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[k] <= 1'b0;
      end else begin
        valid_r[k] <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      sat_r[k]  <= sat_in;
      work_r[k] <= {work_in[QUO_W-2:0], fits};
      tag_r[k]  <= tag_in;
    end

    if (k < LATENCY - 1) begin : g_rem
      logic [HIGH_W-1:0] high;

      assign high = low[LOW_W] ? high_borrow[HIGH_W-1:0] : high_keep[HIGH_W-1:0];

      always_ff @(posedge i_clk) begin
        rem_r[k] <= fits ? DEN_W'({high, low[LOW_W-1:0]}) : DEN_W'(shifted);
        den_r[k] <= den_in;
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_quo   = sat_r[LATENCY-1] ? {1'b1, {QUO_W{1'b0}}} : {1'b0, work_r[LATENCY-1]};
  assign o_tag   = tag_r[LATENCY-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_operands_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(
      {i_num, i_den}
  ));
`endif

endmodule
