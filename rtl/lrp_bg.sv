module lrp_bg
  import lrp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ctx_t      [CONTEXTS-1:0] i_ctx,
    // lint waiver: the raw count, residual, fine count and low time bin bits are for lrp_peak
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_bin_t                i_bin,
    /* verilator lint_on UNUSEDSIGNAL */
    output bg_res_t                  o_bg,
    input  root_req_t                i_root_req,
    output root_res_t                o_root_res
);

  localparam int unsigned BLOCK_W = $clog2(BG_BLOCKS);
  localparam int unsigned OFFSET_W = $clog2(BG_BLOCK_BINS);
  localparam int unsigned RADICAND_W = 32;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned KQ_W = K_W + ROOT_W;
  localparam int unsigned KQ_SHIFT = 4;
  localparam int unsigned ROOT_TAG_W = 1 + CAND_IDX_W;
  localparam int unsigned RECIPS = 1 << VCOUNT_W;
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned VSLICES = (BSUM_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned RSLICES = LOCAL_RECIP_W / SLICE_W;
  localparam int unsigned VPART_W = BSUM_W + SLICE_W;
  localparam int unsigned PROD_W = BSUM_W + LOCAL_RECIP_W;
  localparam logic [TBIN_W-1:0] LAST_BIN = TBIN_W'(BINS - 1);
  localparam logic [PROD_W-1:0] LOCAL_ROUND = PROD_W'(1) << (LOCAL_SHIFT - 1);

  typedef logic [RECIPS-1:0][LOCAL_RECIP_W-1:0] recip_table_t;

  // R(v) = 2^19 / v for v of 16 to 64 valid bins, zero where a block gives no local sum
  function automatic recip_table_t recip_table();
    recip_table_t recips;
    for (int unsigned v = 0; v < RECIPS; v++) begin
      if (v < LOCAL_MIN_BINS || v > BG_BLOCK_BINS) begin
        recips[v] = '0;
      end else begin
        recips[v] = LOCAL_RECIP_W'((1 << (LOCAL_SHIFT + OFFSET_W)) / v);
      end
    end
    return recips;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // without zoom a gate above the last bin acts as the last bin
  function automatic logic [TBIN_W-1:0] gate_of(input logic zoom, input logic [TBIN_W-1:0] gate);
    return zoom || gate < LAST_BIN ? gate : LAST_BIN;
  endfunction

  // input register
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_W-1:0] block;
    logic [TBIN_W-1:0] tbin;
    logic block_start;
    logic block_end;
    logic run_start;
    logic [C_W-1:0] c;
    logic skip;
  } in_t;

  // gate of the channel in time bins, taken with its first bin
  logic              in_zoom;
  logic [TBIN_W-1:0] gate_lo_r;
  logic [TBIN_W-1:0] gate_hi_r;

  assign in_zoom = i_ctx[i_bin.pos.ctx].cfg.zoom;

  always_ff @(posedge i_clk) begin
    if (i_bin.pos.valid && i_bin.pos.first) begin
      gate_lo_r <= gate_of(in_zoom, i_ctx[i_bin.pos.ctx].cfg.gate_lo);
      gate_hi_r <= gate_of(in_zoom, i_ctx[i_bin.pos.ctx].cfg.gate_hi);
    end
  end

  // a floor bin, a bin without a page or the fold bin of a run spoils its block
  logic in_fold;
  logic in_skip;

  assign in_fold = i_ctx[i_bin.pos.ctx].cfg.mode == MODE_FIRST_PHOTON && i_bin.z.run_start;
  assign in_skip = i_bin.floor_hit || i_bin.z.unused || in_fold;

  logic in_valid_r;
  in_t  in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_bin.pos.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_r.ctx         <= i_bin.pos.ctx;
    in_r.slot        <= i_bin.pos.slot;
    in_r.block       <= i_bin.pos.bin[BIN_W-1:OFFSET_W];
    in_r.tbin        <= i_bin.z.tbin;
    in_r.block_start <= i_bin.pos.bin[OFFSET_W-1:0] == '0;
    in_r.block_end   <= i_bin.pos.bin[OFFSET_W-1:0] == '1;
    in_r.run_start   <= i_bin.z.run_start;
    in_r.c           <= i_bin.c;
    in_r.skip        <= in_skip;
  end

  // block inclusion by gate, on the time bins of the block
  logic [TBIN_W-1:0] block_lo;
  logic [TBIN_W-1:0] block_hi;
  logic              in_gate;

  assign block_lo = {in_r.tbin[TBIN_W-1:OFFSET_W], OFFSET_W'(0)};
  assign block_hi = {in_r.tbin[TBIN_W-1:OFFSET_W], {OFFSET_W{1'b1}}};
  assign in_gate  = block_lo >= gate_lo_r && block_hi <= gate_hi_r;

  // block sums
  logic [BSUM_W-1:0] sum_base;
  logic              skip_base;
  logic [BSUM_W-1:0] sum_r;
  logic              skip_r;

  assign sum_base  = in_r.block_start ? '0 : sum_r;
  assign skip_base = in_r.block_start ? 1'b0 : skip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r  <= '0;
      skip_r <= 1'b0;
    end else if (in_valid_r) begin
      sum_r  <= sum_base + BSUM_W'(in_r.c);
      skip_r <= skip_base || in_r.skip;
    end
  end

  // run mark of the block, from its first bin
  logic block_run_r;

  always_ff @(posedge i_clk) begin
    if (in_valid_r && in_r.block_start) begin
      block_run_r <= in_r.run_start;
    end
  end

  logic               done_valid_r;
  logic               done_include_r;
  logic               done_run_r;
  logic [BLOCK_W-1:0] done_block_r;
  logic [  CTX_W-1:0] done_ctx_r;
  logic [ SLOT_W-1:0] done_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= in_valid_r && in_r.block_end;
    end
  end

  always_ff @(posedge i_clk) begin
    done_include_r <= in_gate && !skip_base && !in_r.skip;
    done_run_r     <= block_run_r;
    done_block_r   <= in_r.block;
    done_ctx_r     <= in_r.ctx;
    done_slot_r    <= in_r.slot;
  end

  // minimum of included blocks
  logic              have_base;
  logic [BSUM_W-1:0] min_base;
  logic              take;
  logic              have_r;
  logic [BSUM_W-1:0] min_r;
  logic              have_next;
  logic [BSUM_W-1:0] min_next;

  assign have_base = done_block_r == '0 ? 1'b0 : have_r;
  assign min_base  = done_block_r == '0 ? '0 : min_r;
  assign take      = done_include_r && (!have_base || sum_r < min_base);
  assign have_next = have_base || done_include_r;
  assign min_next  = take ? sum_r : min_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r <= 1'b0;
      min_r  <= '0;
    end else if (done_valid_r) begin
      have_r <= have_next;
      min_r  <= min_next;
    end
  end

  // valid bins, on the gate of each time bin
  logic               mark_valid_r;
  logic               mark_ok_r;
  logic               mark_start_r;
  logic               mark_end_r;
  logic [BLOCK_W-1:0] mark_block_r;
  logic [    C_W-1:0] mark_c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_ok_r    <= !in_r.skip && in_r.tbin >= gate_lo_r && in_r.tbin <= gate_hi_r;
    mark_start_r <= in_r.block_start;
    mark_end_r   <= in_r.block_end;
    mark_block_r <= in_r.block;
    mark_c_r     <= in_r.c;
  end

  // count and sum of the valid bins of each block
  logic [VCOUNT_W-1:0] count_base;
  logic [  BSUM_W-1:0] vsum_base;
  logic [VCOUNT_W-1:0] count_r;
  logic [  BSUM_W-1:0] vsum_r;
  logic                count_done_r;
  logic [ BLOCK_W-1:0] count_block_r;

  assign count_base = mark_start_r ? '0 : count_r;
  assign vsum_base  = mark_start_r ? '0 : vsum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      vsum_r  <= '0;
    end else if (mark_valid_r) begin
      count_r <= count_base + VCOUNT_W'(mark_ok_r);
      vsum_r  <= vsum_base + (mark_ok_r ? BSUM_W'(mark_c_r) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_done_r <= 1'b0;
    end else begin
      count_done_r <= mark_valid_r && mark_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    count_block_r <= mark_block_r;
  end

  // local sum U = (V R(v) + 2^12) >> 13, from byte products of V and R summed over V first
  logic                                                   recip_done_r;
  logic                                                   recip_ok_r;
  logic [BLOCK_W-1:0]                                     recip_block_r;
  // one copy of R for each slice of V, and of V for each slice of R, kept apart for a low fanout
  (* keep *)logic [VSLICES-1:0][  LOCAL_RECIP_W-1:0]                recip_r;
  (* keep *)logic [RSLICES-1:0][         BSUM_W-1:0]                recip_vsum_r;
  logic [RSLICES-1:0][VSLICES*SLICE_W-1:0]                vsum_slices;
  logic                                                   prod_done_r;
  logic                                                   prod_ok_r;
  logic [BLOCK_W-1:0]                                     prod_block_r;
  logic [VSLICES-1:0][        RSLICES-1:0][2*SLICE_W-1:0] prod_r;
  logic                                                   part_done_r;
  logic                                                   part_ok_r;
  logic [BLOCK_W-1:0]                                     part_block_r;
  logic [RSLICES-1:0][        VPART_W-1:0]                part_sum;
  logic [RSLICES-1:0][        VPART_W-1:0]                part_r;
  logic [ PROD_W-1:0]                                     local_round;
  logic [ BSUM_W-1:0]                                     local_sum;
  logic                                                   sum_done_r;
  logic                                                   sum_ok_r;
  logic [BLOCK_W-1:0]                                     sum_block_r;
  logic [ BSUM_W-1:0]                                     sum_local_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_done_r <= 1'b0;
      prod_done_r  <= 1'b0;
      part_done_r  <= 1'b0;
      sum_done_r   <= 1'b0;
    end else begin
      recip_done_r <= count_done_r;
      prod_done_r  <= recip_done_r;
      part_done_r  <= prod_done_r;
      sum_done_r   <= part_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    recip_ok_r    <= count_r >= VCOUNT_W'(LOCAL_MIN_BINS);
    recip_block_r <= count_block_r;
    recip_r       <= {VSLICES{RECIP[count_r]}};
    recip_vsum_r  <= {RSLICES{vsum_r}};
  end

  always_comb begin
    for (int r = 0; r < RSLICES; r++) begin
      vsum_slices[r] = (VSLICES * SLICE_W)'(recip_vsum_r[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    prod_ok_r    <= recip_ok_r;
    prod_block_r <= recip_block_r;
    for (int v = 0; v < VSLICES; v++) begin
      for (int r = 0; r < RSLICES; r++) begin
        prod_r[v][r] <= (2 * SLICE_W)'(vsum_slices[r][v*SLICE_W+:SLICE_W])
            * (2 * SLICE_W)'(recip_r[v][r*SLICE_W+:SLICE_W]);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RSLICES; r++) begin
      part_sum[r] = '0;
      for (int v = 0; v < VSLICES; v++) begin
        part_sum[r] = part_sum[r] + (VPART_W'(prod_r[v][r]) << (v * SLICE_W));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_ok_r    <= prod_ok_r;
    part_block_r <= prod_block_r;
    part_r       <= part_sum;
  end

  always_comb begin
    local_round = LOCAL_ROUND;
    for (int r = 0; r < RSLICES; r++) begin
      local_round = local_round + (PROD_W'(part_r[r]) << (r * SLICE_W));
    end
  end

  assign local_sum = BSUM_W'(local_round >> LOCAL_SHIFT);

  // registered before the write into the set, whose select fans every bit out to 16 blocks
  always_ff @(posedge i_clk) begin
    sum_ok_r    <= part_ok_r;
    sum_block_r <= part_block_r;
    sum_local_r <= local_sum;
  end

  // local sums, ok bits and run marks of the channel, copied to the held set as its last block
  // completes, so that the blocks of the next channel never overwrite what post-processing reads
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] blk_local_r;
  logic [BG_BLOCKS-1:0]             blk_ok_r;
  logic [BG_BLOCKS-1:0]             blk_run_r;
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] blk_local_next;
  logic [BG_BLOCKS-1:0]             blk_ok_next;
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] held_local_r;
  logic [BG_BLOCKS-1:0]             held_ok_r;
  logic [BG_BLOCKS-1:0]             held_run_r;

  always_ff @(posedge i_clk) begin
    if (done_valid_r) begin
      blk_run_r[done_block_r] <= done_run_r;
    end
  end

  always_comb begin
    blk_local_next = blk_local_r;
    blk_ok_next = blk_ok_r;
    blk_local_next[sum_block_r] = sum_local_r;
    blk_ok_next[sum_block_r] = sum_ok_r;
  end

  always_ff @(posedge i_clk) begin
    if (sum_done_r) begin
      blk_local_r <= blk_local_next;
      blk_ok_r    <= blk_ok_next;
    end
  end

  // the run mark of the last block was collected five cycles before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_ok_r  <= '0;
      held_run_r <= '0;
    end else if (sum_done_r && sum_block_r == '1) begin
      held_ok_r  <= blk_ok_next;
      held_run_r <= blk_run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_done_r && sum_block_r == '1) begin
      held_local_r <= blk_local_next;
    end
  end

  // channel background, held for the root
  logic              bg_valid_r;
  logic [BSUM_W-1:0] bg_r;
  logic              no_block_r;
  logic [ CTX_W-1:0] bg_ctx_r;
  logic [SLOT_W-1:0] bg_slot_r;
  logic [   K_W-1:0] k_r;
  // a copy of K for the high product, kept apart from its twin for a low fanout
  (* keep *)logic [   K_W-1:0] k_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_valid_r <= 1'b0;
    end else begin
      bg_valid_r <= done_valid_r && done_block_r == '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_r && done_block_r == '1) begin
      bg_r       <= have_next ? min_next : '0;
      no_block_r <= !have_next;
      bg_ctx_r   <= done_ctx_r;
      bg_slot_r  <= done_slot_r;
      k_r        <= i_ctx[done_ctx_r].cfg.k;
      k_hi_r     <= i_ctx[done_ctx_r].cfg.k;
    end
  end

  // levels of the root requests, read back by tag as their roots come out
  logic [CANDIDATES-1:0][BSUM_W-1:0] level_r;

  always_ff @(posedge i_clk) begin
    if (i_root_req.valid) begin
      level_r[i_root_req.tag] <= i_root_req.level;
    end
  end

  // q = floor(sqrt(1024 B)), or of 1024 M for a request, tagged with its request bit on top
  logic                  sqrt_valid;
  logic [RADICAND_W-1:0] sqrt_x;
  logic [ROOT_TAG_W-1:0] sqrt_tag;
  logic                  root_valid;
  logic [    ROOT_W-1:0] root;
  logic [ROOT_TAG_W-1:0] root_tag;

  assign sqrt_valid = bg_valid_r || i_root_req.valid;
  assign sqrt_x     = bg_valid_r ? {bg_r, 10'b0} : {i_root_req.level, 10'b0};
  assign sqrt_tag   = bg_valid_r ? '0 : {1'b1, i_root_req.tag};

  lrp_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(ROOT_TAG_W)
  ) u_sqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sqrt_valid),
      .i_x    (sqrt_x),
      .i_tag  (sqrt_tag),
      .o_valid(root_valid),
      .o_root (root),
      .o_tag  (root_tag)
  );

  // K q, as two products on the halves of the root
  localparam int unsigned HALF_W = ROOT_W / 2;
  localparam int unsigned PART_W = K_W + HALF_W;

  logic                  part_valid_r;
  logic [    PART_W-1:0] part_lo_r;
  logic [    PART_W-1:0] part_hi_r;
  logic [ROOT_TAG_W-1:0] part_tag_r;
  logic [    BSUM_W-1:0] part_level_r;
  logic                  kq_valid_r;
  logic [      KQ_W-1:0] kq_r;
  logic [ROOT_TAG_W-1:0] kq_tag_r;
  logic [    BSUM_W-1:0] kq_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
      kq_valid_r   <= 1'b0;
    end else begin
      part_valid_r <= root_valid;
      kq_valid_r   <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    part_lo_r <= PART_W'(k_r) * PART_W'(root[HALF_W-1:0]);
    part_hi_r <= PART_W'(k_hi_r) * PART_W'(root[ROOT_W-1:HALF_W]);
    part_tag_r <= root_tag;
    part_level_r <= level_r[root_tag[CAND_IDX_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    kq_r       <= KQ_W'(part_lo_r) + (KQ_W'(part_hi_r) << HALF_W);
    kq_tag_r   <= part_tag_r;
    kq_level_r <= part_level_r;
  end

  // threshold of the channel
  logic kq_request;

  assign kq_request = kq_tag_r[ROOT_TAG_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bg.valid <= 1'b0;
    end else begin
      o_bg.valid <= kq_valid_r && !kq_request;
    end
  end

  always_ff @(posedge i_clk) begin
    o_bg.ctx      <= bg_ctx_r;
    o_bg.slot     <= bg_slot_r;
    o_bg.bsum     <= bg_r;
    o_bg.thr      <= THR_W'(bg_r) + THR_W'(kq_r >> KQ_SHIFT);
    o_bg.no_block <= no_block_r;
  end

  // the held set stands until the next channel end, long after post-processing has read it
  assign o_bg.blk_local    = held_local_r;
  assign o_bg.blk_local_ok = held_ok_r;
  assign o_bg.blk_run      = held_run_r;

  // threshold of a request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_root_res.valid <= 1'b0;
    end else begin
      o_root_res.valid <= kq_valid_r && kq_request;
    end
  end

  always_ff @(posedge i_clk) begin
    o_root_res.tag <= kq_tag_r[CAND_IDX_W-1:0];
    o_root_res.thr <= THR_W'(kq_level_r) + THR_W'(kq_r >> KQ_SHIFT);
  end

`ifndef SYNTHESIS
  // The disable condition reads the reset after the clock edge, so an attempt can start in the cycle
  // of a one-cycle reset and see the state from before it. Checks over later cycles take the sampled
  // reset into their antecedent, and checks of a stage against the one before it require that cycle
  // out of reset, so that a stage a one-cycle reset fails to clear is caught.
  logic [3:0] out_of_reset_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= {out_of_reset_r[2:0], i_rst_n === 1'b1};
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_bin.pos.valid));

  // the held background and K must last until the root of the channel and of every request is out
  a_one_channel_in_root :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) bg_valid_r |=> !bg_valid_r [* ROOT_W + 2]);

  a_request_before_channel_end :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_root_req.valid |-> !bg_valid_r [* ROOT_W + 3]);

  a_request_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_root_req.valid));

  // a level is read back before the next request of its tag replaces it
  for (genvar t = 0; t < CANDIDATES; t++) begin : g_tag
    a_request_tag_free :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        i_root_req.valid && i_root_req.tag == CAND_IDX_W'(t)
            |=> !(i_root_req.valid && i_root_req.tag == CAND_IDX_W'(t)) [* ROOT_W + 2]);
  end

  a_request_answered :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && i_root_req.valid |-> ##(ROOT_W + 3) o_root_res.valid);

  a_threshold_fits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      kq_valid_r && !kq_request
          |-> (THR_W + 1)'(bg_r) + (kq_r >> KQ_SHIFT) < (THR_W + 1)'(1 << THR_W));

  // an included block has all its bins valid, so its count is full and its sum is the block sum
  a_included_block_full :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && done_valid_r && done_include_r |=> count_r == VCOUNT_W'(BG_BLOCK_BINS) && vsum_r == $past(
      sum_r
  ));

  a_local_follows_block :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && done_valid_r |=> count_done_r && count_block_r == $past(
      done_block_r
  ));

  // the valid-bin count never passes the bins of a block, even between blocks
  a_count_in_block :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      count_r <= VCOUNT_W'(BG_BLOCK_BINS));

  // every local-sum stage has its block end, and a reset between them clears the later stages
  a_mark_follows_input :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) mark_valid_r |-> out_of_reset_r[0] && $past(
      in_valid_r
  ));

  a_count_done_follows_block :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) count_done_r |-> out_of_reset_r[0] && $past(
      done_valid_r
  ));

  a_local_done_follows_count :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) sum_done_r |-> out_of_reset_r == '1 && $past(
      count_done_r, 4
  ));

  a_local_fits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      part_done_r |-> (local_round >> LOCAL_SHIFT) < (PROD_W'(1) << BSUM_W));

  a_full_block_unscaled :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      count_done_r && count_r == VCOUNT_W'(BG_BLOCK_BINS) |-> ##3 local_sum == $past(
      vsum_r, 3
  ));

  // the held set is complete long before the result of the channel leaves
  a_held_before_result :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && bg_valid_r |-> ##4 sum_done_r && sum_block_r == '1);

  a_request_threshold_fits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      kq_valid_r && kq_request
          |-> (THR_W + 1)'(kq_level_r) + (kq_r >> KQ_SHIFT) < (THR_W + 1)'(1 << THR_W));
`endif

endmodule
