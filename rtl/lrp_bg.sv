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
    // lint waiver: the root requests of post-processing are served once the local threshold is in
    /* verilator lint_off UNUSEDSIGNAL */
    input  root_req_t                i_root_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output root_res_t                o_root_res
);

  assign o_root_res = '0;


  localparam int unsigned BLOCK_W = $clog2(BG_BLOCKS);
  localparam int unsigned OFFSET_W = $clog2(BG_BLOCK_BINS);
  localparam int unsigned TBLOCK_W = TBIN_W - OFFSET_W;
  localparam int unsigned RADICAND_W = 32;
  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned KQ_W = K_W + ROOT_W;
  localparam int unsigned KQ_SHIFT = 4;

  // input register
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SLOT_W-1:0] slot;
    logic [BLOCK_W-1:0] block;
    logic [TBLOCK_W-1:0] tblock;
    logic block_start;
    logic block_end;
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

  logic               done_valid_r;
  logic               done_include_r;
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

  // q = floor(sqrt(1024 B))
  logic              root_valid;
  logic [ROOT_W-1:0] root;

  // lint waiver: the held background stands in for a tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       0:0] root_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  lrp_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(1)
  ) u_sqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bg_valid_r),
      .i_x    ({bg_r, 10'b0}),
      .i_tag  (1'b0),
      .o_valid(root_valid),
      .o_root (root),
      .o_tag  (root_tag)
  );

  // K q, as two products on the halves of the root
  localparam int unsigned HALF_W = ROOT_W / 2;
  localparam int unsigned PART_W = K_W + HALF_W;

  logic              part_valid_r;
  logic [PART_W-1:0] part_lo_r;
  logic [PART_W-1:0] part_hi_r;
  logic              kq_valid_r;
  logic [  KQ_W-1:0] kq_r;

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
  end

  always_ff @(posedge i_clk) begin
    kq_r <= KQ_W'(part_lo_r) + (KQ_W'(part_hi_r) << HALF_W);
  end

  // threshold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bg.valid <= 1'b0;
    end else begin
      o_bg.valid <= kq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_bg.ctx      <= bg_ctx_r;
    o_bg.slot     <= bg_slot_r;
    o_bg.bsum     <= bg_r;
    o_bg.thr      <= THR_W'(bg_r) + THR_W'(kq_r >> KQ_SHIFT);
    o_bg.no_block <= no_block_r;
    o_bg.blk_sum  <= '0;
    o_bg.blk_incl <= '0;
    o_bg.blk_run  <= '0;
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_bin.pos.valid));

  // the held background must last until its root is out
  a_one_channel_in_root :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) bg_valid_r |=> !bg_valid_r [* ROOT_W + 2]);

  a_threshold_fits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      kq_valid_r |-> (THR_W + 1)'(bg_r) + (kq_r >> KQ_SHIFT) < (THR_W + 1)'(1 << THR_W));
`endif

endmodule
