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
  localparam int unsigned TBLOCK_W = TBIN_W - OFFSET_W;
  localparam int unsigned RADICAND_W = 32;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned KQ_W = K_W + ROOT_W;
  localparam int unsigned KQ_SHIFT = 4;
  localparam int unsigned ROOT_TAG_W = 1 + CAND_IDX_W;

  // input register
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_W-1:0] block;
    logic [TBLOCK_W-1:0] tblock;
    logic block_start;
    logic block_end;
    logic run_start;
    logic [C_W-1:0] c;
    logic skip;
  } in_t;

  // gate of the channel in time bins, taken with its first bin
  // without zoom a gate above bin 1023 needs no clamp here, because no block starts above bin 960
  logic [TBIN_W-1:0] gate_lo_r;
  logic [TBIN_W-1:0] gate_hi_r;

  always_ff @(posedge i_clk) begin
    if (i_bin.pos.valid && i_bin.pos.first) begin
      gate_lo_r <= i_ctx[i_bin.pos.ctx].cfg.gate_lo;
      gate_hi_r <= i_ctx[i_bin.pos.ctx].cfg.gate_hi;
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
    in_r.tblock      <= i_bin.z.tbin[TBIN_W-1:OFFSET_W];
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

  assign block_lo = {in_r.tblock, OFFSET_W'(0)};
  assign block_hi = {in_r.tblock, {OFFSET_W{1'b1}}};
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

  // block sums, marks and inclusion of the channel, copied to the held set at its end so that
  // the blocks of the next channel never overwrite what post-processing reads
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] blk_sum_r;
  logic [BG_BLOCKS-1:0]             blk_incl_r;
  logic [BG_BLOCKS-1:0]             blk_run_r;
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] blk_sum_next;
  logic [BG_BLOCKS-1:0]             blk_incl_next;
  logic [BG_BLOCKS-1:0]             blk_run_next;
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] held_sum_r;
  logic [BG_BLOCKS-1:0]             held_incl_r;
  logic [BG_BLOCKS-1:0]             held_run_r;

  always_comb begin
    blk_sum_next = blk_sum_r;
    blk_incl_next = blk_incl_r;
    blk_run_next = blk_run_r;
    blk_sum_next[done_block_r] = sum_r;
    blk_incl_next[done_block_r] = done_include_r;
    blk_run_next[done_block_r] = done_run_r;
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_r) begin
      blk_sum_r  <= blk_sum_next;
      blk_incl_r <= blk_incl_next;
      blk_run_r  <= blk_run_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_incl_r <= '0;
      held_run_r  <= '0;
    end else if (done_valid_r && done_block_r == '1) begin
      held_incl_r <= blk_incl_next;
      held_run_r  <= blk_run_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_r && done_block_r == '1) begin
      held_sum_r <= blk_sum_next;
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
  assign o_bg.blk_sum  = held_sum_r;
  assign o_bg.blk_incl = held_incl_r;
  assign o_bg.blk_run  = held_run_r;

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
      i_root_req.valid |-> ##(ROOT_W + 3) o_root_res.valid);

  a_threshold_fits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      kq_valid_r && !kq_request
          |-> (THR_W + 1)'(bg_r) + (kq_r >> KQ_SHIFT) < (THR_W + 1)'(1 << THR_W));

  a_request_threshold_fits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      kq_valid_r && kq_request
          |-> (THR_W + 1)'(kq_level_r) + (kq_r >> KQ_SHIFT) < (THR_W + 1)'(1 << THR_W));
`endif

endmodule
