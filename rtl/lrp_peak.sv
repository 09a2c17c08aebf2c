module lrp_peak
  import lrp_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  ctx_t       [          CONTEXTS-1:0] i_ctx,
    input  lane_bin_t                           i_bin,
    input  logic                                i_coarse_sat,
    input  logic                                i_ecc,
    input  bg_res_t                             i_bg,
    output root_req_t                           o_root_req,
    input  root_res_t                           i_root_res,
    output logic       [LOCAL_REJECT_INC_W-1:0] o_reject_inc,
    output logic                                o_cand_valid,
    output echo_item_t                          o_cand,
    input  logic                                i_win_read,
    input  win_ptr_t                            i_win_read_ptr,
    output echo_win_t                           o_win_data
);

  // bin stages, newest first: the filter centre sits at STAGE_FILTER, the capture at STAGE_CAPTURE
  localparam int unsigned STAGES = 16;
  localparam int unsigned STAGE_FILTER = 4;
  localparam int unsigned STAGE_DECIDE = 10;
  localparam int unsigned STAGE_COMPARE = 11;
  localparam int unsigned STAGE_CAPTURE = 12;
  localparam int unsigned FLUSH_STEPS = STAGE_CAPTURE + 1;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_STEPS + 1);
  localparam int unsigned PTR_W = $clog2(CANDIDATES);
  localparam int unsigned HALF_W = C_W / 2;
  localparam int unsigned PART_W = TAP_W + HALF_W;
  localparam int unsigned TAPSUM_W = TAP_W + $clog2(TAPS);
  localparam int unsigned BLOCK_W = $clog2(BG_BLOCKS);
  localparam logic [TBIN_W-1:0] LAST_BIN = TBIN_W'(BINS - 1);

  // without zoom a gate above the last bin acts as the last bin
  function automatic logic [TBIN_W-1:0] gate_of(input logic zoom, input logic [TBIN_W-1:0] gate);
    return zoom || gate < LAST_BIN ? gate : LAST_BIN;
  endfunction

  typedef struct packed {
    logic par;
    logic run;
    logic ok;
    logic [CTX_W-1:0] ctx;
    logic [TBIN_W-1:0] bin;
    logic [BLOCK_W-1:0] block;
    logic [CNT_W-1:0] h;
    logic [RSUM_W-1:0] r;
    logic [C_W-1:0] c;
    logic [CF_W-1:0] cf;
  } stage_t;

  typedef struct packed {
    logic [FILT_W-1:0]  f;
    logic [TBIN_W-1:0]  bin;
    logic [BLOCK_W-1:0] block;
    logic [PTR_W-1:0]   ptr;
  } held_t;

  // step control: a step on every bin, and flush steps after the last bin of a channel
  // flush steps stop once the next channel has begun, because a filler between two of its
  // bins would split the channel; its own bins finish the flush
  logic               step;
  logic [FLUSH_W-1:0] flush_r;
  logic               open_r;

  assign step = i_bin.pos.valid || (flush_r != '0 && !open_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_bin.pos.valid) begin
      open_r <= !i_bin.pos.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= '0;
    end else if (i_bin.pos.valid && i_bin.pos.last) begin
      flush_r <= FLUSH_W'(FLUSH_STEPS);
    end else if (step && flush_r != '0) begin
      flush_r <= flush_r - 1'b1;
    end
  end

  // channel parity, run parity and flags
  logic                   par_r;
  logic                   in_par;
  logic                   run_r;
  logic                   in_run;
  logic                   sat_base;
  logic                   floor_base;
  logic                   psat_base;
  logic                   ecc_base;
  logic                   sat_r;
  logic                   floor_r;
  logic                   psat_r;
  logic                   ecc_r;
  logic                   sat_next;
  logic                   floor_next;
  logic                   psat_next;
  logic                   ecc_next;
  logic      [ CTX_W-1:0] info_ctx_r;
  logic      [SLOT_W-1:0] info_slot_r;
  ch_flags_t              info_flags_r;

  assign in_par     = i_bin.pos.first ? !par_r : par_r;
  assign in_run     = i_bin.z.run_start ? !run_r : run_r;
  assign sat_base   = i_bin.pos.first ? 1'b0 : sat_r;
  assign floor_base = i_bin.pos.first ? 1'b0 : floor_r;
  assign psat_base  = i_bin.pos.first ? 1'b0 : psat_r;
  assign ecc_base   = i_bin.pos.first ? 1'b0 : ecc_r;
  assign sat_next   = sat_base || i_bin.h == '1 || i_coarse_sat;
  assign floor_next = floor_base || i_bin.floor_hit;
  assign psat_next  = psat_base || i_bin.c_sat;
  assign ecc_next   = ecc_base || i_ecc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      par_r   <= 1'b0;
      run_r   <= 1'b0;
      sat_r   <= 1'b0;
      floor_r <= 1'b0;
      psat_r  <= 1'b0;
      ecc_r   <= 1'b0;
    end else if (i_bin.pos.valid) begin
      par_r   <= in_par;
      run_r   <= in_run;
      sat_r   <= sat_next;
      floor_r <= floor_next;
      psat_r  <= psat_next;
      ecc_r   <= ecc_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bin.pos.valid && i_bin.pos.last) begin
      info_ctx_r              <= i_bin.pos.ctx;
      info_slot_r             <= i_bin.pos.slot;
      info_flags_r.saturated  <= sat_next;
      info_flags_r.floor_hit  <= floor_next;
      info_flags_r.pileup_sat <= psat_next;
      info_flags_r.no_block   <= 1'b0;
      info_flags_r.hist_ecc   <= ecc_next;
    end
  end

  // bin stages on time bins; the first one holds the floor, page and fold marks in ok, the
  // gate test follows there
  stage_t              in_stage;
  stage_t [STAGES-1:0] stage_r;
  logic   [STAGES-1:0] real_r;
  logic   [STAGES-1:0] first_r;
  logic   [STAGES-1:0] last_r;
  logic   [STAGES-1:0] ok;
  logic                in_zoom;
  logic                in_fold;
  logic   [TBIN_W-1:0] gate_lo_r;
  logic   [TBIN_W-1:0] gate_hi_r;

  assign in_zoom = i_ctx[i_bin.pos.ctx].cfg.zoom;
  assign in_fold = i_ctx[i_bin.pos.ctx].cfg.mode == MODE_FIRST_PHOTON && i_bin.z.run_start;

  always_ff @(posedge i_clk) begin
    if (i_bin.pos.valid && i_bin.pos.first) begin
      gate_lo_r <= gate_of(in_zoom, i_ctx[i_bin.pos.ctx].cfg.gate_lo);
      gate_hi_r <= gate_of(in_zoom, i_ctx[i_bin.pos.ctx].cfg.gate_hi);
    end
  end

  always_comb begin
    ok = '0;
    ok[0] = stage_r[0].ok && stage_r[0].bin >= gate_lo_r && stage_r[0].bin <= gate_hi_r;
    for (int s = 1; s < STAGES; s++) begin
      ok[s] = stage_r[s].ok;
    end
  end

  always_comb begin
    in_stage       = '0;
    in_stage.par   = in_par;
    in_stage.run   = in_run;
    in_stage.ok    = !i_bin.floor_hit && !i_bin.z.unused && !in_fold;
    in_stage.ctx   = i_bin.pos.ctx;
    in_stage.bin   = i_bin.z.tbin;
    in_stage.block = i_bin.pos.bin[BIN_W-1-:BLOCK_W];
    in_stage.h     = i_bin.h;
    in_stage.r     = i_bin.r;
    in_stage.c     = i_bin.c;
    in_stage.cf    = i_bin.cf;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      real_r  <= '0;
      first_r <= '0;
      last_r  <= '0;
    end else if (step) begin
      real_r  <= {real_r[STAGES-2:0], i_bin.pos.valid};
      first_r <= {first_r[STAGES-2:0], i_bin.pos.valid && i_bin.pos.first};
      last_r  <= {last_r[STAGES-2:0], i_bin.pos.valid && i_bin.pos.last};
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      stage_r[0].par <= in_stage.par;
      stage_r[0].run <= in_stage.run;
      stage_r[0].ok <= in_stage.ok;
      stage_r[0].ctx <= in_stage.ctx;
      stage_r[0].bin <= in_stage.bin;
      stage_r[0].block <= in_stage.block;
      stage_r[0].h <= in_stage.h;
      stage_r[0].r <= in_stage.r;
      stage_r[0].c <= in_stage.c;
      stage_r[0].cf <= in_stage.cf;
      for (int s = 1; s < STAGES; s++) begin
        stage_r[s].par <= stage_r[s-1].par;
        stage_r[s].run <= stage_r[s-1].run;
        stage_r[s].ok <= ok[s-1];
        stage_r[s].ctx <= stage_r[s-1].ctx;
        stage_r[s].bin <= stage_r[s-1].bin;
        stage_r[s].block <= stage_r[s-1].block;
        stage_r[s].h <= stage_r[s-1].h;
        stage_r[s].r <= stage_r[s-1].r;
        stage_r[s].c <= stage_r[s-1].c;
        stage_r[s].cf <= stage_r[s-1].cf;
      end
    end
  end

  // a stage counts for the bin at a centre stage when it is a valid bin of the same channel
  // and run, and as runs are at least a page long one parity bit tells neighbouring runs apart
  function automatic logic counts(input logic entry_real, input logic entry_ok,
                                  input logic [1:0] entry_run, input logic [1:0] centre_run);
    return entry_real && entry_ok && entry_run == centre_run;
  endfunction

  logic [STAGES-1:0][1:0] run_tag;

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      run_tag[s] = {stage_r[s].par, stage_r[s].run};
    end
  end

  // channel settings, taken as the first bin of a channel enters the stage that uses them
  logic [TAPS-1:0][TAP_W-1:0] taps_r;
  // a copy of the taps for the high products, kept apart from its twin for a low fanout
  (* keep *)logic [TAPS-1:0][TAP_W-1:0] taps_hi_r;
  logic [PW_W-1:0]            pulse_width_r;

  always_ff @(posedge i_clk) begin
    if (step && real_r[STAGE_FILTER-1] && first_r[STAGE_FILTER-1]) begin
      taps_r    <= i_ctx[stage_r[STAGE_FILTER-1].ctx].cfg.taps;
      taps_hi_r <= i_ctx[stage_r[STAGE_FILTER-1].ctx].cfg.taps;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step && real_r[STAGE_DECIDE-1] && first_r[STAGE_DECIDE-1]) begin
      pulse_width_r <= i_ctx[stage_r[STAGE_DECIDE-1].ctx].cfg.pulse_width;
    end
  end

  // tap sum of the channel for the threshold, held from its last bin to its end
  logic [TAPSUM_W-1:0] tapsum_r;
  logic [TAPSUM_W-1:0] info_tapsum_r;

  always_ff @(posedge i_clk) begin
    tapsum_r <= TAPSUM_W'(taps_r[0]) + TAPSUM_W'(taps_r[1]) + TAPSUM_W'(taps_r[2])
        + TAPSUM_W'(taps_r[3]) + TAPSUM_W'(taps_r[4]) + TAPSUM_W'(taps_r[5])
        + TAPSUM_W'(taps_r[6]) + TAPSUM_W'(taps_r[7]);
    if (i_bin.pos.valid && i_bin.pos.last) begin
      info_tapsum_r <= tapsum_r;
    end
  end

  // filter products, tap k on bin centre + k - 3, as two parts on the halves of c
  logic [TAPS-1:0][PART_W-1:0] part_lo_r;
  logic [TAPS-1:0][PART_W-1:0] part_hi_r;
  logic [TAPS-1:0]             part_use_r;

  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int k = 0; k < TAPS; k++) begin
        part_lo_r[k] <= PART_W'(taps_r[k]) * PART_W'(stage_r[STAGE_FILTER+3-k].c[HALF_W-1:0]);
        part_hi_r[k] <= PART_W'(taps_hi_r[k]) * PART_W'(stage_r[STAGE_FILTER+3-k].c[C_W-1:HALF_W]);
        part_use_r[k] <= counts(
            real_r[STAGE_FILTER+3-k],
            ok[STAGE_FILTER+3-k],
            run_tag[STAGE_FILTER+3-k],
            run_tag[STAGE_FILTER]
        );
      end
    end
  end

  // the low and the high parts are summed apart, with a bin that does not count as zero, and
  // joined last
  logic [  TAPS-1:0][PART_W-1:0] used_lo;
  logic [  TAPS-1:0][PART_W-1:0] used_hi;
  logic [TAPS/2-1:0][  PART_W:0] pair_lo_r;
  logic [TAPS/2-1:0][  PART_W:0] pair_hi_r;
  logic [TAPS/4-1:0][PART_W+1:0] quad_lo_r;
  logic [TAPS/4-1:0][PART_W+1:0] quad_hi_r;
  logic [PART_W+2:0]             sum_lo_r;
  logic [PART_W+2:0]             sum_hi_r;
  logic [FILT_W-1:0]             f_next_r;
  logic [FILT_W-1:0]             f_decide_r;
  logic [FILT_W-1:0]             f_compare_r;
  logic [FILT_W-1:0]             f_capture_r;

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      used_lo[k] = part_use_r[k] ? part_lo_r[k] : '0;
      used_hi[k] = part_use_r[k] ? part_hi_r[k] : '0;
    end
  end

  // adder tree, then f of the bins at the decide, compare and capture stages
  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int i = 0; i < TAPS / 2; i++) begin
        pair_lo_r[i] <= (PART_W + 1)'(used_lo[2*i]) + (PART_W + 1)'(used_lo[2*i+1]);
        pair_hi_r[i] <= (PART_W + 1)'(used_hi[2*i]) + (PART_W + 1)'(used_hi[2*i+1]);
      end
      for (int i = 0; i < TAPS / 4; i++) begin
        quad_lo_r[i] <= (PART_W + 2)'(pair_lo_r[2*i]) + (PART_W + 2)'(pair_lo_r[2*i+1]);
        quad_hi_r[i] <= (PART_W + 2)'(pair_hi_r[2*i]) + (PART_W + 2)'(pair_hi_r[2*i+1]);
      end
      sum_lo_r    <= (PART_W + 3)'(quad_lo_r[0]) + (PART_W + 3)'(quad_lo_r[1]);
      sum_hi_r    <= (PART_W + 3)'(quad_hi_r[0]) + (PART_W + 3)'(quad_hi_r[1]);
      f_next_r    <= FILT_W'(sum_lo_r) + (FILT_W'(sum_hi_r) << HALF_W);
      f_decide_r  <= f_next_r;
      f_compare_r <= f_decide_r;
      f_capture_r <= f_compare_r;
    end
  end

  // local maximum, never at f = 0, which a lower right neighbour already excludes
  logic left_counts;
  logic right_counts;
  logic is_max;
  logic max_r;

  assign left_counts = counts(
      real_r[STAGE_DECIDE+1], ok[STAGE_DECIDE+1], run_tag[STAGE_DECIDE+1], run_tag[STAGE_DECIDE]
  );
  assign right_counts = counts(
      real_r[STAGE_DECIDE-1], ok[STAGE_DECIDE-1], run_tag[STAGE_DECIDE-1], run_tag[STAGE_DECIDE]
  );
  assign is_max       = real_r[STAGE_DECIDE] && ok[STAGE_DECIDE]
                        && (!left_counts || f_decide_r >= f_compare_r)
                        && (right_counts ? f_decide_r > f_next_r : f_decide_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      max_r <= 1'b0;
    end else if (step) begin
      max_r <= is_max;
    end
  end

  // compare against the held list, sorted by f descending and bin ascending
  held_t [CANDIDATES-1:0] list_r;
  logic  [CANDIDATES-1:0] list_valid_r;
  logic  [    TBIN_W-1:0] cap_bin;
  logic                   cap_par;
  logic                   clear_now;
  logic  [CANDIDATES-1:0] held;
  logic  [CANDIDATES-1:0] above;
  logic  [CANDIDATES-1:0] near;
  logic  [CANDIDATES-1:0] sel_new;
  logic  [CANDIDATES-1:0] sel_shift;
  logic  [CANDIDATES-1:0] upto_near;
  logic                   has_near;
  logic                   drop;
  logic                   full;
  logic                   insert;
  logic  [     PTR_W-1:0] near_ptr;
  logic  [     PTR_W-1:0] free_ptr;
  logic  [     PTR_W-1:0] new_ptr;
  logic  [      TBIN_W:0] near_low;
  logic  [    TBIN_W-1:0] near_low_r;
  logic  [CANDIDATES-1:0] above_held;
  logic  [CANDIDATES-1:0] near_held;
  logic                   above_fresh;
  logic                   near_fresh;
  held_t [CANDIDATES-1:0] list_next;
  logic  [CANDIDATES-1:0] list_valid_next;
  logic                   ins_r;
  logic  [CANDIDATES-1:0] sel_new_r;
  logic  [CANDIDATES-1:0] sel_shift_r;
  logic  [     PTR_W-1:0] ptr_r;

  assign cap_bin   = stage_r[STAGE_CAPTURE].bin;
  assign cap_par   = stage_r[STAGE_CAPTURE].par;
  assign clear_now = real_r[STAGE_CAPTURE] && last_r[STAGE_CAPTURE];

  // a held bin is near when it is not below the compare bin less PULSE_WIDTH, as held bins are
  // earlier bins of the channel; that bound is formed while the bin is at the decide stage
  assign near_low  = {1'b0, stage_r[STAGE_DECIDE].bin} - (TBIN_W + 1)'(pulse_width_r);

  always_ff @(posedge i_clk) begin
    if (step) begin
      near_low_r <= near_low[TBIN_W] ? '0 : near_low[TBIN_W-1:0];
    end
  end

  // the compare sees the list as the capture of the same step leaves it, because in MULTI_EVENT
  // mode the last bin of a run and the first bin of the next one can be maxima on adjacent steps
  // the captured entry is compared on its own and its results follow the capture's moves, which
  // keeps the capture select off the compare path
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      above_held[i] = list_r[i].f >= f_compare_r;
      near_held[i]  = list_r[i].bin >= near_low_r;
    end
    above_fresh = f_capture_r >= f_compare_r;
    near_fresh  = cap_bin >= near_low_r;

    for (int i = 0; i < CANDIDATES; i++) begin
      held[i] = list_valid_next[i] && !clear_now;
      if (ins_r && sel_new_r[i]) begin
        above[i] = held[i] && above_fresh;
        near[i]  = held[i] && near_fresh;
      end else if (ins_r && sel_shift_r[i] && i > 0) begin
        above[i] = held[i] && above_held[i-1];
        near[i]  = held[i] && near_held[i-1];
      end else begin
        above[i] = held[i] && above_held[i];
        near[i]  = held[i] && near_held[i];
      end
    end
    has_near = |near;
    drop     = |(near & above);
    full     = held[CANDIDATES-1];

    // slot k takes the new entry, slots after it up to the near one (or the end) move down
    for (int i = 0; i < CANDIDATES; i++) begin
      sel_new[i]   = !above[i] && (i == 0 || above[i-1]);
      upto_near[i] = 1'b0;
      for (int m = i; m < CANDIDATES; m++) begin
        upto_near[i] = upto_near[i] || near[m];
      end
      sel_shift[i] = !above[i] && !sel_new[i] && (!has_near || upto_near[i]);
    end

    near_ptr = '0;
    free_ptr = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (near[i]) begin
        near_ptr = list_next[i].ptr;
      end
      if (held[i]) begin
        free_ptr = PTR_W'(i + 1);
      end
    end

    if (has_near) begin
      new_ptr = near_ptr;
    end else if (full) begin
      new_ptr = list_next[CANDIDATES-1].ptr;
    end else begin
      new_ptr = free_ptr;
    end

    insert = max_r && !drop && (has_near || !full || !above[CANDIDATES-1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_r <= 1'b0;
    end else if (step) begin
      ins_r <= insert;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      sel_new_r   <= sel_new;
      sel_shift_r <= sel_shift;
      ptr_r       <= new_ptr;
    end
  end

  // capture
  held_t fresh;

  always_comb begin
    fresh.f         = f_capture_r;
    fresh.bin       = cap_bin;
    fresh.block     = stage_r[STAGE_CAPTURE].block;
    fresh.ptr       = ptr_r;
    list_next       = list_r;
    list_valid_next = list_valid_r;
    if (ins_r) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        if (sel_new_r[i]) begin
          list_next[i]       = fresh;
          list_valid_next[i] = 1'b1;
        end else if (sel_shift_r[i] && i > 0) begin
          list_next[i]       = list_r[i-1];
          list_valid_next[i] = list_valid_r[i-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
    end else if (step) begin
      list_valid_r <= clear_now ? '0 : list_valid_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      list_r <= list_next;
    end
  end

  // window of the captured bin, p - 3 first
  logic                            win_write;
  logic [WIN_BINS-1:0]             win_valid;
  logic [WIN_BINS-1:0][ CNT_W-1:0] win_h;
  logic [WIN_BINS-1:0][RSUM_W-1:0] win_r;
  logic [WIN_BINS-1:0][  CF_W-1:0] win_c;

  assign win_write = step && ins_r;

  always_comb begin
    for (int k = 0; k < WIN_BINS; k++) begin
      win_valid[k] = counts(
        real_r[STAGE_CAPTURE+WIN_HALF-k],
        ok[STAGE_CAPTURE+WIN_HALF-k],
        run_tag[STAGE_CAPTURE+WIN_HALF-k],
        run_tag[STAGE_CAPTURE]
      );
      win_h[k] = win_valid[k] ? stage_r[STAGE_CAPTURE+WIN_HALF-k].h : '0;
      win_r[k] = win_valid[k] ? stage_r[STAGE_CAPTURE+WIN_HALF-k].r : '0;
      win_c[k] = win_valid[k] ? stage_r[STAGE_CAPTURE+WIN_HALF-k].cf : '0;
    end
  end

  // channel end hands the list to post-processing
  logic                               end_valid;
  logic [CANDIDATES-1:0]              end_list_valid;
  logic [CANDIDATES-1:0][ FILT_W-1:0] end_list_f;
  logic [CANDIDATES-1:0][ TBIN_W-1:0] end_list_bin;
  logic [CANDIDATES-1:0][BLOCK_W-1:0] end_list_block;
  logic [CANDIDATES-1:0][  PTR_W-1:0] end_list_ptr;

  assign end_valid = step && clear_now;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      end_list_valid[i] = list_valid_next[i];
      end_list_f[i]     = list_next[i].f;
      end_list_bin[i]   = list_next[i].bin;
      end_list_block[i] = list_next[i].block;
      end_list_ptr[i]   = list_next[i].ptr;
    end
  end

  lrp_peak_post #(
      .LANE(LANE)
  ) u_post (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (i_ctx),
      .i_win_write     (win_write),
      .i_win_bank      (cap_par),
      .i_win_ptr       (ptr_r),
      .i_win_valid     (win_valid),
      .i_win_h         (win_h),
      .i_win_r         (win_r),
      .i_win_c         (win_c),
      .i_end_valid     (end_valid),
      .i_end_bank      (cap_par),
      .i_end_ctx       (info_ctx_r),
      .i_end_slot      (info_slot_r),
      .i_end_flags     (info_flags_r),
      .i_end_list_valid(end_list_valid),
      .i_end_list_f    (end_list_f),
      .i_end_list_bin  (end_list_bin),
      .i_end_list_block(end_list_block),
      .i_end_list_ptr  (end_list_ptr),
      .i_end_tapsum    (info_tapsum_r),
      .i_bg            (i_bg),
      .o_root_req      (o_root_req),
      .i_root_res      (i_root_res),
      .o_reject_inc    (o_reject_inc),
      .o_cand_valid    (o_cand_valid),
      .o_cand          (o_cand),
      .i_win_read      (i_win_read),
      .i_win_read_ptr  (i_win_read_ptr),
      .o_win_data      (o_win_data)
  );

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_bin.pos.valid));

  a_ecc_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_bin.pos.valid |-> !$isunknown(i_ecc));

  // held entries stay more than PULSE_WIDTH apart, so one at most is near
  a_one_near :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) step && max_r |-> $onehot0(
      near
  ));

  // two maxima of one run are never on adjacent steps
  a_maxima_apart :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      step && ins_r && !clear_now && run_tag[STAGE_CAPTURE] == run_tag[STAGE_COMPARE] |-> !max_r);

  // time bins rise through the used bins of a channel, by one except at a run start
  logic [TBIN_W-1:0] tbin_prev_r;

  always_ff @(posedge i_clk) begin
    if (i_bin.pos.valid) begin
      tbin_prev_r <= i_bin.z.tbin;
    end
  end

  a_time_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_bin.pos.valid && !i_bin.pos.first && !i_bin.z.unused
          |-> (i_bin.z.run_start ? i_bin.z.tbin > tbin_prev_r + 1'b1
                                 : i_bin.z.tbin == tbin_prev_r + 1'b1));

  a_run_start_used :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_bin.pos.valid && i_bin.z.run_start |-> !i_bin.z.unused);

  a_list_compact :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      ((list_valid_r + 1'b1) & list_valid_r) == '0);
`endif

endmodule
