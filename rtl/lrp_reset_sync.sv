module lrp_reset_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // The port reset is synchronous to i_clk, so one register is enough. It has no
  // reset of its own, because it is the reset, and holds the port's value one
  // cycle later from the first edge on.
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign o_rst_n = rst_n_r;

  // assertions
`ifndef SYNTHESIS
  a_one_cycle :
  assert property (@(posedge i_clk) ##1 o_rst_n === $past(i_rst_n));
`endif

endmodule
