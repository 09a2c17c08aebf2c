module lrp_div #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 16,
    parameter int TAG_W = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    input  logic [TAG_W-1:0] i_tag,
    output logic             o_valid,
    output logic [NUM_W-1:0] o_quo,
    output logic [DEN_W-1:0] o_rem,
    output logic [TAG_W-1:0] o_tag,
    output logic             o_div0
);

  localparam int LATENCY = NUM_W;

  if (NUM_W < 2 || DEN_W < 1 || DEN_W > 31 || TAG_W < 1) begin : g_bad_param
    $error("lrp_div: unsupported NUM_W, DEN_W or TAG_W");
  end

  // stage k holds the unused numerator bits above the quotient bits found so far
  logic [NUM_W-1:0]            valid_r;
  logic [NUM_W-1:0]            div0_r;
  logic [NUM_W-1:0][NUM_W-1:0] work_r;
  logic [NUM_W-1:0][DEN_W-1:0] rem_r;
  logic [NUM_W-2:0][DEN_W-1:0] den_r;
  logic [NUM_W-1:0][TAG_W-1:0] tag_r;

  for (genvar k = 0; k < NUM_W; k++) begin : g_stage
    logic             valid_in;
    logic             div0_in;
    logic [NUM_W-1:0] work_in;
    logic [DEN_W-1:0] rem_in;
    logic [DEN_W-1:0] den_in;
    logic [TAG_W-1:0] tag_in;
    logic [  DEN_W:0] shifted;
    logic [DEN_W+1:0] trial;
    logic             fits;

    if (k == 0) begin : g_first
      assign valid_in = i_valid;
      assign div0_in  = ~|i_den;
      assign work_in  = i_num;
      assign rem_in   = '0;
      assign den_in   = i_den;
      assign tag_in   = i_tag;
    end else begin : g_next
      assign valid_in = valid_r[k-1];
      assign div0_in  = div0_r[k-1];
      assign work_in  = work_r[k-1];
      assign rem_in   = rem_r[k-1];
      assign den_in   = den_r[k-1];
      assign tag_in   = tag_r[k-1];
    end

    // restoring step
    assign shifted = {rem_in, work_in[NUM_W-1]};
    assign trial   = {1'b0, shifted} - {2'b00, den_in};
    assign fits    = ~trial[DEN_W+1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[k] <= 1'b0;
      end else begin
        valid_r[k] <= valid_in;
      end
    end

    // with a zero divisor every step fits, so the quotient fills with ones
    always_ff @(posedge i_clk) begin
      div0_r[k] <= div0_in;
      work_r[k] <= {work_in[NUM_W-2:0], fits};
      rem_r[k]  <= fits ? trial[DEN_W-1:0] : shifted[DEN_W-1:0];
      tag_r[k]  <= tag_in;
    end

    if (k < NUM_W - 1) begin : g_den
      always_ff @(posedge i_clk) begin
        den_r[k] <= den_in;
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_quo   = work_r[LATENCY-1];
  assign o_rem   = rem_r[LATENCY-1];
  assign o_tag   = tag_r[LATENCY-1];
  assign o_div0  = div0_r[LATENCY-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_operands_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(
      {i_num, i_den}
  ));
`endif

endmodule
