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

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_param
    $error("lrp_ram_sp: DEPTH must be at least 2 and WIDTH at least 1");
  end

  // array read, one cycle after the access
  logic [WIDTH-1:0] array_rdata;

  if (!USE_MACRO) begin : g_flop
    logic [WIDTH-1:0] mem_r    [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic             in_range;

    // addresses past a depth that is not a power of two write nothing and read zero
    if (DEPTH == 2 ** ADDR_W) begin : g_full
      assign in_range = 1'b1;
    end else begin : g_partial
      assign in_range = i_addr < ADDR_W'(DEPTH);
    end

    always_ff @(posedge i_clk) begin
      if (i_en && i_we && in_range) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= in_range ? mem_r[i_addr] : '0;
      end
    end

    assign array_rdata = rdata_r;
  end else if (DEPTH <= 256 && WIDTH <= 32) begin : g_macro_256x32
    localparam int MACRO_ADDR_W = 8;
    localparam int MACRO_W = 32;

    // lint waiver: the spare macro bits are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [MACRO_W-1:0] macro_wdata;

    always_comb begin
      macro_addr = '0;
      macro_addr[ADDR_W-1:0] = i_addr;
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = i_wdata;
    end

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(macro_addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );

    assign array_rdata = macro_rdata[WIDTH-1:0];
  end else if (DEPTH <= 2048 && WIDTH <= 39) begin : g_macro_2048x39
    localparam int MACRO_ADDR_W = 11;
    localparam int MACRO_W = 39;

    // lint waiver: the spare macro bits are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [MACRO_W-1:0] macro_wdata;

    always_comb begin
      macro_addr = '0;
      macro_addr[ADDR_W-1:0] = i_addr;
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = i_wdata;
    end

    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(macro_addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );

    assign array_rdata = macro_rdata[WIDTH-1:0];
  end else begin : g_no_macro
    $error("lrp_ram_sp: no macro holds %0d words of %0d bits", DEPTH, WIDTH);
  end

  // output register, loaded only by a read so that it holds through writes and idle cycles
  logic read_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      o_rdata <= array_rdata;
    end
  end

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  if (DEPTH != 2 ** ADDR_W) begin : g_addr_check
    a_addr_in_range :
    assert property (@(posedge i_clk) i_en |-> i_addr <= ADDR_W'(DEPTH - 1));
  end
`endif

endmodule
