module lrp_ram_2p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_param
    $error("lrp_ram_2p: DEPTH must be at least 2 and WIDTH at least 1");
  end

  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] mem_r          [DEPTH];
    logic             write_in_range;
    logic             read_in_range;

    // addresses past a depth that is not a power of two write nothing and read zero
    if (DEPTH == 2 ** ADDR_W) begin : g_full
      assign write_in_range = 1'b1;
      assign read_in_range  = 1'b1;
    end else begin : g_partial
      assign write_in_range = i_waddr < ADDR_W'(DEPTH);
      assign read_in_range  = i_raddr < ADDR_W'(DEPTH);
    end

    // a read of the address being written takes the old word, as the macro does
    always_ff @(posedge i_clk) begin
      if (i_we && write_in_range) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= read_in_range ? mem_r[i_raddr] : '0;
      end
    end
  end else if (DEPTH <= 64) begin : g_macro_64x64
    localparam int MACRO_ADDR_W = 6;
    localparam int MACRO_W = 64;
    localparam int MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int ALL_W = MACROS * MACRO_W;

    // lint waiver: the spare macro bits are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ALL_W-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ALL_W-1:0] macro_wdata;

    always_comb begin
      macro_waddr = '0;
      macro_waddr[ADDR_W-1:0] = i_waddr;
      macro_raddr = '0;
      macro_raddr[ADDR_W-1:0] = i_raddr;
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = i_wdata;
    end

    for (genvar slice = 0; slice < MACROS; slice++) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (macro_raddr),
          .rdata_out(macro_rdata[slice*MACRO_W+:MACRO_W]),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata[slice*MACRO_W+:MACRO_W]),
          .wmask_in ('1)
      );
    end

    assign o_rdata = macro_rdata[WIDTH-1:0];
  end else begin : g_no_macro
    $error("lrp_ram_2p: no macro holds %0d words of %0d bits", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // The word each read must return, from a copy of the writes. The wrapper has no reset, so the checker
  // starts from declared values.
  /* verilator lint_off PROCASSINIT */
  logic [WIDTH-1:0] copy_r              [DEPTH];
  logic [DEPTH-1:0] copy_written_r = '0;
  logic             read_r = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic             expect_known_r;
  logic [WIDTH-1:0] expect_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_re === 1'b1;
    if (i_re === 1'b1) begin
      expect_known_r <= copy_written_r[i_raddr];
      expect_r       <= copy_r[i_raddr];
    end
    if (i_we === 1'b1) begin
      copy_r[i_waddr]         <= i_wdata;
      copy_written_r[i_waddr] <= 1'b1;
    end
  end

  a_write_address_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));

  a_read_address_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));

  // a read in the cycle of a write to its address returns the word from before that write
  a_read_word :
  assert property (@(posedge i_clk) read_r && expect_known_r |-> o_rdata === expect_r);

  if (DEPTH != 2 ** ADDR_W) begin : g_addr_check
    a_write_address_in_range :
    assert property (@(posedge i_clk) i_we |-> i_waddr <= ADDR_W'(DEPTH - 1));

    a_read_address_in_range :
    assert property (@(posedge i_clk) i_re |-> i_raddr <= ADDR_W'(DEPTH - 1));
  end
`endif

endmodule
