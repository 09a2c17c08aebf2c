module lrp_zoom_pick
  import lrp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  acq_mode_e                      i_mode,
    input  logic      [         CNT_W-1:0] i_min_count,
    input  logic      [COARSE_SHOTS_W-1:0] i_coarse_shots,
    input  logic      [         CNT_W-1:0] i_stuck_min,
    input  logic                           i_valid,
    input  logic      [        SLOT_W-1:0] i_slot,
    input  logic      [    PICK_BIN_W-1:0] i_bin,
    input  logic      [         CNT_W-1:0] i_cnt,
    output logic                           o_write,
    output logic      [        SLOT_W-1:0] o_slot,
    output zinfo_t                         o_info
);

  // the sum saturates above every possible largest count, which keeps M = T exact
  localparam int unsigned SUM_W = CNT_W + 1;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [COARSE_W-1:0] LAST_COARSE = COARSE_W'(COARSE_BINS - 1);
  localparam int unsigned D_W = COARSE_SHOTS_W;
  localparam int unsigned PROD_W = 2 * D_W;
  localparam int unsigned KEPT = CANDIDATES;
  localparam int unsigned STEP_W = $clog2(KEPT);
  localparam int unsigned COUNT_W = $clog2(SEGMENTS + 1);

  // kept candidate: h holds h' in FIRST_PHOTON mode, where d is D
  typedef struct packed {
    logic valid;
    logic [COARSE_W-1:0] k;
    logic [CNT_W-1:0] h;
    logic [D_W-1:0] d;
  } cand_t;

  typedef struct packed {
    logic valid;
    logic [COARSE_W-1:0] k;
  } place_t;

  logic first_photon;

  assign first_photon = i_mode == MODE_FIRST_PHOTON;

  // input stage
  logic in_valid_r;
  logic in_fold_r;
  logic [COARSE_W-1:0] in_k_r;
  logic [CNT_W-1:0] in_cnt_r;
  logic [SLOT_W-1:0] in_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_fold_r <= i_bin == '0;
    in_k_r    <= COARSE_W'(i_bin - 1'b1);
    in_cnt_r  <= i_cnt;
    in_slot_r <= i_slot;
  end

  // channel sums, and the coarse bin that waits for its right neighbour
  logic [SUM_W-1:0] sum_r;
  logic [CNT_W-1:0] peak_r;
  logic full_r;
  logic held_valid_r;
  logic [COARSE_W-1:0] held_k_r;
  logic [CNT_W-1:0] held_h_r;
  logic held_left_r;
  logic [SUM_W-1:0] held_sum_r;
  logic [SLOT_W-1:0] held_slot_r;
  logic [SUM_W-1:0] sum_added;
  logic held_end;
  logic emit;

  always_comb begin
    logic [SUM_W:0] total;
    total = {1'b0, sum_r} + (SUM_W + 1)'(in_cnt_r);
    sum_added = total[SUM_W] ? SUM_MAX : total[SUM_W-1:0];
  end

  // coarse bin 63 has no right neighbour and is tested in the cycle after it, so that two tests
  // are always two cycles apart
  assign held_end = held_valid_r && held_k_r == LAST_COARSE;
  assign emit = held_valid_r && (held_end || (in_valid_r && !in_fold_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (in_valid_r && !in_fold_r) begin
      held_valid_r <= 1'b1;
    end else if (held_end) begin
      held_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      if (in_fold_r) begin
        sum_r  <= SUM_W'(in_cnt_r);
        peak_r <= '0;
        full_r <= in_cnt_r == CNT_MAX;
      end else begin
        sum_r       <= sum_added;
        peak_r      <= in_cnt_r > peak_r ? in_cnt_r : peak_r;
        full_r      <= full_r || in_cnt_r == CNT_MAX;
        held_k_r    <= in_k_r;
        held_h_r    <= in_cnt_r;
        held_left_r <= in_k_r == '0 || in_cnt_r >= held_h_r;
        held_sum_r  <= sum_r;
        held_slot_r <= in_slot_r;
      end
    end
  end

  // neighbour test
  logic test_valid_r;
  logic test_last_r;
  logic [COARSE_W-1:0] test_k_r;
  logic [CNT_W-1:0] test_h_r;
  logic test_peak_r;
  logic [SUM_W-1:0] test_sum_r;
  logic [SLOT_W-1:0] test_slot_r;
  logic [SUM_W-1:0] total_r;
  logic [CNT_W-1:0] largest_r;
  logic full_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_valid_r <= 1'b0;
      test_last_r  <= 1'b0;
    end else begin
      test_valid_r <= emit;
      test_last_r  <= held_end;
    end
  end

  always_ff @(posedge i_clk) begin
    test_k_r    <= held_k_r;
    test_h_r    <= held_h_r;
    test_peak_r <= held_left_r && (held_end || held_h_r > in_cnt_r);
    test_sum_r  <= held_sum_r;
    test_slot_r <= held_slot_r;
    total_r     <= sum_r;
    largest_r   <= peak_r;
    full_seen_r <= full_r;
  end

  // candidate test, D and h'
  logic in_range;
  logic [D_W-1:0] free_shots;
  logic [D_W-1:0] h_cut;
  logic candidate;
  logic stuck;

  assign in_range = test_sum_r < SUM_W'(i_coarse_shots);
  assign free_shots = i_coarse_shots - D_W'(test_sum_r);
  assign h_cut = test_h_r < CNT_W'(free_shots) ? D_W'(test_h_r) : free_shots;
  assign candidate = test_valid_r && test_peak_r && test_h_r != '0 && test_h_r >= i_min_count &&
      (!first_photon || in_range);
  assign stuck = total_r == '0 || (total_r >= SUM_W'(i_stuck_min) && SUM_W'(largest_r) == total_r);

  logic cand_valid_r;
  logic cand_last_r;
  cand_t cand_r;
  logic [SLOT_W-1:0] cand_slot_r;
  logic cand_full_r;
  logic cand_stuck_r;
  // one copy of h and D per kept entry, so no register bit drives all eight products
  (* keep *) logic [KEPT-1:0][D_W-1:0] cand_h_r;
  (* keep *) logic [KEPT-1:0][D_W-1:0] cand_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_last_r  <= 1'b0;
    end else begin
      cand_valid_r <= candidate;
      cand_last_r  <= test_valid_r && test_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r.valid <= 1'b1;
    cand_r.k     <= test_k_r;
    cand_r.h     <= first_photon ? CNT_W'(h_cut) : test_h_r;
    cand_r.d     <= free_shots;
    for (int i = 0; i < KEPT; i++) begin
      cand_h_r[i] <= first_photon ? h_cut : D_W'(test_h_r);
      cand_d_r[i] <= free_shots;
    end
    cand_slot_r  <= test_slot_r;
    if (test_last_r) begin
      cand_full_r  <= full_seen_r;
      cand_stuck_r <= stuck;
    end
  end

  // cross products against the kept list: h'(new) D(i) and h'(i) D(new)
  cand_t [KEPT-1:0] kept_r;
  logic prod_valid_r;
  logic prod_last_r;
  cand_t prod_cand_r;
  logic [KEPT-1:0][PROD_W-1:0] prod_new_r;
  logic [KEPT-1:0][PROD_W-1:0] prod_kept_r;
  logic [SLOT_W-1:0] prod_slot_r;
  logic prod_full_r;
  logic prod_stuck_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      prod_last_r  <= 1'b0;
    end else begin
      prod_valid_r <= cand_valid_r;
      prod_last_r  <= cand_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_valid_r) begin
      prod_cand_r <= cand_r;
      for (int i = 0; i < KEPT; i++) begin
        prod_new_r[i]  <= PROD_W'(cand_h_r[i]) * PROD_W'(kept_r[i].d);
        prod_kept_r[i] <= PROD_W'(kept_r[i].h[D_W-1:0]) * PROD_W'(cand_d_r[i]);
      end
    end
    if (cand_last_r) begin
      prod_slot_r  <= cand_slot_r;
      prod_full_r  <= cand_full_r;
      prod_stuck_r <= cand_stuck_r;
    end
  end

  // insertion in rank order; a new candidate is the latest, so it passes only strictly lower ranks
  logic  [KEPT-1:0] outranks;
  cand_t [KEPT-1:0] kept_nxt;

  always_comb begin
    for (int i = 0; i < KEPT; i++) begin
      if (!kept_r[i].valid) begin
        outranks[i] = 1'b1;
      end else if (first_photon) begin
        outranks[i] = prod_new_r[i] > prod_kept_r[i];
      end else begin
        outranks[i] = prod_cand_r.h > kept_r[i].h;
      end
    end
    kept_nxt = kept_r;
    if (prod_valid_r) begin
      for (int i = 0; i < KEPT; i++) begin
        if (outranks[i]) begin
          kept_nxt[i] = i > 0 && outranks[i-1] ? kept_r[i-1] : prod_cand_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= '0;
    end else if (prod_last_r) begin
      kept_r <= '0;
    end else if (prod_valid_r) begin
      kept_r <= kept_nxt;
    end
  end

  // page placement, one kept candidate per cycle in rank order
  logic place_busy_r;
  logic [STEP_W-1:0] place_step_r;
  place_t [KEPT-1:0] place_r;
  logic [PAGES-1:0] mask_r;
  logic [COUNT_W-1:0] count_r;
  logic [SLOT_W-1:0] place_slot_r;
  logic place_full_r;
  logic place_stuck_r;
  logic write_r;
  logic [PAGES-1:0] page;
  logic [PAGES-1:0] need;
  logic [PAGES-1:0] added;
  logic [1:0] added_count;
  logic fits;

  always_comb begin
    page = PAGES'(1) << place_r[0].k[COARSE_W-1:2];
    need = page;
    if (place_r[0].k[1:0] == 2'd0) begin
      need = need | (page >> 1);
    end
    if (place_r[0].k[1:0] == 2'd3) begin
      need = need | (page << 1);
    end
    added = need & ~mask_r;
    added_count = 2'($countones(added));
    fits = place_r[0].valid && count_r + COUNT_W'(added_count) <= COUNT_W'(SEGMENTS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_busy_r <= 1'b0;
      place_step_r <= '0;
      write_r      <= 1'b0;
    end else begin
      write_r <= place_busy_r && place_step_r == STEP_W'(KEPT - 1);
      if (prod_last_r) begin
        place_busy_r <= 1'b1;
        place_step_r <= '0;
      end else if (place_busy_r) begin
        place_step_r <= place_step_r + 1'b1;
        if (place_step_r == STEP_W'(KEPT - 1)) begin
          place_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_last_r) begin
      for (int i = 0; i < KEPT; i++) begin
        place_r[i].valid <= kept_nxt[i].valid;
        place_r[i].k     <= kept_nxt[i].k;
      end
      mask_r        <= '0;
      count_r       <= '0;
      place_slot_r  <= prod_slot_r;
      place_full_r  <= prod_full_r;
      place_stuck_r <= prod_stuck_r;
    end else if (place_busy_r) begin
      place_r <= {place_t'('0), place_r[KEPT-1:1]};
      if (fits) begin
        mask_r  <= mask_r | need;
        count_r <= count_r + COUNT_W'(added_count);
      end
    end
  end

  assign o_write = write_r;
  assign o_slot = place_slot_r;
  assign o_info.mask = mask_r;
  assign o_info.coarse_sat = place_full_r;
  assign o_info.coarse_stuck = place_stuck_r;

`ifndef SYNTHESIS
  logic outranks_ordered;
  logic [COUNT_W-1:0] mask_pages;

  assign mask_pages = COUNT_W'($countones(mask_r));

  always_comb begin
    outranks_ordered = 1'b1;
    for (int i = 1; i < KEPT; i++) begin
      if (outranks[i-1] && !outranks[i]) begin
        outranks_ordered = 1'b0;
      end
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {in_valid_r, held_valid_r, test_valid_r, cand_valid_r, prod_valid_r, place_busy_r, write_r}
  ));

  a_bins_in_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      held_valid_r && !held_end |-> in_valid_r && !in_fold_r && in_k_r == held_k_r + 1'b1);

  a_channel_starts_with_fold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      in_valid_r && !in_fold_r && in_k_r == '0 |-> !held_valid_r);

  a_channel_ends_at_last_bin :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      held_end |-> !in_valid_r || in_fold_r);

  a_candidates_apart :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      cand_valid_r |-> !prod_valid_r && !prod_last_r);

  a_kept_in_rank_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      prod_valid_r |-> outranks_ordered);

  a_placement_done :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) prod_last_r |-> !place_busy_r);

  a_count_of_mask :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      place_busy_r || write_r |-> count_r == mask_pages);

  a_at_most_eight_pages :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      write_r |-> mask_pages <= COUNT_W'(SEGMENTS));

  a_free_shots_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      candidate && first_photon |-> free_shots != '0 && h_cut <= free_shots);
`endif

endmodule
