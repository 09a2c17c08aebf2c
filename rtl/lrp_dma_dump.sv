module lrp_dma_dump
  import lrp_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_live_start,
    input  logic          [       CTX_W-1:0]                 i_live_ctx,
    input  ctx_t          [    CONTEXTS-1:0]                 i_ctx,
    input  logic          [    CONTEXTS-1:0][AXI_ADDR_W-1:0] i_ctx_buf,
    input  logic                                             i_halted,
    input  logic                                             i_halt_set,
    input  sweep_t                                           i_sweep,
    input  bin_t          [    RX_BANKS-1:0]                 i_sweep_data,
    input  bin_t          [REF_CHANNELS-1:0]                 i_ref_data,
    input  logic          [    RX_BANKS-1:0]                 i_sweep_ecc,
    input  logic          [REF_CHANNELS-1:0]                 i_ref_ecc,
    output logic                                             o_dump_ok,
    output logic                                             o_mask_buf,
    output logic          [             2:0]                 o_mask_beat,
    input  logic          [  AXI_DATA_W-1:0]                 i_masks,
    output logic                                             o_burst_valid,
    output logic          [  AXI_ADDR_W-1:0]                 o_burst_addr,
    output logic          [             3:0]                 o_burst_len,
    output logic          [       CTX_W-1:0]                 o_burst_ctx,
    output logic                                             o_burst_end,
    input  logic                                             i_burst_issue,
    input  logic                                             i_streaming,
    output logic                                             o_beat_valid,
    output logic          [  AXI_DATA_W-1:0]                 o_beat_data,
    input  logic                                             i_beat_pop,
    input  ecc_inj_t                                         i_ecc_inj,
    output ecc_ev_t                                          o_ecc_ev,
    output ecc_inj_done_t                                    o_ecc_inj_done,
    output logic                                             o_idle
);

  localparam int unsigned SWEEP_LAT = 4;
  localparam int unsigned LANES = RX_BANKS + REF_CHANNELS;
  localparam int unsigned DLANE_W = 4;
  localparam int unsigned WORDS = 4;
  localparam int unsigned GROUP_BINS = 4;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned BLOCK_BINS = 64;
  localparam int unsigned BLOCK_BEATS = BLOCK_BINS / WORDS;
  localparam int unsigned HALVES = 2;
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_ADDR_W = 8;
  localparam int unsigned RX_FLAG_DEPTH = RX_BANKS * BLOCK_BEATS;
  localparam int unsigned REF_FLAG_DEPTH = REF_CHANNELS * BLOCK_BEATS;
  localparam int unsigned CODE_W = HIST_W + ecc_check_bits(HIST_W);
  localparam int unsigned RD_LAT = ECC_READ_LAT;
  localparam int unsigned BEAT_FIFO_DEPTH = 8;
  localparam int unsigned GATH_W = 4;
  localparam int unsigned SPACE_W = 8;
  localparam logic [DLANE_W-1:0] LAST_LANE_REF = DLANE_W'(LANES - 1);
  localparam logic [DLANE_W-1:0] LAST_LANE_RX = DLANE_W'(RX_BANKS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [CH_W-1:0] REF_PAGE0 = CH_W'(RX_CHANNELS + 1);
  localparam logic [CH_W-1:0] REF_PAGE1 = CH_W'(RX_CHANNELS + 2);

  // Reads in flight and queued beats are held to five, one per cycle of the loop from a read
  // through the queue and the W channel back to the next read, so the reads keep pace with the bus.
  localparam logic [2:0] BEAT_ROOM = 3'(RD_LAT + 2);

  // a dump buffer word with the flag of its dump word bit 31
  typedef struct packed {
    logic ecc;
    bin_t bin;
  } dump_bin_t;

  typedef logic [WORDS-1:0][HIST_W-1:0] ram_beat_t;
  typedef dump_bin_t [WORDS-1:0] beat_t;

  typedef struct packed {
    logic stale;
    logic [CTX_W-1:0] ctx;
    logic [SLOT_W-1:0] slot;
    logic [3:0] blk;
  } blk_meta_t;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_PAGE,
    GEN_ADDR,
    GEN_HOLD,
    GEN_DROP
  } gen_e;

  function automatic logic [DLANE_W-1:0] last_lane(input logic [SLOT_W-1:0] slot);
    return slot == '0 ? LAST_LANE_REF : LAST_LANE_RX;
  endfunction

  // live dump point and credit history
  logic live_r;
  logic live_nxt;
  logic [CTX_W-1:0] live_ctx_r;
  logic ok_eff;
  logic [SWEEP_LAT-1:0] ok_hist_r;
  logic arrive_take;
  logic arrive_return;
  logic arrive_end;

  assign ok_eff = o_dump_ok && live_r;
  assign arrive_take = i_sweep.valid && ok_hist_r[SWEEP_LAT-1];
  assign arrive_return = !i_sweep.valid && ok_hist_r[SWEEP_LAT-1];
  assign arrive_end = arrive_take && i_sweep.last && i_sweep.slot == LAST_SLOT;

  // data of a point aborted by a halt is marked stale, and its bursts are discarded
  logic abort_r;
  logic abort_nxt;

  always_comb begin
    abort_nxt = abort_r;
    if (i_live_start) begin
      abort_nxt = 1'b0;
    end
    if (i_halt_set) begin
      abort_nxt = 1'b1;
    end
  end

  always_comb begin
    live_nxt = live_r;
    if (arrive_end) begin
      live_nxt = 1'b0;
    end
    if (i_live_start) begin
      live_nxt = 1'b1;
    end
  end

  // input stage
  logic in_take_r;
  sweep_t in_pos_r;
  logic [LANES-1:0][HIST_W-1:0] in_bins_r;
  logic [LANES-1:0] in_ecc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_take_r <= 1'b0;
    end else begin
      in_take_r <= arrive_take;
    end
  end

  always_ff @(posedge i_clk) begin
    in_pos_r <= i_sweep;
    for (int lane = 0; lane < RX_BANKS; lane++) begin
      in_bins_r[lane] <= i_sweep_data[lane];
    end
    for (int lane = 0; lane < REF_CHANNELS; lane++) begin
      in_bins_r[RX_BANKS+lane] <= i_ref_data[lane];
    end
    in_ecc_r <= {i_ref_ecc, i_sweep_ecc};
  end

  // gather groups of four bins
  logic [GROUPS-1:0][LANES-1:0][WORDS-1:0][HIST_W-1:0] gat_data_r;
  logic [GROUPS-1:0][LANES-1:0][WORDS-1:0][HIST_W-1:0] gat_data_nxt;
  logic [GROUPS-1:0][LANES-1:0][WORDS-1:0] gat_ecc_r;
  logic [GROUPS-1:0][LANES-1:0][WORDS-1:0] gat_ecc_nxt;
  logic [GROUPS-1:0] gat_full_r;
  logic [GROUPS-1:0] gat_full_nxt;
  logic [GROUPS-1:0][CTX_W-1:0] gat_ctx_r;
  logic [GROUPS-1:0][CTX_W-1:0] gat_ctx_nxt;
  logic [GROUPS-1:0][SLOT_W-1:0] gat_slot_r;
  logic [GROUPS-1:0][SLOT_W-1:0] gat_slot_nxt;
  logic [GROUPS-1:0][7:0] gat_beat_r;
  logic [GROUPS-1:0][7:0] gat_beat_nxt;
  logic [GROUPS-1:0] gat_stale_r;
  logic [GROUPS-1:0] gat_stale_nxt;
  logic fill_r;
  logic fill_nxt;

  // serializer into the ram half being filled
  logic ser_r;
  logic ser_nxt;
  logic [DLANE_W-1:0] ser_lane_r;
  logic [DLANE_W-1:0] ser_lane_nxt;
  logic wr_half_r;
  logic wr_half_nxt;
  logic ser_go;
  logic ser_lane_last;
  logic grp_done;

  // blocks held in the ram halves
  logic [HALVES-1:0] blk_ready_r;
  logic [HALVES-1:0] blk_ready_nxt;
  logic [HALVES-1:0] gen_pend_r;
  logic [HALVES-1:0] gen_pend_nxt;
  blk_meta_t [HALVES-1:0] blk_meta_r;
  blk_meta_t [HALVES-1:0] blk_meta_nxt;

  // reader towards the beat queue
  logic rd_half_r;
  logic rd_half_nxt;
  logic [DLANE_W-1:0] rd_lane_r;
  logic [DLANE_W-1:0] rd_lane_nxt;
  logic [3:0] rd_beat_r;
  logic [3:0] rd_beat_nxt;
  logic [2:0] reserved_r;
  logic [2:0] reserved_nxt;
  logic [RD_LAT-1:0] rd_pipe_r;
  logic [RD_LAT-1:0] rd_pipe_half_r;
  logic [RD_LAT-1:0][RAM_ADDR_W-1:0] rd_pipe_addr_r;
  logic [WORDS-1:0] rd_flag_r;
  logic rd_go;
  logic blk_free;
  logic gen_done;
  logic gen_half_r;

  // credits
  logic [GATH_W-1:0] gath_space_r;
  logic [GATH_W-1:0] gath_space_nxt;
  logic [GATH_W-1:0] gath_step;
  logic [SPACE_W-1:0] ram_space_r;
  logic [SPACE_W-1:0] ram_space_nxt;
  logic [SPACE_W-1:0] ram_step;

  // mask block of a zoom point, the first burst of its dump
  logic mask_pend_r;
  logic mask_pend_nxt;
  logic mask_empty_r;
  logic mask_go;

  assign ser_go = gat_full_r[ser_r];
  assign ser_lane_last = ser_lane_r == last_lane(gat_slot_r[ser_r]);
  assign rd_go = blk_ready_r[rd_half_r] && reserved_r != BEAT_ROOM;

  always_comb begin
    gat_data_nxt = gat_data_r;
    gat_ecc_nxt = gat_ecc_r;
    gat_full_nxt = gat_full_r;
    gat_ctx_nxt = gat_ctx_r;
    gat_slot_nxt = gat_slot_r;
    gat_beat_nxt = gat_beat_r;
    gat_stale_nxt = gat_stale_r;
    fill_nxt = fill_r;
    ser_nxt = ser_r;
    ser_lane_nxt = ser_lane_r;
    wr_half_nxt = wr_half_r;
    grp_done = 1'b0;
    blk_ready_nxt = blk_ready_r;
    gen_pend_nxt = gen_pend_r;
    blk_meta_nxt = blk_meta_r;
    rd_half_nxt = rd_half_r;
    rd_lane_nxt = rd_lane_r;
    rd_beat_nxt = rd_beat_r;
    blk_free = 1'b0;

    // gather
    if (in_take_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        gat_data_nxt[fill_r][lane][in_pos_r.bin[1:0]] = in_bins_r[lane];
        gat_ecc_nxt[fill_r][lane][in_pos_r.bin[1:0]]  = in_ecc_r[lane];
      end
      if (in_pos_r.bin[1:0] == 2'(GROUP_BINS - 1)) begin
        gat_full_nxt[fill_r] = 1'b1;
        gat_ctx_nxt[fill_r] = in_pos_r.ctx;
        gat_slot_nxt[fill_r] = in_pos_r.slot;
        gat_beat_nxt[fill_r] = in_pos_r.bin[BIN_W-1:2];
        gat_stale_nxt[fill_r] = abort_r;
        fill_nxt = !fill_r;
      end
    end

    // serialize one lane per cycle
    if (ser_go) begin
      if (ser_lane_last) begin
        ser_lane_nxt = '0;
        gat_full_nxt[ser_r] = 1'b0;
        ser_nxt = !ser_r;
        grp_done = 1'b1;
        if (gat_beat_r[ser_r][3:0] == 4'(BLOCK_BEATS - 1)) begin
          blk_ready_nxt[wr_half_r] = 1'b1;
          gen_pend_nxt[wr_half_r] = 1'b1;
          blk_meta_nxt[wr_half_r].stale = gat_stale_r[ser_r];
          blk_meta_nxt[wr_half_r].ctx = gat_ctx_r[ser_r];
          blk_meta_nxt[wr_half_r].slot = gat_slot_r[ser_r];
          blk_meta_nxt[wr_half_r].blk = gat_beat_r[ser_r][7:4];
          wr_half_nxt = !wr_half_r;
        end
      end else begin
        ser_lane_nxt = ser_lane_r + 1'b1;
      end
    end

    if (gen_done) begin
      gen_pend_nxt[gen_half_r] = 1'b0;
    end

    // a halt marks every group and block held
    if (i_halt_set) begin
      gat_stale_nxt = '1;
      for (int half = 0; half < HALVES; half++) begin
        blk_meta_nxt[half].stale = 1'b1;
      end
    end

    // read one beat per cycle
    if (rd_go) begin
      rd_beat_nxt = rd_beat_r + 1'b1;
      if (rd_beat_r == 4'(BLOCK_BEATS - 1)) begin
        rd_lane_nxt = rd_lane_r + 1'b1;
        if (rd_lane_r == last_lane(blk_meta_r[rd_half_r].slot)) begin
          rd_lane_nxt = '0;
          blk_ready_nxt[rd_half_r] = 1'b0;
          rd_half_nxt = !rd_half_r;
          blk_free = 1'b1;
        end
      end
    end
  end

  // credit steps, each counter moves by one mux and one narrow add
  always_comb begin
    case ({
      grp_done, arrive_return, ok_eff
    })
      3'b000:  gath_step = GATH_W'(0);
      3'b001:  gath_step = GATH_W'(-1);
      3'b010:  gath_step = GATH_W'(1);
      3'b011:  gath_step = GATH_W'(0);
      3'b100:  gath_step = GATH_W'(GROUP_BINS);
      3'b101:  gath_step = GATH_W'(GROUP_BINS - 1);
      3'b110:  gath_step = GATH_W'(GROUP_BINS + 1);
      default: gath_step = GATH_W'(GROUP_BINS);
    endcase
    case ({
      blk_free, arrive_return, ok_eff
    })
      3'b000:  ram_step = SPACE_W'(0);
      3'b001:  ram_step = SPACE_W'(-1);
      3'b010:  ram_step = SPACE_W'(1);
      3'b011:  ram_step = SPACE_W'(0);
      3'b100:  ram_step = SPACE_W'(BLOCK_BINS);
      3'b101:  ram_step = SPACE_W'(BLOCK_BINS - 1);
      3'b110:  ram_step = SPACE_W'(BLOCK_BINS + 1);
      default: ram_step = SPACE_W'(BLOCK_BINS);
    endcase
  end

  assign gath_space_nxt = gath_space_r + gath_step;
  assign ram_space_nxt  = ram_space_r + ram_step;

  // beat queue
  logic beat_push;
  beat_t beat_in;
  beat_t beat_out;
  logic beat_full;
  logic beat_empty;
  logic beat_pop;
  logic drop_pop;
  logic [$clog2(BEAT_FIFO_DEPTH):0] beat_level;

  // queue room counts the reads still in the ram pipeline
  always_comb begin
    case ({
      rd_go, beat_pop
    })
      2'b10:   reserved_nxt = reserved_r + 3'd1;
      2'b01:   reserved_nxt = reserved_r - 3'd1;
      default: reserved_nxt = reserved_r;
    endcase
  end

  // The mask block waits until the blocks of the previous point have left the path, and the
  // sweep of its own point is held until the generator takes the mask block up, so the mask
  // block is the first dump burst of the point.
  logic gen_mask_r;
  logic gen_mask_nxt;
  logic mask_stream_r;
  logic mask_stream_nxt;
  logic [2:0] mask_left_r;
  logic [2:0] mask_left_nxt;
  logic [2:0] mask_beat_nxt;

  gen_e gen_r;

  assign mask_go = mask_pend_r && gen_r == GEN_IDLE && ok_hist_r == '0 && !in_take_r &&
      gat_full_r == '0 && gen_pend_r == '0;

  always_comb begin
    mask_pend_nxt = mask_pend_r;
    if (mask_go) begin
      mask_pend_nxt = 1'b0;
    end
    if (i_live_start) begin
      mask_pend_nxt = i_ctx[i_live_ctx].cfg.zoom;
    end
  end

  // mask beats on the write channel
  always_comb begin
    mask_stream_nxt = mask_stream_r;
    mask_left_nxt   = mask_left_r;
    mask_beat_nxt   = o_mask_beat;
    if (mask_go) begin
      mask_beat_nxt = '0;
    end
    if (mask_stream_r && i_beat_pop) begin
      mask_beat_nxt = o_mask_beat + 1'b1;
      mask_left_nxt = mask_left_r - 1'b1;
      if (mask_left_r == '0) begin
        mask_stream_nxt = 1'b0;
      end
    end
    if (gen_mask_r && i_burst_issue) begin
      mask_stream_nxt = 1'b1;
      mask_left_nxt   = o_burst_len[2:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      abort_r <= 1'b0;
      ok_hist_r <= '0;
      o_dump_ok <= 1'b1;
      mask_pend_r <= 1'b0;
      mask_empty_r <= 1'b0;
      o_mask_buf <= 1'b0;
      o_mask_beat <= '0;
      mask_stream_r <= 1'b0;
      mask_left_r <= '0;
      gat_full_r <= '0;
      fill_r <= 1'b0;
      ser_r <= 1'b0;
      ser_lane_r <= '0;
      wr_half_r <= 1'b0;
      blk_ready_r <= '0;
      gen_pend_r <= '0;
      rd_half_r <= 1'b0;
      rd_lane_r <= '0;
      rd_beat_r <= '0;
      reserved_r <= '0;
      rd_pipe_r <= '0;
      gath_space_r <= GATH_W'(GROUPS * GROUP_BINS);
      ram_space_r <= SPACE_W'(HALVES * BLOCK_BINS);
    end else begin
      live_r <= live_nxt;
      abort_r <= abort_nxt;
      mask_pend_r <= mask_pend_nxt;
      if (i_live_start) begin
        mask_empty_r <= i_ctx[i_live_ctx].zoom_short;
        o_mask_buf   <= i_ctx[i_live_ctx].buf_sel;
      end
      o_mask_beat <= mask_beat_nxt;
      mask_stream_r <= mask_stream_nxt;
      mask_left_r <= mask_left_nxt;
      ok_hist_r <= {ok_hist_r[SWEEP_LAT-2:0], ok_eff};
      o_dump_ok <= !live_nxt || (gath_space_nxt != '0 && ram_space_nxt != '0 && !mask_pend_nxt);
      gat_full_r <= gat_full_nxt;
      fill_r <= fill_nxt;
      ser_r <= ser_nxt;
      ser_lane_r <= ser_lane_nxt;
      wr_half_r <= wr_half_nxt;
      blk_ready_r <= blk_ready_nxt;
      gen_pend_r <= gen_pend_nxt;
      rd_half_r <= rd_half_nxt;
      rd_lane_r <= rd_lane_nxt;
      rd_beat_r <= rd_beat_nxt;
      reserved_r <= reserved_nxt;
      rd_pipe_r <= {rd_pipe_r[RD_LAT-2:0], rd_go};
      gath_space_r <= gath_space_nxt;
      ram_space_r <= ram_space_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_live_start) begin
      live_ctx_r <= i_live_ctx;
    end
    gat_data_r <= gat_data_nxt;
    gat_ecc_r <= gat_ecc_nxt;
    gat_ctx_r <= gat_ctx_nxt;
    gat_slot_r <= gat_slot_nxt;
    gat_beat_r <= gat_beat_nxt;
    gat_stale_r <= gat_stale_nxt;
    blk_meta_r <= blk_meta_nxt;
    rd_pipe_half_r <= {rd_pipe_half_r[RD_LAT-2:0], rd_half_r};
    rd_pipe_addr_r <= {rd_pipe_addr_r[RD_LAT-2:0], rd_lane_r, rd_beat_r};
  end

  // ram halves, one macro per word of a beat
  ram_beat_t [HALVES-1:0] ram_rdata;
  logic [HALVES-1:0][WORDS-1:0] rx_flag_rdata;
  logic [HALVES-1:0][WORDS-1:0] ref_flag_rdata;
  logic [HALVES-1:0][WORDS-1:0] ram_ce;
  logic [HALVES-1:0][WORDS-1:0] ram_ue;
  logic [HALVES-1:0][WORDS-1:0] ram_rvalid;
  ram_beat_t ser_beat;
  logic [WORDS-1:0] ser_ecc;
  logic [RAM_ADDR_W-1:0] wr_addr;

  always_comb begin
    ser_beat = '0;
    ser_ecc  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ser_lane_r == DLANE_W'(lane)) begin
        ser_beat = gat_data_r[ser_r][lane];
        ser_ecc  = gat_ecc_r[ser_r][lane];
      end
    end
  end

  assign wr_addr = {ser_lane_r, gat_beat_r[ser_r][3:0]};

  // injection, taken by word 0 of the first beat written from the second cycle after the arming
  ecc_inj_t inj_r;
  logic inj_taken_r;
  logic inj_take;

  assign inj_take = inj_r.arm && inj_r.cls == ECC_DUMP && !inj_taken_r && ser_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_r <= '0;
      inj_taken_r <= 1'b0;
      o_ecc_inj_done <= '0;
    end else begin
      inj_r <= i_ecc_inj;
      if (inj_take) begin
        inj_taken_r <= 1'b1;
      end else if (!inj_r.arm) begin
        inj_taken_r <= 1'b0;
      end
      o_ecc_inj_done.done <= inj_take;
      if (inj_take) begin
        o_ecc_inj_done.inst <= ECC_INST_W'(WORDS * wr_half_r);
        o_ecc_inj_done.word <= ECC_WORD_W'(wr_addr);
      end
    end
  end

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    logic ram_en;
    logic ram_we;
    logic [RAM_ADDR_W-1:0] ram_addr;
    logic wr_here;
    logic rd_here;

    assign wr_here = ser_go && wr_half_r == 1'(half);
    assign rd_here = rd_go && rd_half_r == 1'(half);
    assign ram_en = wr_here || rd_here;
    assign ram_we = wr_here;
    assign ram_addr = wr_here ? wr_addr : {rd_lane_r, rd_beat_r};

    // The flags of a beat sit beside its words, lanes 0 to 7 and the reference lanes apart. Each array has a
    // read port of its own, addressed from registers, and a second register stage, so its data meets the words
    // as a single-port array would give it while the write address mux stays off the read path.
    logic [RAM_ADDR_W-1:0] rd_addr;
    logic rx_flag_we;
    logic ref_flag_we;
    logic rx_flag_re;
    logic ref_flag_re;
    logic rx_flag_read_r;
    logic ref_flag_read_r;
    logic [WORDS-1:0] rx_flag_data;
    logic [WORDS-1:0] ref_flag_data;

    assign rd_addr = {rd_lane_r, rd_beat_r};
    assign rx_flag_we = wr_here && !wr_addr[RAM_ADDR_W-1];
    assign ref_flag_we = wr_here && wr_addr[RAM_ADDR_W-1];
    assign rx_flag_re = rd_here && !rd_addr[RAM_ADDR_W-1];
    assign ref_flag_re = rd_here && rd_addr[RAM_ADDR_W-1];

    lrp_ram_2p #(
        .DEPTH(RX_FLAG_DEPTH),
        .WIDTH(WORDS)
    ) u_rx_flags (
        .i_clk  (i_clk),
        .i_we   (rx_flag_we),
        .i_waddr(wr_addr[RAM_ADDR_W-2:0]),
        .i_wdata(ser_ecc),
        .i_re   (rx_flag_re),
        .i_raddr(rd_addr[RAM_ADDR_W-2:0]),
        .o_rdata(rx_flag_data)
    );

    lrp_ram_2p #(
        .DEPTH(REF_FLAG_DEPTH),
        .WIDTH(WORDS)
    ) u_ref_flags (
        .i_clk  (i_clk),
        .i_we   (ref_flag_we),
        .i_waddr(wr_addr[$clog2(REF_FLAG_DEPTH)-1:0]),
        .i_wdata(ser_ecc),
        .i_re   (ref_flag_re),
        .i_raddr(rd_addr[$clog2(REF_FLAG_DEPTH)-1:0]),
        .o_rdata(ref_flag_data)
    );

    always_ff @(posedge i_clk) begin
      rx_flag_read_r  <= rx_flag_re;
      ref_flag_read_r <= ref_flag_re;
      if (rx_flag_read_r) begin
        rx_flag_rdata[half] <= rx_flag_data;
      end
      if (ref_flag_read_r) begin
        ref_flag_rdata[half] <= ref_flag_data;
      end
    end

    for (genvar word = 0; word < WORDS; word++) begin : g_word
      logic [CODE_W-1:0] flip;

      assign flip = inj_take && wr_here && word == 0 ? inj_r.mask[CODE_W-1:0] : '0;

      lrp_ram_ecc #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(HIST_W)
      ) u_ram (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_en    (ram_en),
          .i_we    (ram_we),
          .i_addr  (ram_addr),
          .i_wdata (ser_beat[word]),
          .i_flip  (flip),
          .o_rdata (ram_rdata[half][word]),
          .o_ce    (ram_ce[half][word]),
          .o_ue    (ram_ue[half][word]),
          .o_rvalid(ram_rvalid[half][word])
      );
    end

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(wr_here && rd_here));
`endif
  end

  // read results: a word read as uncorrectable keeps its data bits as read and sets its flag
  logic [WORDS-1:0] rd_ce;
  logic [WORDS-1:0] rd_ue;

  always_comb begin
    rd_ce = '0;
    rd_ue = '0;
    for (int half = 0; half < HALVES; half++) begin
      rd_ce |= ram_ce[half] & ram_rvalid[half];
      rd_ue |= ram_ue[half] & ram_rvalid[half];
    end
    for (int word = 0; word < WORDS; word++) begin
      beat_in[word].bin = ram_rdata[rd_pipe_half_r[RD_LAT-1]][word];
      beat_in[word].ecc = rd_flag_r[word] || rd_ue[word];
    end
  end

  // read counts, handed over ECC_EV_LAT cycles after the read
  logic [WORDS-1:0] ev_ce_r;
  logic [WORDS-1:0] ev_ue_r;
  logic ev_half_r;
  logic [RAM_ADDR_W-1:0] ev_addr_r;
  ecc_ev_t ev_sum_r;
  ecc_ev_t ev_sum_nxt;

  always_comb begin
    ev_sum_nxt = '0;
    for (int word = WORDS - 1; word >= 0; word--) begin
      ev_sum_nxt.ce += ECC_NUM_W'(ev_ce_r[word]);
      ev_sum_nxt.ue += ECC_NUM_W'(ev_ue_r[word]);
      if (ev_ue_r[word]) begin
        ev_sum_nxt.ue_inst = ECC_INST_W'(WORDS * ev_half_r + word);
      end
    end
    if (ev_ue_r != '0) begin
      ev_sum_nxt.ue_word = ECC_WORD_W'(ev_addr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_ce_r  <= '0;
      ev_ue_r  <= '0;
      ev_sum_r <= '0;
      o_ecc_ev <= '0;
    end else begin
      ev_ce_r  <= rd_ce;
      ev_ue_r  <= rd_ue;
      ev_sum_r <= ev_sum_nxt;
      o_ecc_ev <= ev_sum_r;
    end
  end

  // the flag array answers a cycle before the macros
  always_ff @(posedge i_clk) begin
    rd_flag_r <= rd_pipe_addr_r[RD_LAT-2][RAM_ADDR_W-1] ?
        ref_flag_rdata[rd_pipe_half_r[RD_LAT-2]] : rx_flag_rdata[rd_pipe_half_r[RD_LAT-2]];
    ev_half_r <= rd_pipe_half_r[RD_LAT-1];
    ev_addr_r <= rd_pipe_addr_r[RD_LAT-1];
  end

  // beat queue
  assign beat_push = rd_pipe_r[RD_LAT-1];
  assign beat_pop  = (i_beat_pop && !mask_stream_r) || drop_pop;

  lrp_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_in),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_out),
      .o_empty(beat_empty),
      .o_level(beat_level)
  );

  // dump word: count in 9:0, residual sum in 30:16, flag in 31
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      o_beat_data[32*word+:32] = {
        beat_out[word].ecc, beat_out[word].bin.rsum, 6'b000000, beat_out[word].bin.cnt
      };
    end
    if (mask_stream_r) begin
      o_beat_data = mask_empty_r ? '0 : i_masks;
    end
  end

  assign o_beat_valid = mask_stream_r || !beat_empty;

  // burst generator, the mask block at page 67 after the 66 histograms
  localparam logic [CH_W+3:0] MASK_PAGE = {CH_W'(CHANNELS + 1), 4'h0};
  localparam logic [3:0] MASK_LEN = 4'(MASK_BLOCK_BYTES / AXI_STRB_W - 1);
  localparam logic [3:0] MASK_PART_LEN = 4'(MASK_BLOCK_BYTES / AXI_STRB_W / 2 - 1);

  gen_e gen_nxt;
  logic gen_half_nxt;
  logic [DLANE_W-1:0] gen_lane_r;
  logic [DLANE_W-1:0] gen_lane_nxt;
  logic gen_part_r;
  logic gen_part_nxt;
  blk_meta_t gen_meta_r;
  logic [AXI_ADDR_W-1:0] gen_buf_r;
  logic [CH_W+3:0] page_r;
  logic [CH_W+3:0] page_nxt;
  logic [CH_W-1:0] page_chan;
  logic [3:0] split_page;
  logic split;
  logic mask_split;
  logic part_split;
  logic [AXI_ADDR_W-1:0] head_addr_nxt;
  logic [3:0] head_len_nxt;
  logic head_end_nxt;
  logic [3:0] drop_left_r;
  logic [3:0] drop_left_nxt;
  logic gen_advance;
  logic discard;
  logic [1:0] buf_quarter;

  // a buffer that is not 256-byte aligned splits one burst per channel at the 4 KB boundary
  assign buf_quarter = gen_buf_r[7:6];
  assign split_page = gen_buf_r[11:8] + gen_meta_r.blk;
  assign split = split_page == 4'hF && buf_quarter != 2'b00;
  assign mask_split = gen_buf_r[11:6] == '1;
  assign part_split = gen_mask_r ? mask_split : split;
  assign discard = i_halted || gen_meta_r.stale;

  always_comb begin
    if (gen_lane_r == DLANE_W'(RX_BANKS)) begin
      page_chan = REF_PAGE0;
    end else if (gen_lane_r == DLANE_W'(RX_BANKS + 1)) begin
      page_chan = REF_PAGE1;
    end else begin
      page_chan = {1'b0, gen_meta_r.slot, gen_lane_r[2:0]} + 1'b1;
    end
  end

  always_comb begin
    head_addr_nxt = (gen_part_r ? {gen_buf_r[AXI_ADDR_W-1:8], 8'h00} : gen_buf_r) +
        {13'h0000, page_r, 8'h00};
    if (gen_mask_r) begin
      head_len_nxt = (gen_part_r || mask_split) ? MASK_PART_LEN : MASK_LEN;
    end else if (gen_part_r) begin
      head_len_nxt = {buf_quarter - 2'd1, 2'b11};
    end else if (split) begin
      head_len_nxt = {~buf_quarter, 2'b11};
    end else begin
      head_len_nxt = 4'(BLOCK_BEATS - 1);
    end
    head_end_nxt = !gen_mask_r && gen_meta_r.slot == LAST_SLOT && gen_meta_r.blk == 4'hF &&
        gen_lane_r == LAST_LANE_RX && (gen_part_r || !split);
  end

  always_comb begin
    gen_nxt = gen_r;
    gen_half_nxt = gen_half_r;
    gen_lane_nxt = gen_lane_r;
    gen_part_nxt = gen_part_r;
    gen_mask_nxt = gen_mask_r;
    page_nxt = page_r;
    drop_left_nxt = drop_left_r;
    gen_advance = 1'b0;
    gen_done = 1'b0;
    drop_pop = 1'b0;
    o_burst_valid = 1'b0;

    case (gen_r)
      GEN_IDLE: begin
        if (mask_go) begin
          gen_part_nxt = 1'b0;
          gen_mask_nxt = 1'b1;
          gen_nxt = GEN_PAGE;
        end else if (gen_pend_r[gen_half_r]) begin
          gen_lane_nxt = '0;
          gen_part_nxt = 1'b0;
          gen_nxt = GEN_PAGE;
        end
      end

      GEN_PAGE: begin
        if (gen_part_r) begin
          page_nxt = page_r + 1'b1;
        end else if (gen_mask_r) begin
          page_nxt = MASK_PAGE;
        end else begin
          page_nxt = {page_chan, gen_meta_r.blk};
        end
        gen_nxt = GEN_ADDR;
      end

      GEN_ADDR: begin
        gen_nxt = GEN_HOLD;
      end

      GEN_HOLD: begin
        o_burst_valid = !discard;
        if (i_burst_issue) begin
          gen_advance = 1'b1;
        end else if (discard && gen_mask_r) begin
          gen_advance = 1'b1;
        end else if (discard && !i_streaming) begin
          drop_left_nxt = o_burst_len;
          gen_nxt = GEN_DROP;
        end
      end

      GEN_DROP: begin
        if (!beat_empty) begin
          drop_pop = 1'b1;
          drop_left_nxt = drop_left_r - 1'b1;
          if (drop_left_r == '0) begin
            gen_advance = 1'b1;
          end
        end
      end

      default: begin
        gen_nxt = GEN_IDLE;
      end
    endcase

    if (gen_advance) begin
      gen_nxt = GEN_PAGE;
      if (!gen_part_r && part_split) begin
        gen_part_nxt = 1'b1;
      end else if (gen_mask_r) begin
        gen_mask_nxt = 1'b0;
        gen_nxt = GEN_IDLE;
      end else if (gen_lane_r == last_lane(gen_meta_r.slot)) begin
        gen_done = 1'b1;
        gen_half_nxt = !gen_half_r;
        gen_nxt = GEN_IDLE;
      end else begin
        gen_lane_nxt = gen_lane_r + 1'b1;
        gen_part_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= GEN_IDLE;
      gen_half_r <= 1'b0;
      gen_lane_r <= '0;
      gen_part_r <= 1'b0;
      gen_mask_r <= 1'b0;
      drop_left_r <= '0;
    end else begin
      gen_r <= gen_nxt;
      gen_half_r <= gen_half_nxt;
      gen_lane_r <= gen_lane_nxt;
      gen_part_r <= gen_part_nxt;
      gen_mask_r <= gen_mask_nxt;
      drop_left_r <= drop_left_nxt;
    end
  end

  // block fields and buffer, latched when the generator takes up a block
  always_ff @(posedge i_clk) begin
    if (gen_r == GEN_IDLE) begin
      gen_meta_r <= blk_meta_r[gen_half_r];
      gen_meta_r.stale <= blk_meta_r[gen_half_r].stale || i_halt_set;
      gen_buf_r <= i_ctx_buf[blk_meta_r[gen_half_r].ctx];
      if (mask_go) begin
        gen_meta_r.ctx <= live_ctx_r;
        gen_meta_r.stale <= abort_r || i_halt_set;
        gen_buf_r <= i_ctx_buf[live_ctx_r];
      end
    end else if (i_halt_set) begin
      gen_meta_r.stale <= 1'b1;
    end
    page_r <= page_nxt;
    if (gen_r == GEN_ADDR) begin
      o_burst_addr <= head_addr_nxt;
      o_burst_len  <= head_len_nxt;
      o_burst_end  <= head_end_nxt;
    end
  end

  assign o_burst_ctx = gen_meta_r.ctx;

  assign o_idle = !live_r && ok_hist_r == '0 && !in_take_r && gat_full_r == '0 &&
      blk_ready_r == '0 && gen_pend_r == '0 && gen_r == GEN_IDLE && reserved_r == '0 &&
      !mask_pend_r && !mask_stream_r;

  // lint waiver: the level, full flag and the sweep flags not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{beat_full, beat_level, in_pos_r.valid, in_pos_r.first, in_pos_r.last,
      i_sweep.first};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_credited_bin :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      live_r && i_sweep.valid && i_sweep.ctx == live_ctx_r |-> ok_hist_r[SWEEP_LAT-1]);

  a_gather_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) in_take_r |-> !gat_full_r[fill_r]);

  a_block_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      ser_go && ser_lane_last && gat_beat_r[ser_r][3:0] == 4'(BLOCK_BEATS - 1)
      |-> !blk_ready_r[wr_half_r] && !gen_pend_r[wr_half_r]);

  a_credit_bounds :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      gath_space_r <= GATH_W'(GROUPS * GROUP_BINS) &&
      ram_space_r <= SPACE_W'(HALVES * BLOCK_BINS));

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) beat_push |-> !beat_full);

  a_one_popper :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(i_beat_pop && drop_pop));

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_beat_pop && !mask_stream_r |-> !beat_empty);

  // no bin of the point is credited or taken while its mask block waits
  a_mask_before_blocks :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      mask_pend_r |-> !ok_eff && !(in_take_r && in_pos_r.ctx == live_ctx_r));

  // mask beats bypass the beat queue, which nothing else pops meanwhile
  a_mask_stream_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      mask_stream_r |-> !drop_pop && gen_r != GEN_DROP);

  a_mask_beats :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      mask_stream_r && i_beat_pop && mask_left_r == '0 |-> o_mask_beat == 3'd3 || o_mask_beat == 3'd7);

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_burst_issue |-> o_burst_valid);

  // the read pipeline and the macros agree on when read data arrives
  a_read_data_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      beat_push |-> ram_rvalid[rd_pipe_half_r[RD_LAT-1]] == '1);

  a_no_stray_read_data :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !beat_push |-> ram_rvalid == '0);

  a_read_counts :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      ev_sum_r.ce + ev_sum_r.ue <= ECC_NUM_W'(WORDS) &&
      ev_sum_r.ue_inst < ECC_INST_W'(HALVES * WORDS));

  a_one_injection :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      inj_take |=> inj_taken_r && !inj_take);
`endif

endmodule
