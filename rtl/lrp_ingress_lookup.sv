module lrp_ingress_lookup
  import lrp_pkg::*;
#(
    parameter int unsigned COUNT_W = 3
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [EV_LANES-1:0]               i_acc,
    input  logic [EV_LANES-1:0]               i_map,
    input  logic [EV_LANES-1:0]               i_run_fold,
    input  logic [EV_LANES-1:0][   PAGES-1:0] i_mask,
    input  logic [EV_LANES-1:0][  TBIN_W-1:0] i_tbin,
    input  logic [EV_LANES-1:0][    CH_W-1:0] i_chan,
    input  logic [EV_LANES-1:0][  BANK_W-1:0] i_bank,
    input  logic [EV_LANES-1:0][  SLOT_W-1:0] i_slot,
    input  logic [EV_LANES-1:0][   BIN_W-1:0] i_bin,
    input  logic [EV_LANES-1:0][   RES_W-1:0] i_res,
    input  logic                              i_buf,
    input  logic                              i_close,
    input  logic                              i_coarse,
    input  logic                              i_fence_buf,
    input  logic [   BANKS-1:0][ COUNT_W-1:0] i_count,
    output logic [   BANKS-1:0][ COUNT_W-1:0] o_s2_count,
    output logic [   BANKS-1:0][ COUNT_W-1:0] o_s3_count,
    output logic                              o_s2_fence,
    output logic                              o_s2_coarse,
    output logic                              o_s3_fence,
    output logic                              o_s3_coarse,
    output logic [   BANKS-1:0][EV_LANES-1:0] o_upd_valid,
    output upd_t [   BANKS-1:0][EV_LANES-1:0] o_upd
);

  // pages below page p
  function automatic logic [PAGES-1:0] pages_below(input logic [PAGE_W-1:0] page);
    logic [PAGES-1:0] below;
    for (int j = 0; j < PAGES; j++) begin
      below[j] = PAGE_W'(j) < page;
    end
    return below;
  endfunction

  // stage 2: page lookup of fine events
  logic [EV_LANES-1:0] s2_acc_r;
  logic [EV_LANES-1:0] s2_map_r;
  logic [EV_LANES-1:0] s2_run_fold_r;
  logic [EV_LANES-1:0][PAGES-1:0] s2_mask_r;
  logic [EV_LANES-1:0][TBIN_W-1:0] s2_tbin_r;
  logic [EV_LANES-1:0][CH_W-1:0] s2_chan_r;
  logic [EV_LANES-1:0][BANK_W-1:0] s2_bank_r;
  logic [EV_LANES-1:0][SLOT_W-1:0] s2_slot_r;
  logic [EV_LANES-1:0][BIN_W-1:0] s2_bin_r;
  logic [EV_LANES-1:0][RES_W-1:0] s2_res_r;
  logic s2_buf_r;
  logic s2_fence_r;
  logic s2_coarse_r;
  logic s2_fence_buf_r;
  logic [BANKS-1:0][COUNT_W-1:0] s2_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_acc_r <= '0;
      s2_map_r <= '0;
      s2_run_fold_r <= '0;
      s2_fence_r <= 1'b0;
      s2_coarse_r <= 1'b0;
      s2_count_r <= '0;
    end else begin
      s2_acc_r <= i_acc;
      s2_map_r <= i_map;
      s2_run_fold_r <= i_run_fold;
      s2_fence_r <= i_close || i_coarse;
      s2_coarse_r <= i_coarse;
      s2_count_r <= i_count;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_mask_r <= i_mask;
    s2_tbin_r <= i_tbin;
    s2_chan_r <= i_chan;
    s2_bank_r <= i_bank;
    s2_slot_r <= i_slot;
    s2_bin_r <= i_bin;
    s2_res_r <= i_res;
    s2_buf_r <= i_buf;
    s2_fence_buf_r <= i_fence_buf;
  end

  // segment of a fine event, from the selected pages below its page or below its run
  logic [EV_LANES-1:0][PAGE_W:0] lookup_segment;
  logic [EV_LANES-1:0][BIN_W-1:0] lookup_bin;
  logic [EV_LANES-1:0][EV_LANES-1:0] ev_same;

  always_comb begin
    for (int l = 0; l < EV_LANES; l++) begin
      logic [PAGE_W-1:0] page;
      logic [ PAGES-1:0] below;
      logic [ PAGES-1:0] run;
      logic [ PAGES-1:0] counted;
      page  = s2_tbin_r[l][TBIN_W-1-:PAGE_W];
      below = pages_below(page);
      // run[j] is set when pages j to p - 1 are all selected
      for (int j = PAGES - 1; j >= 0; j--) begin
        run[j] = s2_mask_r[l][j] || !below[j];
        if (j < PAGES - 1) begin
          run[j] = run[j] && run[j+1];
        end
      end
      counted = s2_mask_r[l] & below;
      if (s2_run_fold_r[l] && s2_mask_r[l][page]) begin
        counted = counted & ~run;
      end
      lookup_segment[l] = '0;
      for (int j = 0; j < PAGES; j++) begin
        lookup_segment[l] = lookup_segment[l] + (PAGE_W + 1)'(counted[j]);
      end
      if (s2_map_r[l]) begin
        lookup_bin[l] = {lookup_segment[l][SEG_W-1:0], s2_tbin_r[l][PAGE_OFFS_W-1:0]};
      end else if (s2_run_fold_r[l]) begin
        lookup_bin[l] = {lookup_segment[l][SEG_W-1:0], PAGE_OFFS_W'(0)};
      end else begin
        lookup_bin[l] = s2_bin_r[l];
      end
    end
  end

  // same channel and buffer bin among accumulated events
  always_comb begin
    ev_same = '0;
    for (int i = 0; i < EV_LANES; i++) begin
      for (int j = i + 1; j < EV_LANES; j++) begin
        ev_same[i][j] = s2_acc_r[i] && s2_acc_r[j] && s2_chan_r[i] == s2_chan_r[j]
            && lookup_bin[i] == lookup_bin[j];
      end
    end
  end

  // stage 3: one fence cycle is inserted in front of the events of a fencing marker's cycle
  logic [EV_LANES-1:0] s3_acc_r;
  logic [EV_LANES-1:0][EV_LANES-1:0] s3_same_r;
  logic [EV_LANES-1:0][BANK_W-1:0] s3_bank_r;
  logic [EV_LANES-1:0][SLOT_W-1:0] s3_slot_r;
  logic [EV_LANES-1:0][BIN_W-1:0] s3_bin_r;
  logic [EV_LANES-1:0][RES_W-1:0] s3_res_r;
  logic s3_buf_r;
  logic s3_fence_r;
  logic s3_coarse_r;
  logic s3_fence_buf_r;
  logic [BANKS-1:0][COUNT_W-1:0] s3_count_r;
  logic s3_hold;

  assign s3_hold = s3_fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_acc_r <= '0;
      s3_fence_r <= 1'b0;
      s3_coarse_r <= 1'b0;
      s3_count_r <= '0;
    end else if (s3_hold) begin
      s3_fence_r <= 1'b0;
    end else begin
      s3_acc_r <= s2_acc_r;
      s3_fence_r <= s2_fence_r;
      s3_coarse_r <= s2_coarse_r;
      s3_count_r <= s2_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!s3_hold) begin
      s3_same_r <= ev_same;
      s3_bank_r <= s2_bank_r;
      s3_slot_r <= s2_slot_r;
      s3_bin_r <= lookup_bin;
      s3_res_r <= s2_res_r;
      s3_buf_r <= s2_buf_r;
      s3_fence_buf_r <= s2_fence_buf_r;
    end
  end

  assign o_s2_count  = s2_count_r;
  assign o_s3_count  = s3_count_r;
  assign o_s2_fence  = s2_fence_r;
  assign o_s2_coarse = s2_coarse_r;
  assign o_s3_fence  = s3_fence_r;
  assign o_s3_coarse = s3_coarse_r;

  logic [BANKS-1:0][EV_LANES-1:0] merge_valid;
  upd_t [BANKS-1:0][EV_LANES-1:0] merge_upd;

  lrp_ingress_merge u_merge (
      .i_acc      (s3_acc_r),
      .i_same     (s3_same_r),
      .i_bank     (s3_bank_r),
      .i_slot     (s3_slot_r),
      .i_bin      (s3_bin_r),
      .i_res      (s3_res_r),
      .i_buf      (s3_buf_r),
      .o_upd_valid(merge_valid),
      .o_upd      (merge_upd)
  );

  // push registers, a coarse fence into the receive banks only
  logic [BANKS-1:0][EV_LANES-1:0] upd_valid_r;
  upd_t [BANKS-1:0][EV_LANES-1:0] upd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= '0;
      upd_r <= '0;
    end else if (s3_fence_r) begin
      upd_valid_r <= '0;
      upd_r <= '0;
      for (int b = 0; b < BANKS; b++) begin
        if (b < RX_BANKS || !s3_coarse_r) begin
          upd_valid_r[b][0]   <= 1'b1;
          upd_r[b][0].fence   <= 1'b1;
          upd_r[b][0].coarse  <= s3_coarse_r;
          upd_r[b][0].buf_sel <= s3_fence_buf_r;
        end
      end
    end else begin
      upd_valid_r <= merge_valid;
      upd_r <= merge_upd;
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd = upd_r;

`ifndef SYNTHESIS
  a_fence_cycle_empty :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s3_hold |-> (s2_count_r == '0 && !s2_fence_r));

  a_fence_one_cycle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) s3_fence_r |=> !s3_fence_r);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    for (genvar s = 0; s < EV_LANES; s++) begin : g_slot_checks
      a_hits_range :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
          upd_valid_r[b][s] && !upd_r[b][s].fence
          |-> upd_r[b][s].hits >= HITS_W'(1) && upd_r[b][s].hits <= HITS_W'(EV_LANES));

      if (s > 0) begin : g_packed
        a_slots_packed :
        assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
            upd_valid_r[b][s] |-> upd_valid_r[b][s-1]);
      end
    end
  end

  for (genvar l = 0; l < EV_LANES; l++) begin : g_lane_checks
    a_segment_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        s2_map_r[l] || s2_run_fold_r[l] |-> lookup_segment[l] < (PAGE_W + 1)'(SEGMENTS));
  end
`endif

endmodule
