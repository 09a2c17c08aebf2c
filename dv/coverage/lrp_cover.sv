module lrp_cover_win_owner (
    input logic i_clk,
    input logic i_rst_n,
    input logic at_bound
);

  // window write as close to its bank's release as the channel credit allows
  c_win_write_at_credit_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) at_bound);

endmodule

module lrp_cover_hist_bank #(
    parameter int LEVEL_BITS = 6,
    parameter int HITS_BITS  = 3,
    parameter int DISTANCES  = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [LEVEL_BITS-1:0] fifo_level,
    input logic                  issue,
    input logic                  issue_fence,
    input logic [ HITS_BITS-1:0] issue_hits,
    input logic                  head_waits,
    input logic                  select_update,
    input logic [ DISTANCES-1:0] select_forward,
    input logic                  select_corrected,
    input logic                  add_update,
    input logic                  near_full,
    input logic [ HITS_BITS-1:0] fit,
    input logic [ HITS_BITS-1:0] saturated
);

  // entry fifo
  c_bank_fifo_28 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fifo_level >= LEVEL_BITS'(28));

  // same-bin merge
  c_merge_4_hits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !issue_fence && issue_hits == HITS_BITS'(4));

  // saturation reached part way through a merged group
  c_saturation_in_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      add_update && near_full && fit != '0 && saturated != '0);

  // forwarding, by distance in cycles
  c_forward_distance_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_update && select_forward == DISTANCES'(1));

  c_forward_distance_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_update && select_forward == DISTANCES'(2));

  c_forward_distance_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_update && select_forward == DISTANCES'(4));

  c_forward_distance_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_update && select_forward == DISTANCES'(8));

  c_forward_distance_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_update && select_forward == DISTANCES'(16));

  // Bit d - 1 of the history marks an update d cycles ahead whose old value was a corrected read, so
  // the point is an update that takes a corrected value by forwarding rather than from the RAM.
  logic [DISTANCES-1:0] corrected_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_ahead_r <= '0;
    end else begin
      corrected_ahead_r <= {corrected_ahead_r[DISTANCES-2:0], select_corrected};
    end
  end

  c_forward_over_corrected_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_update && (select_forward & corrected_ahead_r) != '0);

  // sub-array busy with a write
  c_subarray_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) head_waits);

endmodule

module lrp_cover_hist_sweep (
    input logic i_clk,
    input logic i_rst_n,
    input logic held_by_credit
);

  c_sweep_held_by_credit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_by_credit);

endmodule

module lrp_cover_hist_scrub #(
    parameter int WORD_BITS = 11
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 arm,
    input logic                 scrub_on,
    input logic [WORD_BITS-1:0] scrub_word
);

  // arming with the scrubber part way through its pass
  c_arm_in_hist_scrub_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      arm && !$past(arm) && scrub_on && scrub_word != '0);

endmodule

module lrp_cover_seq #(
    parameter int CONTEXT_COUNT = 4
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [$clog2(CONTEXT_COUNT):0] in_use
);

  c_context_pool_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      in_use == ($clog2(CONTEXT_COUNT) + 1)'(CONTEXT_COUNT));

endmodule

module lrp_cover_dma_ring (
    input logic i_clk,
    input logic i_rst_n,
    input logic empty_drop,
    input logic table_done
);

  c_ring_empty_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) empty_drop);

  c_table_descriptor_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) table_done);

endmodule

module lrp_cover_dma (
    input logic i_clk,
    input logic i_rst_n,
    input logic flush_done,
    input logic flush_refused,
    input logic halt_set
);

  c_ring_flush_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_done);

  c_ring_flush_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_refused);

  c_axi_error_halt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) halt_set);

endmodule

module lrp_cover_ref (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       ref_valid,
    input logic [1:0] ref_have
);

  c_ref_lost_point :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ref_valid && ref_have == 2'b00);

  c_one_ref_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_valid && (ref_have == 2'b01 || ref_have == 2'b10));

endmodule

module lrp_cover_cal_snap (
    input logic i_clk,
    input logic i_rst_n,
    input logic below_table,
    input logic above_table
);

  c_temp_clamped_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) below_table);

  c_temp_clamped_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) above_table);

endmodule

module lrp_cover_cal_table (
    input logic i_clk,
    input logic i_rst_n,
    input logic swap_at_start,
    input logic scrub_cancelled
);

  c_table_swap_at_point_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) swap_at_start);

  // write-back of a corrected scrub read dropped for a load or factory write to its copy
  c_table_scrub_writeback_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scrub_cancelled);

endmodule

module lrp_cover_cal_factory (
    input logic i_clk,
    input logic i_rst_n,
    input logic done
);

  c_factory_run_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done);

endmodule

module lrp_cover_cal (
    input logic i_clk,
    input logic i_rst_n,
    input logic drift
);

  c_drift_flag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drift);

endmodule

module lrp_cover_merge #(
    parameter int BIN_BITS = 11
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                echo_valid,
    input logic [BIN_BITS-1:0] echo_bin
);

  c_echo_at_bin_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) echo_valid && echo_bin == '0);

  c_echo_at_bin_1023 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      echo_valid && echo_bin == BIN_BITS'(1023));

  // beyond the range of a point without zoom
  c_echo_above_bin_1023 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      echo_valid && echo_bin > BIN_BITS'(1023));

endmodule

module lrp_cover_health_stuck #(
    parameter int CHANNELS  = 64,
    parameter int THR_BITS  = 4,
    parameter int STAT_BITS = 6
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [CHANNELS-1:0]  stuck_map,
    input logic [THR_BITS-1:0]  stuck_thr,
    input logic [STAT_BITS-1:0] status
);

  // channels entering and leaving the map
  c_stuck_enter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (stuck_map & ~$past(stuck_map)) != '0);

  c_stuck_leave :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ($past(stuck_map) & ~stuck_map) != '0);

  c_stuck_map_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stuck_map == '1);

  // a new STUCK_POINTS moves the map without a check
  c_stuck_thr_moves_map :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stuck_thr != $past(stuck_thr) && stuck_map != $past(stuck_map));

  c_stuck_status_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) status[5] && !$past(status[5]));

endmodule

module lrp_cover_dma_table (
    input logic i_clk,
    input logic i_rst_n,
    input logic load_start,
    input logic load_done,
    input logic hold,
    input logic factory_active
);

  logic loading_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loading_r <= 1'b0;
    else if (load_start) loading_r <= 1'b1;
    else if (load_done) loading_r <= 1'b0;
  end

  // a load that waits for queued snapshots, for longer than one snapshot takes
  c_table_load_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_start ##1 hold);

  c_table_hold_two_snapshots :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold [* 170]);

  // a factory run requested while a load taken before it still runs
  c_table_load_in_factory_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) loading_r && factory_active);

endmodule

module lrp_cover_hist_pick #(
    parameter int RX_BANKS = 8
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                coarse_marker,
    input logic                draining,
    input logic [RX_BANKS-1:0] fence_seen,
    input logic [RX_BANKS-1:0] fence_now,
    input logic                pick_read,
    input logic                sweep_read,
    input logic                sweep_dump
);

  // coarse marker and its fence
  c_zoom_coarse_marker :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) coarse_marker);

  c_coarse_fence_all_banks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) draining && &(fence_seen | fence_now));

  // the last fences leave after the first ones, so the banks seen so far are held
  c_coarse_fences_apart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      draining && &(fence_seen | fence_now) && fence_seen != '0);

  // pick beside a processing sweep of the other buffer
  c_pick_beside_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick_read && sweep_read);

  c_pick_beside_dump_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pick_read && sweep_read && sweep_dump);

endmodule

module lrp_cover_zoom_phase #(
    parameter int COUNT_BITS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic marker,
    input logic in_pick,
    input logic coarse_marker,
    input logic guard_marker,
    input logic close,
    input logic close_short
);

  // markers taken after the coarse marker and before the guard marker
  logic [COUNT_BITS-1:0] early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) early_r <= '0;
    else if (coarse_marker) early_r <= '0;
    else if (marker && in_pick && !guard_marker && early_r != '1) early_r <= early_r + 1'b1;
  end

  // guard shots before the guard marker
  c_guard_after_one_shot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) guard_marker && early_r == '0);

  c_guard_after_several_shots :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      guard_marker && early_r >= COUNT_BITS'(2));

  // points without a fine shot
  c_zoom_short_close :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close && close_short);

  c_zoom_short_guard_closes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close && guard_marker);

endmodule

module lrp_cover_zoom_fine #(
    parameter int LANES = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [LANES-1:0] run_fold,
    input logic [LANES-1:0] out
);

  c_fine_run_fold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_fold != '0);

  c_fine_counted_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) out != '0);

endmodule

module lrp_cover_zoom_pick #(
    parameter int COARSE_BITS = 6,
    parameter int PAGE_COUNT  = 16,
    parameter int COUNT_BITS  = 4,
    parameter int SEGMENTS    = 8
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   placing,
    input logic                   valid,
    input logic                   fits,
    input logic [COARSE_BITS-1:0] coarse_bin,
    input logic [ PAGE_COUNT-1:0] added,
    input logic                   write,
    input logic [ COUNT_BITS-1:0] pages
);

  localparam logic [COARSE_BITS-1:0] LAST_BIN = '1;

  logic [COARSE_BITS-3:0] page;
  logic [ PAGE_COUNT-1:0] own;

  assign page = coarse_bin[COARSE_BITS-1:2];
  assign own  = PAGE_COUNT'(1) << page;

  // placement of a kept candidate
  c_pick_candidate_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) placing && valid && !fits);

  c_pick_eight_pages :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && pages == COUNT_BITS'(SEGMENTS));

  // page edges, with and without a neighbouring page
  c_page_below_added :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      placing && fits && coarse_bin[1:0] == 2'd0 && page != '0 && (added & (own >> 1)) != '0);

  c_page_above_added :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      placing && fits && coarse_bin[1:0] == 2'd3 && page != '1 && (added & (own << 1)) != '0);

  c_candidate_at_coarse_bin_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) placing && fits && coarse_bin == '0);

  c_candidate_at_coarse_bin_63 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      placing && fits && coarse_bin == LAST_BIN);

endmodule

module lrp_cover_zoom_segment #(
    parameter int BIN_BITS  = 10,
    parameter int OFFS_BITS = 7
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                zoom_bin,
    input logic [BIN_BITS-1:0] bin,
    input logic                run_start,
    input logic                unused
);

  logic segment_head;

  assign segment_head = zoom_bin && !unused && bin[OFFS_BITS-1:0] == '0 &&
      bin[BIN_BITS-1:OFFS_BITS] != '0;

  // first bin of a used segment above segment 0
  c_run_start_in_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment_head && run_start);

  c_segment_continues :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) segment_head && !run_start);

endmodule

bind lrp_hist_bank lrp_cover_hist_bank #(
    .LEVEL_BITS($bits(fifo_level)),
    .HITS_BITS ($bits(fit)),
    .DISTANCES ($bits(s3_fwd_r))
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .fifo_level    (fifo_level),
    .issue         (issue),
    .issue_fence   (head_r.fence),
    .issue_hits    (head_r.hits),
    .head_waits    (head_valid_r && head_wait_r),
    .select_update   (s3_valid_r && !s3_fence_r),
    .select_forward  (s3_fwd_r),
    .select_corrected(s3_valid_r && !s3_fence_r && s3_read_r && ram_ce[s3_buf_r][s3_sub_r]),
    .add_update      (s4_valid_r && !s4_fence_r),
    .near_full     (near_full),
    .fit           (fit),
    .saturated     (saturated)
);

bind lrp_hist_sweep lrp_cover_hist_sweep u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .held_by_credit(active_r && bin_r == '0 && !i_chan_credit)
);

bind lrp_hist lrp_cover_hist_scrub #(
    .WORD_BITS($bits(scrub_addr_r))
) u_cover_scrub (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .arm       (i_arm),
    .scrub_on  (i_ecc_cfg.hist_scrub),
    .scrub_word(scrub_addr_r)
);

bind lrp_seq lrp_cover_seq #(
    .CONTEXT_COUNT(lrp_pkg::CONTEXTS)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .in_use (o_ctx_in_use)
);

bind lrp_dma_ring lrp_cover_dma_ring u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .empty_drop(eng_r == ENG_IDLE && claim_pend_r && !i_halted && ring_empty),
    .table_done(o_tbl_load_done)
);

bind lrp_dma lrp_cover_dma u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .flush_done   (o_flush_done),
    .flush_refused(o_flush_refused),
    .halt_set     (halt_set)
);

bind lrp_ref lrp_cover_ref u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .ref_valid(o_ref_valid),
    .ref_have (o_ref.have)
);

bind lrp_cal_snap lrp_cover_cal_snap u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .below_table(state_r == SNAP_SETUP && temp_delta < 0),
    .above_table(state_r == SNAP_SETUP && temp_delta >= 0 && unsigned'(temp_delta) > top_delta)
);

bind lrp_cal_table lrp_cover_cal_table u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .swap_at_start  (swap_at_start),
    .scrub_cancelled((scrub_result && ram_ce[scrub_copy_r] && scrub_cancel) ||
                     (scrub_wb_pend_r && scrub_copy_written))
);

bind lrp_cal_factory lrp_cover_cal_factory u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .done   (o_done)
);

bind lrp_cal lrp_cover_cal u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .drift  (o_drift)
);

bind lrp_merge lrp_cover_merge #(
    .BIN_BITS($bits(o_cand.pos))
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .echo_valid(o_valid && o_cand.has_echo),
    .echo_bin  (o_cand.pos)
);

bind lrp_health lrp_cover_health_stuck #(
    .CHANNELS ($bits(o_stuck_map)),
    .THR_BITS ($bits(i_stuck_thr)),
    .STAT_BITS($bits(o_status))
) u_cover_stuck (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .stuck_map(o_stuck_map),
    .stuck_thr(i_stuck_thr),
    .status   (o_status)
);

bind lrp_dma lrp_cover_dma_table u_cover_table (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .load_start    (o_tbl_load_start),
    .load_done     (o_tbl_load_done),
    .hold          (i_tbl_hold),
    .factory_active(i_factory_active)
);

bind lrp_win_owner_mon lrp_cover_win_owner u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n === 1'b1 && armed),
    .at_bound(rewrite && distance == longint'(CREDIT_BOUND))
);

bind lrp_hist lrp_cover_hist_pick #(
    .RX_BANKS($bits(coarse_seen_r))
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .coarse_marker(i_coarse_valid),
    .draining     (pick_state_r == PICK_DRAIN),
    .fence_seen   (coarse_seen_r),
    .fence_now    (fence_coarse[$bits(coarse_seen_r)-1:0]),
    .pick_read    (pick_read_r),
    .sweep_read   (sweep_read),
    .sweep_dump   (u_sweep.dump_r)
);

bind lrp_ingress_frame lrp_cover_zoom_phase u_cover_phase (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .marker       (i_mrk_take && state_r == FRAME_RUN),
    .in_pick      (zoom && phase_r == PHASE_PICK),
    .coarse_marker(coarse_mrk),
    .guard_marker (guard_mrk),
    .close        (close_now),
    .close_short  (close_short)
);

bind lrp_ingress_check lrp_cover_zoom_fine #(
    .LANES($bits(ev_out))
) u_cover_fine (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .run_fold(ev_run_fold),
    .out     (ev_out)
);

bind lrp_zoom_pick lrp_cover_zoom_pick #(
    .COARSE_BITS($bits(place_r[0].k)),
    .PAGE_COUNT ($bits(mask_r)),
    .COUNT_BITS ($bits(count_r)),
    .SEGMENTS   (lrp_pkg::SEGMENTS)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .placing   (place_busy_r),
    .valid     (place_r[0].valid),
    .fits      (fits),
    .coarse_bin(place_r[0].k),
    .added     (added),
    .write     (write_r),
    .pages     (count_r)
);

bind lrp_peak lrp_cover_zoom_segment #(
    .BIN_BITS ($bits(i_bin.pos.bin)),
    .OFFS_BITS(lrp_pkg::PAGE_OFFS_W)
) u_cover_segment (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .zoom_bin (i_bin.pos.valid && i_ctx[i_bin.pos.ctx].cfg.zoom),
    .bin      (i_bin.pos.bin),
    .run_start(i_bin.z.run_start),
    .unused   (i_bin.z.unused)
);

module lrp_cover_coinc_support #(
    parameter int LISTS  = 5,
    parameter int CANDS  = 8,
    parameter int DIFF_W = 23
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    compare_step,
    input logic [LISTS-1:0]                        compare_lists,
    input logic [LISTS-1:0][CANDS-1:0][DIFF_W-1:0] diff,
    input logic [LISTS-1:0][CANDS-1:0]             diff_valid,
    input logic [ DIFF_W-1:0]                      window,
    input logic                                    support_step,
    input logic                                    space_hit,
    input logic                                    prev_hit,
    input logic                                    diag_hit,
    input logic                                    edge_absent,
    input logic                                    prev_absent
);

  logic at_window;

  always_comb begin
    at_window = 1'b0;
    for (int list = 0; list < LISTS; list++) begin
      for (int entry = 0; entry < CANDS; entry++) begin
        at_window |= compare_lists[list] && diff_valid[list][entry] &&
            (diff[list][entry] == window || diff[list][entry] == DIFF_W'(-$signed(window)));
      end
    end
  end

  // range difference exactly at 16 WINDOW
  c_coinc_diff_at_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) compare_step && at_window);

  // support from each neighbour kind
  c_coinc_space_support :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) support_step && space_hit);

  c_coinc_prev_support :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) support_step && prev_hit);

  c_coinc_diag_support :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) support_step && diag_hit);

  // absent neighbours counted as support
  c_coinc_edge_absent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) support_step && edge_absent);

  c_coinc_no_previous_point :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) support_step && prev_absent);

endmodule

module lrp_cover_coinc_cut (
    input logic i_clk,
    input logic i_rst_n,
    input logic flag_channel,
    input logic drop_channel,
    input logic all_removed,
    input logic lower_rank_kept,
    input logic four_of_four
);

  // a channel that fills all four echo slots with ECHOES = 4
  c_four_of_four_echoes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) four_of_four);

  // each action
  c_coinc_flag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flag_channel);

  c_coinc_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_channel);

  // a channel with every candidate removed
  c_coinc_all_removed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) all_removed);

  // the cut keeps a candidate after a better-ranked one was removed
  c_coinc_lower_rank_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lower_rank_kept);

endmodule

bind lrp_coinc_support lrp_cover_coinc_support #(
    .LISTS (LISTS),
    .CANDS (lrp_pkg::CANDIDATES),
    .DIFF_W(DIFF_W)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .compare_step (c_valid_r && c_step_r.cand && c_chan_r.enable),
    .compare_lists(c_chan_r.compare),
    .diff         (c_diff_r),
    .diff_valid   (c_near_valid_r),
    .window       (window_signed),
    .support_step (p_valid_r && p_step_r.cand && p_chan_r.enable),
    .space_hit    ((p_chan_r.compare[L_LEFT] && p_hit_r[L_LEFT]) || (p_chan_r.compare[L_RIGHT] && p_hit_r[L_RIGHT])),
    .prev_hit     (p_chan_r.compare[L_PREV] && p_hit_r[L_PREV]),
    .diag_hit     ((p_chan_r.compare[L_PREV_LEFT] && p_hit_r[L_PREV_LEFT]) ||
                   (p_chan_r.compare[L_PREV_RIGHT] && p_hit_r[L_PREV_RIGHT])),
    .edge_absent  (p_chan_r.free[L_LEFT] || p_chan_r.free[L_RIGHT]),
    .prev_absent  (p_chan_r.free[L_PREV] || p_chan_r.free[L_PREV_LEFT] || p_chan_r.free[L_PREV_RIGHT])
);

bind lrp_coinc_cut lrp_cover_coinc_cut u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .flag_channel   (i_valid && i_first && i_enable && !i_remove),
    .drop_channel   (i_valid && i_first && i_remove),
    .all_removed    (i_valid && i_last && !i_empty && work.coinc_drop && work.keep == '0),
    .lower_rank_kept(i_valid && !i_first && !i_empty && !i_dropped && !removed && reached && work_r.coinc_drop),
    .four_of_four   (i_valid && i_last && i_echoes == 3'd4 && $countones(work.keep) == 4)
);

module lrp_cover_code #(
    parameter int SPAN_W  = 3,
    parameter int LATENCY = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              ready,
    input logic              request,
    input logic [       7:0] tag,
    input logic [SPAN_W-1:0] span,
    input logic              enable,
    input logic              answer
);

  logic                           take;
  logic [LATENCY-1:0][SPAN_W-1:0] span_r;
  logic [LATENCY-1:0]             enable_r;
  logic [ SPAN_W-1:0]             answer_span;
  logic                           answer_enable;
  logic                           ready_seen_r;

  assign take = request && ready;

  // CODE_CFG of each request in flight, as it stood when the request was taken
  always_ff @(posedge i_clk) begin
    span_r   <= {span_r[LATENCY-2:0], span};
    enable_r <= {enable_r[LATENCY-2:0], enable};
  end

  assign answer_span   = span_r[LATENCY-1];
  assign answer_enable = enable_r[LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_seen_r <= 1'b0;
    else if (ready) ready_seen_r <= 1'b1;
  end

  // consecutive tags of one setting that cross into the next epoch, as the shots of a point do
  logic              last_take_r;
  logic [       7:0] last_tag_r;
  logic [SPAN_W-1:0] last_span_r;
  logic              last_enable_r;
  logic              epoch_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_take_r <= 1'b0;
    else if (take) last_take_r <= 1'b1;
    if (take) begin
      last_tag_r    <= tag;
      last_span_r   <= span;
      last_enable_r <= enable;
    end
  end

  assign epoch_step = take && last_take_r && enable && last_enable_r && span == last_span_r
      && tag == last_tag_r + 8'd1 && (tag & ((8'd1 << span) - 8'd1)) == '0;

  // answers by span
  c_code_span_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(1));

  c_code_span_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(2));

  c_code_span_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(3));

  c_code_span_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(4));

  c_code_span_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(5));

  c_code_span_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(6));

  c_code_span_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      answer && answer_enable && answer_span == SPAN_W'(7));

  c_code_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) answer && !answer_enable);

  c_code_epoch_step_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(1));

  c_code_epoch_step_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(2));

  c_code_epoch_step_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(3));

  c_code_epoch_step_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(4));

  c_code_epoch_step_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(5));

  c_code_epoch_step_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(6));

  c_code_epoch_step_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_step && span == SPAN_W'(7));

  // request stream
  c_code_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take [* 4]);

  c_code_request_at_first_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ready && !ready_seen_r && request);

endmodule

module lrp_cover_local #(
    parameter int CANDS   = 8,
    parameter int BLOCKS  = 16,
    parameter int BLOCK_W = 4,
    parameter int SUM_W   = 22,
    parameter int TBIN_W  = 11
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           ask_step,
    input logic [ CANDS-1:0]              valid,
    input logic [ CANDS-1:0][BLOCK_W-1:0] block,
    input logic [BLOCKS-1:0]              local_ok,
    input logic [BLOCKS-1:0]              run_start,
    input logic                           entry_block_step,
    input logic [ BLOCK_W-1:0]            entry_block,
    input logic                           select_step,
    input logic                           own_have,
    input logic                           left_have,
    input logic                           right_have,
    input logic                           take_own,
    input logic                           take_right,
    input logic [   SUM_W-1:0]            own_sum,
    input logic [   SUM_W-1:0]            left_sum,
    input logic [   SUM_W-1:0]            right_sum,
    input logic [   SUM_W-1:0]            bsum,
    input logic                           zoom,
    input logic                           first_photon,
    input logic [  TBIN_W-1:0]            gate_lo,
    input logic [  TBIN_W-1:0]            gate_hi,
    input logic                           rank_step,
    input logic [ CANDS-1:0]              pass,
    input logic                           reject
);

  localparam logic [BLOCK_W-1:0] LAST_BLOCK = BLOCK_W'(BLOCKS - 1);

  logic at_first_block;
  logic at_last_block;
  logic across_run;

  // list entries and the run marks beside them
  always_comb begin
    at_first_block = 1'b0;
    at_last_block  = 1'b0;
    across_run     = 1'b0;
    for (int entry = 0; entry < CANDS; entry++) begin
      at_first_block |= valid[entry] && block[entry] == '0;
      at_last_block |= valid[entry] && block[entry] == LAST_BLOCK;
      if (block[entry] != '0) begin
        across_run |= valid[entry] && local_ok[block[entry]-1'b1] && run_start[block[entry]];
      end
      if (block[entry] != LAST_BLOCK) begin
        across_run |= valid[entry] && local_ok[block[entry]+1'b1] && run_start[block[entry]+1'b1];
      end
    end
  end

  // the member that sets the level, one step after its block was selected
  logic [BLOCK_W-1:0] select_block_r;
  logic               left_wins;
  logic               own_wins;
  logic               right_wins;
  logic [BLOCK_W-1:0] winner_block;
  logic [  SUM_W-1:0] winner_sum;
  logic               winner_cut;
  logic [ TBIN_W-1:0] block_lo;
  logic [ TBIN_W-1:0] block_hi;

  always_ff @(posedge i_clk) begin
    if (entry_block_step) select_block_r <= entry_block;
  end

  assign own_wins   = take_own;
  assign right_wins = !take_own && take_right;
  assign left_wins  = !take_own && !take_right && left_have;

  always_comb begin
    winner_block = select_block_r;
    winner_sum   = own_sum;
    if (right_wins) begin
      winner_block = select_block_r + 1'b1;
      winner_sum   = right_sum;
    end else if (left_wins) begin
      winner_block = select_block_r - 1'b1;
      winner_sum   = left_sum;
    end
    block_lo = TBIN_W'({winner_block, 6'b0});
    block_hi = TBIN_W'({winner_block, 6'b111111});
    // a gate or the fold bin of a run leaves the block short of 64 valid bins
    winner_cut = zoom ? first_photon && run_start[winner_block]
        : block_lo < gate_lo || block_hi > gate_hi;
  end

  c_local_entry_block_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ask_step && at_first_block);

  c_local_entry_block_15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ask_step && at_last_block);

  // a block with a local sum beside the entry, but in another run of a zoom point
  c_local_neighbour_other_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ask_step && across_run);

  // which of the three blocks sets a level above B
  c_local_level_left :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_step && left_wins && left_sum > bsum);

  c_local_level_own :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_step && own_wins && own_sum > bsum);

  c_local_level_right :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_step && right_wins && right_sum > bsum);

  c_local_level_cut_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_step && (own_wins || right_wins || left_wins) && winner_sum > bsum && winner_cut);

  c_local_level_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      select_step && (own_have || left_have || right_have)
          && !((own_wins || right_wins || left_wins) && winner_sum > bsum));

  // outcome against T_e
  c_local_entry_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rank_step && pass != '0);

  c_local_reject_counted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reject);

endmodule

module lrp_cover_code_front (
    input logic        i_clk,
    input logic        i_rst_n,
    input int unsigned late_fires
);

  // shot fired uncoded because its answer was not in
  c_code_fired_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) late_fires != $past(late_fires));

endmodule

bind lrp_code lrp_cover_code #(
    .SPAN_W ($bits(i_cfg.span)),
    .LATENCY(lrp_pkg::CODE_LATENCY)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .ready  (o_req_ready),
    .request(i_req_valid),
    .tag    (i_req_tag),
    .span   (i_cfg.span),
    .enable (i_cfg.enable),
    .answer (o_rsp_valid)
);

bind lrp_peak_post lrp_cover_local #(
    .CANDS  (lrp_pkg::CANDIDATES),
    .BLOCKS (lrp_pkg::BG_BLOCKS),
    .BLOCK_W($bits(block_r[0])),
    .SUM_W  (lrp_pkg::BSUM_W),
    .TBIN_W (lrp_pkg::TBIN_W)
) u_cover_local (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .ask_step        (state_r == POST_ASK && local_r),
    .valid           (valid_r),
    .block           (block_r),
    .local_ok        (i_bg.blk_local_ok),
    .run_start       (i_bg.blk_run),
    .entry_block_step(entry_req_r),
    .entry_block     (entry_block_r),
    .select_step     (select_req_r && local_r),
    .own_have        (select_own_have_r),
    .left_have       (select_left_have_r),
    .right_have      (select_right_have_r),
    .take_own        (take_own),
    .take_right      (take_right),
    .own_sum         (select_own_r),
    .left_sum        (select_left_r),
    .right_sum       (select_right_r),
    .bsum            (bg_bsum_r),
    .zoom            (i_ctx[ctx_r].cfg.zoom),
    .first_photon    (i_ctx[ctx_r].cfg.mode == lrp_pkg::MODE_FIRST_PHOTON),
    .gate_lo         (i_ctx[ctx_r].cfg.gate_lo),
    .gate_hi         (i_ctx[ctx_r].cfg.gate_hi),
    .rank_step       (state_r == POST_RANK && local_r),
    .pass            (pass_r),
    .reject          (o_reject_inc != '0)
);

bind tb_top lrp_cover_code_front u_cover_code (
    .i_clk     (clk),
    .i_rst_n   (vif.rst_n),
    .late_fires(vif.code_late_fires)
);

module lrp_cover_xyz
  import lrp_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 item_valid,
    input xyz_rec_t             item,
    input logic                 wr_valid,
    input angle_wr_t            wr,
    input logic                 shadow_ready,
    input logic [SWAPS_W-1:0]   swaps
);

  // The table rows are not ports, so the cover keeps its own copies from the
  // write port. No word is written while the shadow is ready, so a swap seen
  // on o_swaps finds the shadow complete.
  logic [ANGLE_ROWS-1:0][31:0] shadow_rows;
  logic [ANGLE_ROWS-1:0][31:0] active_rows;
  logic [ANGLE_ROWS-1:0][31:0] previous_rows;
  logic [   SWAPS_W-1:0]       swaps_r;
  logic                        ready_r;
  logic                        fell_r;
  logic [             1:0]     swapped_r;
  logic [             2:0]     echoes_r;
  logic [             2:0]     echoes;
  logic                        swapped;
  logic                        transformed;
  logic                        record_end;
  logic [  ANGLE_ADDR_W-1:0]   row_index;
  logic [            31:0]     row;
  logic [       ANGLE_W-1:0]   azimuth;
  logic [       ANGLE_W-1:0]   eps_turned;
  logic [       ANGLE_W-1:0]   az_turned;
  logic [             1:0]     eps_quadrant;
  logic [             1:0]     az_quadrant;

  assign swapped = swaps != swaps_r;
  assign transformed = item_valid && item.xyz_on && item.item.rec.has_echo && !item.item.rec.flags.no_angle;
  assign record_end = item_valid && item.xyz_on && item.item.rec.last;
  assign row_index = item.item.rec.chan[ANGLE_ADDR_W-1:0];
  assign row = (item.swaps == swaps_r) ? active_rows[row_index] : previous_rows[row_index];
  assign azimuth = item.alpha + row[31:16];
  assign eps_turned = row[15:0] + 16'h2000;
  assign az_turned = azimuth + 16'h2000;
  assign eps_quadrant = eps_turned[15:14];
  assign az_quadrant = az_turned[15:14];
  assign echoes = echoes_r + {2'b00, item.item.rec.has_echo};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swaps_r   <= '0;
      ready_r   <= 1'b0;
      fell_r    <= 1'b0;
      swapped_r <= '0;
      echoes_r  <= '0;
    end else begin
      swaps_r   <= swaps;
      ready_r   <= shadow_ready;
      fell_r    <= ready_r && !shadow_ready;
      swapped_r <= {swapped_r[0], swapped};
      if (item_valid) echoes_r <= item.item.rec.last ? 3'd0 : echoes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && swapped) begin
      previous_rows <= active_rows;
      active_rows   <= shadow_rows;
      shadow_rows   <= active_rows;
    end else if (i_rst_n && wr_valid) begin
      shadow_rows[wr.addr] <= wr.data;
    end
  end

  // quadrant steps of both rotations
  c_xyz_eps_quadrant_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && eps_quadrant == 2'd0);

  c_xyz_eps_quadrant_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && eps_quadrant == 2'd1);

  c_xyz_eps_quadrant_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && eps_quadrant == 2'd2);

  c_xyz_eps_quadrant_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && eps_quadrant == 2'd3);

  c_xyz_az_quadrant_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && az_quadrant == 2'd0);

  c_xyz_az_quadrant_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && az_quadrant == 2'd1);

  c_xyz_az_quadrant_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && az_quadrant == 2'd2);

  c_xyz_az_quadrant_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) transformed && az_quadrant == 2'd3);

  // point without a valid table
  c_xyz_no_angle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      item_valid && item.xyz_on && item.item.rec.flags.no_angle);

  // swap at a point boundary
  c_xyz_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) swapped);

  // ready shadow cancelled by a load start, with no swap within a cycle of the fall
  c_xyz_swap_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fell_r && !swapped && swapped_r == 2'b00);

  // long records by echo count
  c_xyz_long_record_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_end && echoes == 3'd0);

  c_xyz_long_record_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_end && echoes == 3'd1);

  c_xyz_long_record_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_end && echoes == 3'd2);

  c_xyz_long_record_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_end && echoes == 3'd3);

  c_xyz_long_record_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_end && echoes == 3'd4);

endmodule

bind lrp_xyz lrp_cover_xyz u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .item_valid  (o_valid),
    .item        (o_item),
    .wr_valid    (i_wr_valid),
    .wr          (i_wr),
    .shadow_ready(o_shadow_ready),
    .swaps       (o_swaps)
);

module lrp_cover_ecc
  import lrp_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input ecc_ev_t       [ECC_CLASSES-1:0] ev,
    input ecc_inj_done_t [ECC_CLASSES-1:0] inj_done
);

  // corrected reads by class
  c_ecc_hist_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_HIST].ce != '0);

  c_ecc_table_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_TABLE].ce != '0);

  c_ecc_coef_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_COEF].ce != '0);

  c_ecc_dump_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_DUMP].ce != '0);

  // uncorrectable reads by class
  c_ecc_hist_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_HIST].ue != '0);

  c_ecc_table_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_TABLE].ue != '0);

  c_ecc_coef_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_COEF].ue != '0);

  c_ecc_dump_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev[ECC_DUMP].ue != '0);

  // writes that took an injection, by class
  c_ecc_hist_injected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inj_done[ECC_HIST].done);

  c_ecc_table_injected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inj_done[ECC_TABLE].done);

  c_ecc_coef_injected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inj_done[ECC_COEF].done);

  c_ecc_dump_injected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inj_done[ECC_DUMP].done);

endmodule

bind lrp_regs_ecc lrp_cover_ecc u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .ev      (i_ev),
    .inj_done(i_inj_done)
);
