module lrp_reset
  import lrp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic [ RST_LEAVES-1:0] o_rst_n,
    output logic [PORT_GROUPS-1:0] o_port_en
);

  // root
  logic root_rst_n;

  lrp_reset_sync u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(root_rst_n)
  );

  // leaves
  // Every unit has a reset register of its own, and every group of handshake
  // outputs an enable register with the same input, which is therefore low in
  // exactly the cycles in which its unit is in reset. The copies are kept,
  // because synthesis would otherwise merge registers of equal input into one
  // net across the die. Like the root they carry no reset.
  (* keep *)logic [ RST_LEAVES-1:0] leaf_rst_n_r;
  (* keep *)logic [PORT_GROUPS-1:0] port_en_r;

  always_ff @(posedge i_clk) begin
    leaf_rst_n_r <= {RST_LEAVES{root_rst_n}};
    port_en_r    <= {PORT_GROUPS{root_rst_n}};
  end

  assign o_rst_n   = leaf_rst_n_r;
  assign o_port_en = port_en_r;

  // assertions
`ifndef SYNTHESIS
  if (RESET_LATENCY != 2) begin : g_bad_latency
    $error("lrp_reset: the tree is two registers deep, RESET_LATENCY must be 2");
  end

  a_latency :
  assert property (@(posedge i_clk) ##RESET_LATENCY o_rst_n === {RST_LEAVES{$past(
      i_rst_n, RESET_LATENCY
  )}});

  a_port_en_equal :
  assert property (@(posedge i_clk) ##RESET_LATENCY o_port_en === {PORT_GROUPS{o_rst_n[0]}});
`endif

endmodule
