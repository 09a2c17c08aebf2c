module lrp_pileup
  import lrp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ctx_t      [CONTEXTS-1:0] i_ctx,
    input  sweep_t                   i_sweep,
    input  bin_t                     i_bin,
    input  zinfo_t                   i_zinfo,
    input  logic                     i_ecc,
    output lane_bin_t                o_bin,
    output logic                     o_coarse_sat,
    output logic                     o_ecc
);

  localparam int unsigned REM_W = 21;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned QUO_W = SHOTS_W + FRAC_W;
  localparam int unsigned LOG_FRAC = 16;
  localparam int unsigned LOG_W = 20;
  localparam int unsigned DIV_LATENCY = QUO_W;
  localparam int unsigned LOG_LATENCY = 6;
  localparam int unsigned ARITH_LATENCY = DIV_LATENCY + LOG_LATENCY;
  localparam logic [C_W-1:0] C_MAX = '1;
  localparam logic [CF_W-1:0] CF_MAX = '1;
  localparam int unsigned BAND = ARITH_LATENCY + 2;

  // N of the correction for each context, the fine shots in a zoom point
  logic [CONTEXTS-1:0][SHOTS_W-1:0] ctx_shots;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_shots[c] = i_ctx[c].cfg.zoom ? i_ctx[c].n_fine : i_ctx[c].cfg.shots;
    end
  end

  // input register
  typedef struct packed {
    sweep_t pos;
    logic [CNT_W-1:0] h;
    logic [RSUM_W-1:0] r;
    logic coates;
    logic [SHOTS_W-1:0] shots;
    logic [SHOTS_W-1:0] ns_floor;
    logic zoom;
    logic [PAGES-1:0] mask;
    logic coarse_sat;
    logic ecc;
  } in_t;

  in_t                     in_r;
  acq_mode_e               in_mode;
  pileup_e                 in_pileup;
  logic      [SHOTS_W-1:0] in_shots;
  logic      [SHOTS_W-1:0] in_ns_floor;
  logic                    in_zoom;
  logic      [  PAGES-1:0] in_mask;

  assign in_mode     = i_ctx[i_sweep.ctx].cfg.mode;
  assign in_pileup   = i_ctx[i_sweep.ctx].cfg.pileup;
  assign in_shots    = ctx_shots[i_sweep.ctx];
  assign in_ns_floor = i_ctx[i_sweep.ctx].cfg.ns_floor;
  assign in_zoom     = i_ctx[i_sweep.ctx].cfg.zoom;

  // a point without a fine shot has no page
  assign in_mask     = in_zoom && !i_ctx[i_sweep.ctx].zoom_short ? i_zinfo.mask : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r.pos.valid <= 1'b0;
    end else begin
      in_r.pos.valid <= i_sweep.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_r.pos.ctx <= i_sweep.ctx;
    in_r.pos.slot <= i_sweep.slot;
    in_r.pos.bin <= i_sweep.bin;
    in_r.pos.first <= i_sweep.first;
    in_r.pos.last <= i_sweep.last;
    in_r.h <= i_bin.cnt;
    in_r.r <= i_bin.rsum;
    in_r.coates <= in_mode == MODE_FIRST_PHOTON && in_pileup == PILEUP_COATES;
    in_r.shots <= in_shots;
    in_r.ns_floor <= in_ns_floor;
    in_r.zoom <= in_zoom;
    in_r.mask <= in_mask;
    in_r.coarse_sat <= in_zoom && i_zinfo.coarse_sat;
    in_r.ecc <= i_ecc;
  end

  // shots left before this bin, N - S
  logic signed [REM_W-1:0] remain_r;
  logic signed [REM_W-1:0] remain_cur;

  assign remain_cur = in_r.pos.first ? REM_W'(in_r.shots) : remain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remain_r <= '0;
    end else if (in_r.pos.valid) begin
      remain_r <= remain_cur - REM_W'(in_r.h);
    end
  end

  // case split
  typedef struct packed {
    sweep_t pos;
    logic [CNT_W-1:0] h;
    logic [RSUM_W-1:0] r;
    logic coates;
    logic zero;
    logic sat;
    logic floor_bin;
  } side_t;

  logic               case_zero;
  logic               case_sat;
  logic               case_floor;
  logic [SHOTS_W-1:0] case_num;
  logic [SHOTS_W-1:0] case_den;
  logic [SHOTS_W-1:0] remain_minus_h;

  assign case_zero = remain_cur <= 0;
  assign case_sat = !case_zero && REM_W'(in_r.h) >= remain_cur;
  assign case_floor = in_r.coates && remain_cur < $signed(REM_W'(in_r.ns_floor));
  // only used for 0 < N - S <= SHOTS and h < N - S, where nine bits hold it
  assign remain_minus_h = remain_cur[SHOTS_W-1:0] - SHOTS_W'(in_r.h);

  // feed 1 / 1 when the quotient is not used, so the log reads 1.0
  always_comb begin
    if (in_r.coates && !case_zero && !case_sat) begin
      case_num = remain_minus_h;
      case_den = remain_cur[SHOTS_W-1:0];
    end else begin
      case_num = SHOTS_W'(1);
      case_den = SHOTS_W'(1);
    end
  end

  side_t               split_r;
  logic  [SHOTS_W-1:0] num_r;
  logic  [SHOTS_W-1:0] den_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_r.pos.valid <= 1'b0;
    end else begin
      split_r.pos.valid <= in_r.pos.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    split_r.pos.ctx <= in_r.pos.ctx;
    split_r.pos.slot <= in_r.pos.slot;
    split_r.pos.bin <= in_r.pos.bin;
    split_r.pos.first <= in_r.pos.first;
    split_r.pos.last <= in_r.pos.last;
    split_r.h <= in_r.h;
    split_r.r <= in_r.r;
    split_r.coates <= in_r.coates;
    split_r.zero <= case_zero;
    split_r.sat <= case_sat;
    split_r.floor_bin <= case_floor;
    num_r <= case_num;
    den_r <= case_den;
  end

  // page of the bin's segment: segment s holds the s-th lowest selected page
  logic [SEG_W-1:0]           seg;
  logic [PAGES-1:0][PAGE_W:0] below;
  logic [PAGES-1:0]           seg_sel;
  logic [PAGES-1:0]           run_head;
  logic [PAGES-1:0]           sel_r;
  logic                       head_r;
  logic                       csat_r;
  logic                       ecc_r;

  assign seg      = in_r.pos.bin[BIN_W-1:PAGE_OFFS_W];
  assign run_head = in_r.mask & ~(in_r.mask << 1);

  always_comb begin
    for (int j = 0; j < PAGES; j++) begin
      below[j]   = (PAGE_W + 1)'($countones(in_r.mask & ~({PAGES{1'b1}} << j)));
      seg_sel[j] = in_r.mask[j] && below[j] == (PAGE_W + 1)'(seg);
    end
  end

  // without zoom the page is the segment itself
  always_ff @(posedge i_clk) begin
    sel_r  <= in_r.zoom ? seg_sel : PAGES'(1) << seg;
    head_r <= |(seg_sel & run_head) && in_r.pos.bin[PAGE_OFFS_W-1:0] == '0;
    csat_r <= in_r.coarse_sat;
    ecc_r  <= in_r.ecc;
  end

  // segment marks and the bin flag, carried beside the arithmetic up to the output
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic run_start;
    logic unused;
    logic coarse_sat;
    logic ecc;
  } mark_t;

  mark_t            mark_in;
  mark_t [BAND-1:0] mark_r;

  always_comb begin
    mark_in = '0;
    for (int j = 0; j < PAGES; j++) begin
      if (sel_r[j]) begin
        mark_in.page = mark_in.page | PAGE_W'(j);
      end
    end
    mark_in.run_start  = head_r;
    mark_in.unused     = sel_r == '0;
    mark_in.coarse_sat = csat_r;
    mark_in.ecc        = ecc_r;
  end

  always_ff @(posedge i_clk) begin
    mark_r[0] <= mark_in;
    for (int stage = 1; stage < BAND; stage++) begin
      mark_r[stage] <= mark_r[stage-1];
    end
  end

  // ratio (N - S - h) / (N - S)
  logic               quo_valid;
  logic [  QUO_W-1:0] quo;
  logic               quo_div0;

  // lint waiver: the remainder and the tags are not needed, the side band carries the bin
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHOTS_W-1:0] quo_rem;
  logic [        0:0] quo_tag;
  logic [        0:0] log_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  lrp_div #(
      .NUM_W(QUO_W),
      .DEN_W(SHOTS_W),
      .TAG_W(1)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(split_r.pos.valid),
      .i_num  ({num_r, FRAC_W'(0)}),
      .i_den  (den_r),
      .i_tag  (1'b0),
      .o_valid(quo_valid),
      .o_quo  (quo),
      .o_rem  (quo_rem),
      .o_tag  (quo_tag),
      .o_div0 (quo_div0)
  );

  // minus log of the ratio
  logic             log_valid;
  logic [LOG_W-1:0] log_y;
  logic             log_zero;

  lrp_log #(
      .IN_FRAC (FRAC_W),
      .OUT_FRAC(LOG_FRAC),
      .OUT_W   (LOG_W),
      .TAG_W   (1)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(quo_valid),
      .i_x    (quo[FRAC_W:0]),
      .i_tag  (1'b0),
      .o_valid(log_valid),
      .o_y    (log_y),
      .o_zero (log_zero),
      .o_tag  (log_tag)
  );

  // side band alongside the divider and log
  side_t [ARITH_LATENCY-1:0] side_r;

  for (genvar stage = 0; stage < ARITH_LATENCY; stage++) begin : g_side
    side_t side_in;

    if (stage == 0) begin : g_first
      assign side_in = split_r;
    end else begin : g_next
      assign side_in = side_r[stage-1];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        side_r[stage].pos.valid <= 1'b0;
      end else begin
        side_r[stage].pos.valid <= side_in.pos.valid;
      end
    end

    always_ff @(posedge i_clk) begin
      side_r[stage].pos.ctx <= side_in.pos.ctx;
      side_r[stage].pos.slot <= side_in.pos.slot;
      side_r[stage].pos.bin <= side_in.pos.bin;
      side_r[stage].pos.first <= side_in.pos.first;
      side_r[stage].pos.last <= side_in.pos.last;
      side_r[stage].h <= side_in.h;
      side_r[stage].r <= side_in.r;
      side_r[stage].coates <= side_in.coates;
      side_r[stage].zero <= side_in.zero;
      side_r[stage].sat <= side_in.sat;
      side_r[stage].floor_bin <= side_in.floor_bin;
    end
  end

  // shots of the bin one stage before the product
  localparam int unsigned SHOTS_STAGE = ARITH_LATENCY - 2;

  // one copy of N for each product slice, kept apart so that no copy drives more than one slice
  logic [SHOTS_W-1:0] shots_stage;
  (* keep *)logic [SHOTS_W-1:0] shots_low_c_r;
  (* keep *)logic [SHOTS_W-1:0] shots_low_f_r;
  (* keep *)logic [SHOTS_W-1:0] shots_mid_r;
  (* keep *)logic [SHOTS_W-1:0] shots_top_r;

  assign shots_stage = ctx_shots[side_r[SHOTS_STAGE].pos.ctx];

  always_ff @(posedge i_clk) begin
    shots_low_c_r <= shots_stage;
    shots_low_f_r <= shots_stage;
    shots_mid_r   <= shots_stage;
    shots_top_r   <= shots_stage;
  end

  // scale by N in three slices of y; the rounding constants ride in the lowest slice
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned TOP_W = LOG_W - 2 * SLICE_W;
  localparam int unsigned LOW_W = SHOTS_W + SLICE_W + 1;
  localparam int unsigned MID_W = SHOTS_W + SLICE_W;
  localparam int unsigned TOP_PROD_W = SHOTS_W + TOP_W;
  localparam int unsigned PART_W = MID_W + 1;
  localparam int unsigned FULL_W = TOP_PROD_W + SLICE_W + 1;
  localparam int unsigned C_SHIFT = LOG_FRAC - SLICE_W - C_FRAC;
  localparam logic [LOW_W-1:0] ROUND_C = LOW_W'(1) << (LOG_FRAC - C_FRAC - 1);
  localparam logic [LOW_W-1:0] ROUND_CF = LOW_W'(1) << (LOG_FRAC - CF_FRAC - 1);

  typedef struct packed {
    sweep_t pos;
    logic [CNT_W-1:0] h;
    logic [RSUM_W-1:0] r;
    logic coates;
    logic zero;
    logic sat;
    logic floor_bin;
  } out_t;

  out_t                  mul_r;
  logic [     LOW_W-1:0] low_c_r;
  logic [     LOW_W-1:0] low_f_r;
  logic [     MID_W-1:0] mid_r;
  logic [TOP_PROD_W-1:0] top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_r.pos.valid <= 1'b0;
    end else begin
      mul_r.pos.valid <= side_r[ARITH_LATENCY-1].pos.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_r.pos.ctx <= side_r[ARITH_LATENCY-1].pos.ctx;
    mul_r.pos.slot <= side_r[ARITH_LATENCY-1].pos.slot;
    mul_r.pos.bin <= side_r[ARITH_LATENCY-1].pos.bin;
    mul_r.pos.first <= side_r[ARITH_LATENCY-1].pos.first;
    mul_r.pos.last <= side_r[ARITH_LATENCY-1].pos.last;
    mul_r.h <= side_r[ARITH_LATENCY-1].h;
    mul_r.r <= side_r[ARITH_LATENCY-1].r;
    mul_r.coates <= side_r[ARITH_LATENCY-1].coates;
    mul_r.zero <= side_r[ARITH_LATENCY-1].zero;
    mul_r.sat <= side_r[ARITH_LATENCY-1].sat;
    mul_r.floor_bin <= side_r[ARITH_LATENCY-1].floor_bin;
    low_c_r <= LOW_W'(shots_low_c_r) * LOW_W'(log_y[SLICE_W-1:0]) + ROUND_C;
    low_f_r <= LOW_W'(shots_low_f_r) * LOW_W'(log_y[SLICE_W-1:0]) + ROUND_CF;
    mid_r <= MID_W'(shots_mid_r) * MID_W'(log_y[2*SLICE_W-1:SLICE_W]);
    top_r <= TOP_PROD_W'(shots_top_r) * TOP_PROD_W'(log_y[LOG_W-1:2*SLICE_W]);
  end

  // middle slice plus the carry out of the lowest
  out_t                  sum_r;
  logic [    PART_W-1:0] part_c_r;
  logic [    PART_W-1:0] part_f_r;
  logic [TOP_PROD_W-1:0] top2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r.pos.valid <= 1'b0;
    end else begin
      sum_r.pos.valid <= mul_r.pos.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r.pos.ctx <= mul_r.pos.ctx;
    sum_r.pos.slot <= mul_r.pos.slot;
    sum_r.pos.bin <= mul_r.pos.bin;
    sum_r.pos.first <= mul_r.pos.first;
    sum_r.pos.last <= mul_r.pos.last;
    sum_r.h <= mul_r.h;
    sum_r.r <= mul_r.r;
    sum_r.coates <= mul_r.coates;
    sum_r.zero <= mul_r.zero;
    sum_r.sat <= mul_r.sat;
    sum_r.floor_bin <= mul_r.floor_bin;
    part_c_r <= PART_W'(mid_r) + (low_c_r >> SLICE_W);
    part_f_r <= PART_W'(mid_r) + (low_f_r >> SLICE_W);
    top2_r <= top_r;
  end

  // top slice, saturate and select
  logic [FULL_W-C_SHIFT-1:0] full_c;
  logic [FULL_W-1:0] full_f;
  logic [C_W-1:0] coates_c;
  logic [CF_W-1:0] coates_cf;
  logic [C_W-1:0] work_c;
  logic [CF_W-1:0] work_cf;

  assign full_c = (part_c_r >> C_SHIFT) + ((FULL_W - C_SHIFT)'(top2_r) << (SLICE_W - C_SHIFT));
  assign full_f = FULL_W'(part_f_r) + (FULL_W'(top2_r) << SLICE_W);
  assign coates_c = |full_c[FULL_W-C_SHIFT-1:C_W] ? C_MAX : full_c[C_W-1:0];
  assign coates_cf = |full_f[FULL_W-1:CF_W] ? CF_MAX : full_f[CF_W-1:0];

  always_comb begin
    if (!sum_r.coates) begin
      work_c  = C_W'({sum_r.h, C_FRAC'(0)});
      work_cf = CF_W'({sum_r.h, CF_FRAC'(0)});
    end else if (sum_r.zero) begin
      work_c  = '0;
      work_cf = '0;
    end else if (sum_r.sat) begin
      work_c  = C_MAX;
      work_cf = CF_MAX;
    end else begin
      work_c  = coates_c;
      work_cf = coates_cf;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bin.pos.valid <= 1'b0;
    end else begin
      o_bin.pos.valid <= sum_r.pos.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_bin.pos.ctx <= sum_r.pos.ctx;
    o_bin.pos.slot <= sum_r.pos.slot;
    o_bin.pos.bin <= sum_r.pos.bin;
    o_bin.pos.first <= sum_r.pos.first;
    o_bin.pos.last <= sum_r.pos.last;
    o_bin.z.tbin <= {mark_r[BAND-1].page, sum_r.pos.bin[PAGE_OFFS_W-1:0]};
    o_bin.z.run_start <= mark_r[BAND-1].run_start;
    o_bin.z.unused <= mark_r[BAND-1].unused;
    o_bin.h <= sum_r.h;
    o_bin.r <= sum_r.r;
    o_bin.c <= work_c;
    o_bin.cf <= work_cf;
    o_bin.c_sat <= sum_r.coates && !sum_r.zero && sum_r.sat;
    o_bin.floor_hit <= sum_r.floor_bin && !mark_r[BAND-1].unused;
    o_coarse_sat <= mark_r[BAND-1].coarse_sat;
    o_ecc <= mark_r[BAND-1].ecc;
  end

`ifndef SYNTHESIS
  a_sweep_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_sweep.valid));

  a_ecc_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_sweep.valid |-> !$isunknown(i_ecc));

  a_arith_aligned :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      log_valid == side_r[ARITH_LATENCY-1].pos.valid);

  a_no_div0 :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) quo_valid |-> !quo_div0);

  a_ratio_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      quo_valid |-> quo <= QUO_W'(1 << FRAC_W) && !log_zero);

  // page masks come from the pick, which selects eight pages at most
  int pages_in;

  assign pages_in = $countones(i_zinfo.mask);

  a_pages_fit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_sweep.valid && in_zoom |-> pages_in <= SEGMENTS);

  // the channel's zoom results hold still while it is swept
  zinfo_t zinfo_r;

  always_ff @(posedge i_clk) begin
    if (i_sweep.valid) begin
      zinfo_r <= i_zinfo;
    end
  end

  a_zinfo_steady :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_sweep.valid && !i_sweep.first && in_zoom |-> i_zinfo == zinfo_r);

  // ingress never writes a segment without a page
  a_unused_empty :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_bin.pos.valid && o_bin.z.unused |-> o_bin.h == '0 && o_bin.r == '0);

  // bins of a channel arrive in order
  logic [BIN_W-1:0] next_bin_r;
  logic             in_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_bin_r   <= '0;
      in_channel_r <= 1'b0;
    end else if (i_sweep.valid) begin
      next_bin_r   <= i_sweep.bin + 1'b1;
      in_channel_r <= !i_sweep.last;
    end
  end

  a_bin_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_sweep.valid |-> (i_sweep.first == (i_sweep.bin == '0))
          && (i_sweep.last == (i_sweep.bin == '1))
          && (in_channel_r ? i_sweep.bin == next_bin_r : i_sweep.first));
`endif

endmodule
