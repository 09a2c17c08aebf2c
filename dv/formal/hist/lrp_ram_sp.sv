// Stands in for rtl/lrp_ram_sp.sv in the proof and in hist_fv_sim, with the same ports and
// timing. Every read may come back with one bit flipped, which the ECC wrapper must correct.
module lrp_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  // read flip, at most one bit
  logic [WIDTH-1:0] read_flip;

`ifdef FORMAL
  // The proof gives one free mask per cycle to every read of that cycle. A variable left
  // undriven here would become a constant x, free anew at every use, so the mask comes from the
  // harness.
  assign read_flip = WIDTH'(lrp_hist_fv.i_read_flip);
`else
  always_ff @(posedge i_clk) begin
    read_flip <= '0;
    if ($urandom_range(0, 3) == 0) begin
      read_flip[$urandom_range(0, WIDTH-1)] <= 1'b1;
    end
  end
`endif

  // flop array, read one cycle after the access
  if (1) begin : g_flop
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  // output register, loaded only by a read, with the flip
  logic read_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      o_rdata <= g_flop.rdata_r ^ read_flip;
    end
  end

endmodule
