module lrp_upset_hook (
    input logic clk,
    input longint cycle
);
  import lrp_upset_pkg::*;

  // writes of the cycle that ended at the last rising edge
  always @(negedge clk) begin
    #0.2;
    upset.settle(cycle - 1);
  end
endmodule
