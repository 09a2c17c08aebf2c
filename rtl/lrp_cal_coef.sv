module lrp_cal_coef
  import lrp_pkg::*;
#(
    localparam int COEF_W  = OFFS_I_W + GDEV_I_W,
    localparam int RX_CH_W = $clog2(RX_CHANNELS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // writes from the snapshot
    input  logic                        i_coef_we,
    input  logic          [  CTX_W-1:0] i_coef_ctx,
    input  logic          [   CH_W-1:0] i_coef_addr,
    input  logic          [ COEF_W-1:0] i_coef_data,
    input  logic                        i_walk_we,
    input  logic          [  CTX_W-1:0] i_walk_ctx,
    input  logic          [        3:0] i_walk_addr,
    input  logic          [       31:0] i_walk_data,
    // reads for the range pipeline, data three cycles later
    input  logic                        i_rd,
    input  logic          [  CTX_W-1:0] i_rd_ctx,
    input  logic          [RX_CH_W-1:0] i_rd_chan,
    input  logic          [        3:0] i_rd_even,
    input  logic          [        3:0] i_rd_odd,
    output logic          [ COEF_W-1:0] o_coef,
    output logic          [ WALK_W-1:0] o_walk_even,
    output logic          [ WALK_W-1:0] o_walk_odd,
    output logic                        o_coef_ue,
    // memory protection
    input  ecc_inj_t                    i_ecc_inj,
    output ecc_ev_t                     o_ecc_ev,
    output ecc_inj_done_t               o_ecc_inj_done
);

  localparam int WALK_WORDS = WALK_ENTRIES / 2;

  // a set of 64 words would stay in flops, so each half is given the depth of a macro and uses its first 64 words
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int KINDS = 2;
  localparam int MACROS = KINDS * CONTEXTS;
  localparam int OFFS_CODE_W = OFFS_I_W + ecc_check_bits(OFFS_I_W);

  // injection: the first write of the class, which writes both macros of a set, goes to the offset macro
  ecc_inj_t inj_r;
  logic     inj_taken_r;
  logic     inj_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_r <= '0;
    end else begin
      inj_r <= i_ecc_inj;
    end
  end

  assign inj_take = inj_r.arm && inj_r.cls == ECC_COEF && !inj_taken_r && i_coef_we
      && i_coef_addr < CH_W'(RX_CHANNELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_taken_r    <= 1'b0;
      o_ecc_inj_done <= '0;
    end else begin
      if (!inj_r.arm) begin
        inj_taken_r <= 1'b0;
      end else if (inj_take) begin
        inj_taken_r <= 1'b1;
      end
      o_ecc_inj_done <= '0;
      if (inj_take) begin
        o_ecc_inj_done <= '{
            done: 1'b1,
            inst: ECC_INST_W'({i_coef_ctx, 1'b0}),
            word: ECC_WORD_W'(i_coef_addr)
        };
      end
    end
  end

  logic [  MACROS-1:0]             macro_ce;
  logic [  MACROS-1:0]             macro_ue;
  logic [  MACROS-1:0]             macro_rvalid;

  logic [CONTEXTS-1:0][COEF_W-1:0] coef_rdata;
  logic [CONTEXTS-1:0]             coef_ue;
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

    lrp_ram_ecc #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(OFFS_I_W)
    ) u_offset (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_en    (coef_wr || rd),
        .i_we    (coef_wr),
        .i_addr  (coef_addr),
        .i_wdata (i_coef_data[OFFS_I_W-1:0]),
        .i_flip  (inj_take && coef_wr ? inj_r.mask[OFFS_CODE_W-1:0] : '0),
        .o_rdata (coef_rdata[c][OFFS_I_W-1:0]),
        .o_ce    (macro_ce[KINDS*c]),
        .o_ue    (macro_ue[KINDS*c]),
        .o_rvalid(macro_rvalid[KINDS*c])
    );

    lrp_ram_ecc #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(GDEV_I_W)
    ) u_gain (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_en    (coef_wr || rd),
        .i_we    (coef_wr),
        .i_addr  (coef_addr),
        .i_wdata (i_coef_data[COEF_W-1:OFFS_I_W]),
        .i_flip  ('0),
        .o_rdata (coef_rdata[c][COEF_W-1:OFFS_I_W]),
        .o_ce    (macro_ce[KINDS*c+1]),
        .o_ue    (macro_ue[KINDS*c+1]),
        .o_rvalid(macro_rvalid[KINDS*c+1])
    );

    assign coef_ue[c] = macro_ue[KINDS*c] || macro_ue[KINDS*c+1];

    // The walk tables keep their write and read addresses apart. The read address comes straight from the range
    // divider, and a shared address would put the divider in the write decode of every table flop.
    logic              walk_read;
    logic              walk_read_r;
    logic [WALK_W-1:0] even_word;
    logic [WALK_W-1:0] odd_word;
    logic [WALK_W-1:0] even_word_r;
    logic [WALK_W-1:0] odd_word_r;

    assign walk_read = rd && !walk_wr;

    lrp_ram_2p #(
        .DEPTH(WALK_WORDS),
        .WIDTH(WALK_W)
    ) u_walk_even (
        .i_clk  (i_clk),
        .i_we   (walk_wr),
        .i_waddr(i_walk_addr),
        .i_wdata(i_walk_data[WALK_W-1:0]),
        .i_re   (walk_read),
        .i_raddr(i_rd_even),
        .o_rdata(even_word)
    );

    lrp_ram_2p #(
        .DEPTH(WALK_WORDS),
        .WIDTH(WALK_W)
    ) u_walk_odd (
        .i_clk  (i_clk),
        .i_we   (walk_wr),
        .i_waddr(i_walk_addr),
        .i_wdata(i_walk_data[2*WALK_W-1:WALK_W]),
        .i_re   (walk_read),
        .i_raddr(i_rd_odd),
        .o_rdata(odd_word)
    );

    // second read stage, loaded only in the cycle after a read
    always_ff @(posedge i_clk) begin
      walk_read_r <= walk_read;
      if (walk_read_r) begin
        even_word_r <= even_word;
        odd_word_r  <= odd_word;
      end
    end

    assign even_rdata[c] = even_word_r;
    assign odd_rdata[c]  = odd_word_r;

`ifndef SYNTHESIS
    a_no_read_during_write :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) rd |-> !coef_wr && !walk_wr);
`endif
  end

  // the context picks the set three cycles after the read, with one copy of it for each output, kept apart
  // from its twins; the walk flops answer in two cycles, so their choice is registered once more
  logic [CTX_W-1:0] rd_ctx_r;
  logic [CTX_W-1:0] rd_ctx2_r;
  (* keep *)logic [CTX_W-1:0] coef_ctx_r;
  (* keep *)logic [CTX_W-1:0] even_ctx_r;
  (* keep *)logic [CTX_W-1:0] odd_ctx_r;

  always_ff @(posedge i_clk) begin
    rd_ctx_r    <= i_rd_ctx;
    rd_ctx2_r   <= rd_ctx_r;
    coef_ctx_r  <= rd_ctx2_r;
    even_ctx_r  <= rd_ctx_r;
    odd_ctx_r   <= rd_ctx_r;
    o_walk_even <= even_rdata[even_ctx_r];
    o_walk_odd  <= odd_rdata[odd_ctx_r];
  end

  assign o_coef    = coef_rdata[coef_ctx_r];
  assign o_coef_ue = coef_ue[coef_ctx_r];

  // events: the channel of every read follows it to its decode, then three registers to ECC_EV_LAT
  localparam int EV_REGS = ECC_EV_LAT - ECC_READ_LAT;

  logic    [ECC_READ_LAT-1:0][RX_CH_W-1:0] chan_r;
  ecc_ev_t                                 ev_now;
  ecc_ev_t [     EV_REGS-1:0]              ev_r;
  logic    [      MACROS-1:0]              read_ce;
  logic    [      MACROS-1:0]              read_ue;

  always_ff @(posedge i_clk) begin
    chan_r <= {chan_r[ECC_READ_LAT-2:0], i_rd_chan};
  end

  always_comb begin
    read_ce        = macro_rvalid & macro_ce;
    read_ue        = macro_rvalid & macro_ue;
    ev_now.ce      = '0;
    ev_now.ue      = '0;
    ev_now.ue_inst = '0;
    ev_now.ue_word = read_ue != '0 ? ECC_WORD_W'(chan_r[ECC_READ_LAT-1]) : '0;
    for (int m = MACROS - 1; m >= 0; m--) begin
      ev_now.ce = ev_now.ce + ECC_NUM_W'(read_ce[m]);
      ev_now.ue = ev_now.ue + ECC_NUM_W'(read_ue[m]);
      if (read_ue[m]) begin
        ev_now.ue_inst = ECC_INST_W'(m);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else begin
      ev_r <= {ev_r[EV_REGS-2:0], ev_now};
    end
  end

  assign o_ecc_ev = ev_r[EV_REGS-1];

`ifndef SYNTHESIS
  a_events_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {o_ecc_ev, o_ecc_inj_done}
  ));

  a_one_set_read :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $countones(
      macro_rvalid
  ) <= KINDS);
`endif

endmodule
