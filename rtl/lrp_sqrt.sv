module lrp_sqrt #(
    parameter int IN_W  = 32,
    parameter int TAG_W = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [  IN_W-1:0] i_x,
    input  logic [ TAG_W-1:0] i_tag,
    output logic              o_valid,
    output logic [IN_W/2-1:0] o_root,
    output logic [ TAG_W-1:0] o_tag
);

  localparam int OUT_W = IN_W / 2;
  localparam int LATENCY = OUT_W;
  localparam int REM_W = OUT_W + 1;
  localparam int TRIAL_W = OUT_W + 4;

  if (IN_W < 4 || IN_W % 2 != 0 || TRIAL_W > 32 || TAG_W < 1) begin : g_bad_param
    $error("lrp_sqrt: IN_W must be even, 4 to 56, and TAG_W positive");
  end

  logic [LATENCY-1:0]            valid_r;
  logic [LATENCY-1:0][OUT_W-1:0] root_r;
  logic [LATENCY-2:0][REM_W-1:0] rem_r;
  logic [LATENCY-1:0][TAG_W-1:0] tag_r;

  // stage k takes radicand bits 2(OUT_W-k)-1 and 2(OUT_W-k)-2 and finds root bit OUT_W-1-k
  for (genvar k = 0; k < OUT_W; k++) begin : g_stage
    localparam int REST_W = IN_W - 2 * k;

    logic               valid_in;
    logic [  OUT_W-1:0] root_in;
    logic [  REM_W-1:0] rem_in;
    logic [  TAG_W-1:0] tag_in;
    logic [ REST_W-1:0] rest_in;
    logic [  REM_W+1:0] shifted;
    logic [TRIAL_W-1:0] trial;
    logic               fits;

    if (k == 0) begin : g_first
      assign valid_in = i_valid;
      assign root_in  = '0;
      assign rem_in   = '0;
      assign tag_in   = i_tag;
      assign rest_in  = i_x;
    end else begin : g_next
      assign valid_in = valid_r[k-1];
      assign root_in  = root_r[k-1];
      assign rem_in   = rem_r[k-1];
      assign tag_in   = tag_r[k-1];
      assign rest_in  = g_stage[k-1].g_rest.rest_r;
    end

    // restoring step, subtract 4 * root + 1
    assign shifted = {rem_in, rest_in[REST_W-1-:2]};
    assign trial   = {1'b0, shifted} - {2'b00, root_in, 2'b01};
    assign fits    = ~trial[TRIAL_W-1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[k] <= 1'b0;
      end else begin
        valid_r[k] <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      root_r[k] <= OUT_W'({root_in, fits});
      tag_r[k]  <= tag_in;
    end

    if (k < OUT_W - 1) begin : g_rest
      logic [REST_W-3:0] rest_r;

      always_ff @(posedge i_clk) begin
        rem_r[k] <= fits ? trial[REM_W-1:0] : shifted[REM_W-1:0];
        rest_r   <= rest_in[REST_W-3:0];
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_root  = root_r[LATENCY-1];
  assign o_tag   = tag_r[LATENCY-1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_x_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(i_x));
`endif

endmodule
