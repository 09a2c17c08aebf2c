module lrp_cal_coef
  import lrp_pkg::*;
#(
    localparam int COEF_W  = OFFS_I_W + GDEV_I_W,
    localparam int RX_CH_W = $clog2(RX_CHANNELS)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // writes from the snapshot
    input  logic               i_coef_we,
    input  logic [  CTX_W-1:0] i_coef_ctx,
    input  logic [   CH_W-1:0] i_coef_addr,
    input  logic [ COEF_W-1:0] i_coef_data,
    input  logic               i_walk_we,
    input  logic [  CTX_W-1:0] i_walk_ctx,
    input  logic [        3:0] i_walk_addr,
    input  logic [       31:0] i_walk_data,
    // reads for the range pipeline, data two cycles later
    input  logic               i_rd,
    input  logic [  CTX_W-1:0] i_rd_ctx,
    input  logic [RX_CH_W-1:0] i_rd_chan,
    input  logic [        3:0] i_rd_even,
    input  logic [        3:0] i_rd_odd,
    output logic [ COEF_W-1:0] o_coef,
    output logic [ WALK_W-1:0] o_walk_even,
    output logic [ WALK_W-1:0] o_walk_odd
);

  localparam int WALK_WORDS = WALK_ENTRIES / 2;

  // a set of 64 words would stay in flops, so each half is given the depth of a macro and uses its first 64 words
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  logic [CONTEXTS-1:0][COEF_W-1:0] coef_rdata;
  logic [CONTEXTS-1:0][WALK_W-1:0] even_rdata;
  logic [CONTEXTS-1:0][WALK_W-1:0] odd_rdata;

  // one coefficient set per context, so a snapshot never meets a read of its own set; rows 64 and 65
  // are kept as nominal reference times by the snapshot and not stored here
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_set
    logic coef_wr;
    logic walk_wr;
    logic rd;

    assign coef_wr = i_coef_we && int'(i_coef_ctx) == c && i_coef_addr < CH_W'(RX_CHANNELS);
    assign walk_wr = i_walk_we && int'(i_walk_ctx) == c;
    assign rd      = i_rd && int'(i_rd_ctx) == c;

    logic [MACRO_ADDR_W-1:0] coef_addr;

    assign coef_addr = MACRO_ADDR_W'(coef_wr ? RX_CH_W'(i_coef_addr) : i_rd_chan);

    lrp_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(OFFS_I_W)
    ) u_offset (
        .i_clk  (i_clk),
        .i_en   (coef_wr || rd),
        .i_we   (coef_wr),
        .i_addr (coef_addr),
        .i_wdata(i_coef_data[OFFS_I_W-1:0]),
        .o_rdata(coef_rdata[c][OFFS_I_W-1:0])
    );

    lrp_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(GDEV_I_W)
    ) u_gain (
        .i_clk  (i_clk),
        .i_en   (coef_wr || rd),
        .i_we   (coef_wr),
        .i_addr (coef_addr),
        .i_wdata(i_coef_data[COEF_W-1:OFFS_I_W]),
        .o_rdata(coef_rdata[c][COEF_W-1:OFFS_I_W])
    );

    lrp_ram_sp #(
        .DEPTH(WALK_WORDS),
        .WIDTH(WALK_W)
    ) u_walk_even (
        .i_clk  (i_clk),
        .i_en   (walk_wr || rd),
        .i_we   (walk_wr),
        .i_addr (walk_wr ? i_walk_addr : i_rd_even),
        .i_wdata(i_walk_data[WALK_W-1:0]),
        .o_rdata(even_rdata[c])
    );

    lrp_ram_sp #(
        .DEPTH(WALK_WORDS),
        .WIDTH(WALK_W)
    ) u_walk_odd (
        .i_clk  (i_clk),
        .i_en   (walk_wr || rd),
        .i_we   (walk_wr),
        .i_addr (walk_wr ? i_walk_addr : i_rd_odd),
        .i_wdata(i_walk_data[2*WALK_W-1:WALK_W]),
        .o_rdata(odd_rdata[c])
    );

`ifndef SYNTHESIS
    a_no_read_during_write :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) rd |-> !coef_wr && !walk_wr);
`endif
  end

  // the context picks the set two cycles after the read, with one copy of it for each output, kept apart from
  // its twins
  logic [CTX_W-1:0] rd_ctx_r;
  (* keep *)logic [CTX_W-1:0] coef_ctx_r;
  (* keep *)logic [CTX_W-1:0] even_ctx_r;
  (* keep *)logic [CTX_W-1:0] odd_ctx_r;

  always_ff @(posedge i_clk) begin
    rd_ctx_r   <= i_rd_ctx;
    coef_ctx_r <= rd_ctx_r;
    even_ctx_r <= rd_ctx_r;
    odd_ctx_r  <= rd_ctx_r;
  end

  assign o_coef      = coef_rdata[coef_ctx_r];
  assign o_walk_even = even_rdata[even_ctx_r];
  assign o_walk_odd  = odd_rdata[odd_ctx_r];

endmodule
