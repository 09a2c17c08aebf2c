module lrp_hist_fv
  import lrp_pkg::*;
  import lrp_ecc_pkg::*;
#(
    parameter int FV_BANKS = 2,
    parameter int FV_BINS = 16,
    parameter int FV_FIFO_DEPTH = BANK_FIFO_DEPTH,
    parameter int FV_RES_BITS = RES_W
) (
    input logic                                                 i_clk,
    input logic [                     EV_LANES-1:0]             i_event_valid,
    input logic [                     EV_LANES-1:0][BANK_W-1:0] i_event_chan,
    input logic [                     EV_LANES-1:0][ BIN_W-1:0] i_event_bin,
    input logic [                     EV_LANES-1:0][ RES_W-1:0] i_event_res,
    input logic                                                 i_event_buf,
    input logic                                                 i_fence,
    input logic                                                 i_fence_buf,
    input logic                                                 i_check,
    input logic                                                 i_track_buf,
    input logic [                        BIN_W-1:0]             i_track_bin,
    input bin_t [                     FV_BANKS-1:0]             i_preset,
    input logic [HIST_W+ecc_check_bits(HIST_W)-1:0]             i_read_flip
);

  localparam int BANK_BITS = $clog2(FV_BANKS);
  localparam int BIN_BITS = $clog2(FV_BINS);
  localparam int SUB_DEPTH = FV_BINS / SUBARRAYS;
  localparam int INIT_ADDR_W = $clog2(SUB_DEPTH);
  localparam int COUNT_W = 8;
  localparam int ENTRY_COUNT_W = $clog2(EV_LANES + 1);
  localparam int QUEUE_DEPTH = FV_FIFO_DEPTH + 1;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int FLIGHT = 5;
  localparam int STAGES = 8;
  localparam int FWD_SEEN = 5;

  // An idle bank has issued and written every entry pushed this long ago. Each sub-array wait is
  // spent on the write of an entry issued earlier, so there are no more waits than entries.
  localparam int DRAIN_CYCLES = 2 * QUEUE_DEPTH + 7;
  localparam int QUIET_W = $clog2(DRAIN_CYCLES + 1);

  if (FV_BANKS < 2 || FV_BANKS > RX_BANKS || (FV_BANKS & (FV_BANKS - 1)) != 0 ||
      FV_RES_BITS < 1 || FV_RES_BITS > RES_W) begin : g_bad_param
    $error("lrp_hist_fv: unsupported harness size");
  end

`ifndef FORMAL
  // simulation flips in the stand-in of lrp_ram_sp itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flip;
  assign unused_flip = ^i_read_flip;
  /* verilator lint_on UNUSEDSIGNAL */
  int failures = 0;
  int covered[14] = '{default: 0};
`endif

  // reset cycles, then running; the simulator needs four, so that the read pipelines of the ECC
  // wrappers, which have no reset, hold known values
`ifdef FORMAL
  localparam int RESET_CYCLES = 1;
`else
  localparam int RESET_CYCLES = 4;
`endif

  localparam int CHECK_W = ecc_check_bits(HIST_W);

  // check bits of a bin word, from the code tables
  function automatic logic [CHECK_W-1:0] check_of(bin_t data);
    logic [CHECK_W-1:0] check;
    for (int i = 0; i < CHECK_W; i++) begin
      check[i] = ^(data & ECC_ROWS_25[i]) ^ ECC_INV_25[i];
    end
    return check;
  endfunction

  typedef struct packed {
    bin_t value;
    logic [HITS_W-1:0] sat;
  } applied_t;

  // one hit, or a saturated hit when the bin is full
  function automatic bin_t add_hit(bin_t value, logic [RES_W-1:0] res);
    bin_t result;
    result = value;
    if (value.cnt != '1) begin
      result.cnt  = value.cnt + 1'b1;
      result.rsum = value.rsum + RSUM_W'(res);
    end
    return result;
  endfunction

  // the hits of an entry in lane order, as many as fit below 1,023
  function automatic applied_t add_entry(bin_t value, upd_t entry);
    logic [CNT_W-1:0] room;
    logic [CNT_W-1:0] taken;
    logic [RSUM_W-1:0] added;
    applied_t result;
    room  = CNT_W'(1023) - value.cnt;
    taken = CNT_W'(entry.hits) < room ? CNT_W'(entry.hits) : room;
    added = '0;
    for (int hit = 0; hit < EV_LANES; hit++) begin
      if (CNT_W'(hit) < taken) begin
        added = added + RSUM_W'(entry.res[hit]);
      end
    end
    result.value.cnt = value.cnt + taken;
    result.value.rsum = value.rsum + added;
    result.sat = entry.hits - HITS_W'(taken);
    return result;
  endfunction

  logic [RESET_CYCLES-1:0] reset_r = '0;
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    reset_r <= {reset_r, 1'b1};
  end

  assign rst_n_r = reset_r[RESET_CYCLES-1];

  // initial clear
  logic init_r;
  logic [INIT_ADDR_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == INIT_ADDR_W'(SUB_DEPTH - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  // tracked bin, the same in every bank, and the preset the initial clear writes, chosen freely
  // in the reset cycle
  logic track_buf_r;
  logic [BIN_BITS-1:0] track_bin_r;
  bin_t [FV_BANKS-1:0] preset_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      track_buf_r <= i_track_buf;
      track_bin_r <= i_track_bin[BIN_BITS-1:0];
      preset_r    <= i_preset;
    end
  end

  // bank outputs
  logic [FV_BANKS-1:0][LEVEL_W-1:0] level;
  logic [FV_BANKS-1:0] idle;
  bin_t [FV_BANKS-1:0] sweep_data;
  logic [FV_BANKS-1:0] fence_retire;
  logic [FV_BANKS-1:0][HITS_W-1:0] sat;
  logic [FV_BANKS-1:0][$clog2(BUFFERS * SUBARRAYS):0] ce_count;
  logic [FV_BANKS-1:0][$clog2(BUFFERS * SUBARRAYS):0] ue_count;

  // read-back of the tracked bin through the sweep port, in every bank at once like the sweep
  logic check_start;
  logic check_rd_r;
  logic check_d1_r;
  logic check_d2_r;
  logic check_d3_r;
  logic window;
  logic sweeping;

  assign window = check_rd_r || check_d1_r || check_d2_r;
  assign check_start = i_check && rst_n_r && !init_r && &idle && !window;
  assign sweeping = check_start || window;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      check_rd_r <= 1'b0;
      check_d1_r <= 1'b0;
      check_d2_r <= 1'b0;
      check_d3_r <= 1'b0;
    end else begin
      check_rd_r <= check_start;
      check_d1_r <= check_rd_r;
      check_d2_r <= check_d1_r;
      check_d3_r <= check_d2_r;
    end
  end

  // Events of channel c go to bank c, slot 0. While the tracked buffer is read back, only the
  // other buffer takes events, as a closed buffer does during its sweep.
  logic push_open;
  logic [EV_LANES-1:0] event_on;
  logic [EV_LANES-1:0][BANK_W-1:0] event_bank;
  logic [EV_LANES-1:0][BIN_W-1:0] event_bin;
  logic [EV_LANES-1:0][RES_W-1:0] event_res;
  logic [EV_LANES-1:0][EV_LANES-1:0] event_same;

  assign push_open = rst_n_r && !init_r;

  always_comb begin
    for (int lane = 0; lane < EV_LANES; lane++) begin
      event_on[lane] = i_event_valid[lane] && push_open && !i_fence &&
          !(sweeping && i_event_buf == track_buf_r);
      event_bank[lane] = BANK_W'(i_event_chan[lane][BANK_BITS-1:0]);
      event_bin[lane] = BIN_W'(i_event_bin[lane][BIN_BITS-1:0]);
      event_res[lane] = RES_W'(i_event_res[lane][FV_RES_BITS-1:0]);
    end
    event_same = '0;
    for (int i = 0; i < EV_LANES; i++) begin
      for (int j = i + 1; j < EV_LANES; j++) begin
        event_same[i][j] = event_on[i] && event_on[j] && event_bank[i] == event_bank[j] &&
            event_bin[i] == event_bin[j];
      end
    end
  end

  // merge and steering of the design
  logic [BANKS-1:0][EV_LANES-1:0] merge_valid;
  upd_t [BANKS-1:0][EV_LANES-1:0] merge_upd;

  lrp_ingress_merge u_merge (
      .i_acc      (event_on),
      .i_same     (event_same),
      .i_bank     (event_bank),
      .i_slot     ('0),
      .i_bin      (event_bin),
      .i_res      (event_res),
      .i_buf      (i_event_buf),
      .o_upd_valid(merge_valid),
      .o_upd      (merge_upd)
  );

  // the events of a cycle are taken only if every bank has room for its entries, as ingress holds
  // its ready low; a fence takes a cycle of its own
  logic [FV_BANKS-1:0][ENTRY_COUNT_W-1:0] entries;
  logic events_fit;
  logic room_for_fence;
  logic fence_push;
  logic [EV_LANES-1:0] accepted;
  logic [FV_BANKS-1:0][EV_LANES-1:0] push_valid;
  upd_t [FV_BANKS-1:0][EV_LANES-1:0] push;

  always_comb begin
    events_fit = 1'b1;
    room_for_fence = 1'b1;
    for (int k = 0; k < FV_BANKS; k++) begin
      entries[k] = '0;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        entries[k] = entries[k] + ENTRY_COUNT_W'(merge_valid[k][lane]);
      end
      if (LEVEL_W'(entries[k]) + level[k] > LEVEL_W'(FV_FIFO_DEPTH)) begin
        events_fit = 1'b0;
      end
      if (level[k] == LEVEL_W'(FV_FIFO_DEPTH)) begin
        room_for_fence = 1'b0;
      end
    end
    fence_push = i_fence && push_open && room_for_fence;
    accepted   = events_fit ? event_on : '0;
    for (int k = 0; k < FV_BANKS; k++) begin
      if (fence_push) begin
        push_valid[k] = EV_LANES'(1);
        push[k] = '0;
        push[k][0].fence = 1'b1;
        push[k][0].buf_sel = i_fence_buf;
      end else begin
        push_valid[k] = events_fit ? merge_valid[k] : '0;
        push[k] = merge_upd[k];
      end
    end
  end

  for (genvar k = 0; k < FV_BANKS; k++) begin : g_bank
    lrp_hist_bank #(
        .SLOTS_P    (1),
        .BINS_P     (FV_BINS),
        .FIFO_DEPTH (FV_FIFO_DEPTH),
        .INIT_ADDR_W(INIT_ADDR_W)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n_r),
        .i_push_valid  (push_valid[k]),
        .i_push        (push[k]),
        .o_level       (level[k]),
        .i_init        (init_r),
        .i_init_addr   (init_addr_r),
        .i_init_data   (preset_r[k]),
        .i_sweep_read  (check_start),
        .i_sweep_buf   (track_buf_r),
        .i_sweep_slot  ('0),
        .i_sweep_bin   (BIN_W'(track_bin_r)),
        .o_sweep_data  (sweep_data[k]),
        .o_sweep_ue    (),
        .o_pick_data   (),
        .i_scrub_read  (1'b0),
        .i_scrub_addr  ('0),
        .i_flip_take   (1'b0),
        .i_flip_mask   ('0),
        .o_write_any   (),
        .o_flip_sub    (),
        .o_flip_word   (),
        .o_ce_count    (ce_count[k]),
        .o_ue_count    (ue_count[k]),
        .o_ue_sub      (),
        .o_ue_word     (),
        .o_mark        (),
        .o_fence_retire(fence_retire[k]),
        .o_fence_buf   (),
        .o_sat         (sat[k]),
        .o_idle        (idle[k])
    );
  end

  // shadow of the tracked bin of every bank: the accepted events of the bin in a cycle are its
  // hits in lane order, and those that find it full are counted
  bin_t [FV_BANKS-1:0] shadow_r;
  bin_t [FV_BANKS-1:0] shadow;
  logic [FV_BANKS-1:0][COUNT_W-1:0] sat_expect_r;
  logic [FV_BANKS-1:0][COUNT_W-1:0] sat_expect;
  bin_t [FV_BANKS-1:0] expect_r;
  upd_t [FV_BANKS-1:0] tracked_hits;

  always_comb begin
    applied_t applied;
    for (int k = 0; k < FV_BANKS; k++) begin
      tracked_hits[k] = '0;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (accepted[lane] && event_bank[lane] == BANK_W'(k) && i_event_buf == track_buf_r &&
            event_bin[lane][BIN_BITS-1:0] == track_bin_r) begin
          tracked_hits[k].res[tracked_hits[k].hits[LANE_W-1:0]] = event_res[lane];
          tracked_hits[k].hits = tracked_hits[k].hits + 1'b1;
        end
      end
      applied = add_entry(shadow_r[k], tracked_hits[k]);
      shadow[k] = applied.value;
      sat_expect[k] = sat_expect_r[k] + COUNT_W'(applied.sat);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      shadow_r <= i_preset;
      sat_expect_r <= '0;
    end else begin
      shadow_r <= check_start ? '0 : shadow;
      sat_expect_r <= sat_expect;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_start) begin
      expect_r <= shadow_r;
    end
  end

  // fences pushed and retired, cycles without a push
  logic [FV_BANKS-1:0][COUNT_W-1:0] fences_pushed_r;
  logic [FV_BANKS-1:0][COUNT_W-1:0] fences_retired_r;
  logic [QUIET_W-1:0] quiet_r;
  logic drained;

  assign drained = quiet_r == QUIET_W'(DRAIN_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      fences_pushed_r <= '0;
      fences_retired_r <= '0;
      quiet_r <= '0;
    end else begin
      for (int k = 0; k < FV_BANKS; k++) begin
        fences_pushed_r[k]  <= fences_pushed_r[k] + COUNT_W'(fence_push);
        fences_retired_r[k] <= fences_retired_r[k] + COUNT_W'(fence_retire[k]);
      end
      if (|push_valid) begin
        quiet_r <= '0;
      end else if (!drained) begin
        quiet_r <= quiet_r + 1'b1;
      end
    end
  end

  // Every entry is queued as the bank must hold it, and an entry of the tracked bin with the
  // value the bin had before and after it, taken from the shadow when it is pushed. These ghost
  // values link the shadow to the RAM one cycle at a time, so that the solver need not unroll
  // the whole way from the push to the write.
  typedef struct packed {
    upd_t entry;
    logic tracked;
    bin_t old_value;
    bin_t new_value;
    logic [HITS_W-1:0] sat;
  } queued_t;

  logic ram_check;

  assign ram_check = rst_n_r && !init_r;

  for (genvar k = 0; k < FV_BANKS; k++) begin : g_ghost
    logic issue;
    queued_t [EV_LANES-1:0] pushed;
    logic [EV_LANES-1:0] pushed_ok;
    queued_t [QUEUE_DEPTH-1:0] queue_r;
    queued_t [QUEUE_DEPTH-1:0] queue;
    logic [QUEUE_W-1:0] queue_count_r;
    logic [QUEUE_W-1:0] queue_count;
    logic head_issue;
    logic head_tracked;

    assign issue = g_bank[k].u_bank.issue;
    assign head_issue = issue && queue_count_r != '0 && !queue_r[0].entry.fence;
    assign head_tracked = head_issue && queue_r[0].tracked;

    // a bank gets at most one entry per bin in a cycle, so the shadow gives its values
    always_comb begin
      applied_t applied;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        pushed[lane].entry = push[k][lane];
        pushed[lane].tracked = !push[k][lane].fence && push[k][lane].buf_sel == track_buf_r &&
            push[k][lane].bin[BIN_BITS-1:0] == track_bin_r;
        pushed[lane].old_value = shadow_r[k];
        pushed[lane].new_value = shadow[k];
        applied = add_entry(shadow_r[k], push[k][lane]);
        pushed[lane].sat = applied.sat;
        pushed_ok[lane] = !push_valid[k][lane] || !pushed[lane].tracked ||
            applied.value == shadow[k];
      end
    end

    always_comb begin
      queue = queue_r;
      queue_count = queue_count_r;
      if (issue && queue_count_r != '0) begin
        for (int j = 0; j < QUEUE_DEPTH - 1; j++) begin
          queue[j] = queue_r[j+1];
        end
        queue_count = queue_count - 1'b1;
      end
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (push_valid[k][lane] && queue_count < QUEUE_W'(QUEUE_DEPTH)) begin
          queue[queue_count] = pushed[lane];
          queue_count = queue_count + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        queue_count_r <= '0;
      end else begin
        queue_count_r <= queue_count;
      end
      queue_r <= queue;
    end

    // the tracked bin after the issued entries, and the saturated hits they found
    bin_t issued_r;
    logic [COUNT_W-1:0] sat_issued_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        issued_r <= i_preset[k];
        sat_issued_r <= '0;
      end else begin
        if (head_tracked) begin
          issued_r <= queue_r[0].new_value;
          sat_issued_r <= sat_issued_r + COUNT_W'(queue_r[0].sat);
        end
        if (check_start) begin
          issued_r <= '0;
        end
      end
    end

    // the newest queued entry of the tracked bin holds the shadow, and each starts from the one
    // before it and adds its own hits
    bin_t pending;
    logic [QUEUE_DEPTH-1:0] chain_ok;
    logic [COUNT_W-1:0] sat_pending;

    always_comb begin
      applied_t applied;
      pending = issued_r;
      sat_pending = sat_issued_r;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        chain_ok[j] = 1'b1;
        applied = add_entry(queue_r[j].old_value, queue_r[j].entry);
        if (QUEUE_W'(j) < queue_count_r && queue_r[j].tracked) begin
          chain_ok[j] = queue_r[j].old_value == pending && applied.value == queue_r[j].new_value &&
              applied.sat == queue_r[j].sat &&
              !queue_r[j].entry.fence && queue_r[j].entry.buf_sel == track_buf_r &&
              queue_r[j].entry.bin[BIN_BITS-1:0] == track_bin_r;
          pending = queue_r[j].new_value;
          sat_pending = sat_pending + COUNT_W'(queue_r[j].sat);
        end
      end
    end

    // updates issued in the last eight cycles: 1 to 5 are in flight, 5 to 8 feed forwarding
    logic [STAGES:1] stage_update_r;
    logic [STAGES:1] stage_valid_r;
    bin_t [STAGES:1] stage_old_r;
    bin_t [STAGES:1] stage_new_r;
    logic [STAGES:1][HITS_W-1:0] stage_sat_r;
    logic [COUNT_W-1:0] sat_flight;
    logic [COUNT_W-1:0] sat_seen_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        stage_update_r <= '0;
        stage_valid_r <= '0;
        sat_seen_r <= '0;
      end else begin
        stage_update_r <= {stage_update_r[STAGES-1:1], head_issue};
        stage_valid_r  <= {stage_valid_r[STAGES-1:1], head_tracked};
        if (stage_valid_r[FLIGHT]) begin
          sat_seen_r <= sat_seen_r + COUNT_W'(sat[k]);
        end
      end
      stage_old_r <= {stage_old_r[STAGES-1:1], queue_r[0].old_value};
      stage_new_r <= {stage_new_r[STAGES-1:1], queue_r[0].new_value};
      stage_sat_r <= {stage_sat_r[STAGES-1:1], queue_r[0].sat};
    end

    always_comb begin
      sat_flight = '0;
      for (int j = 1; j <= FLIGHT; j++) begin
        if (stage_valid_r[j]) begin
          sat_flight = sat_flight + COUNT_W'(stage_sat_r[j]);
        end
      end
    end

    // what the RAM holds in the tracked bin
    bin_t [BUFFERS-1:0][FV_BINS-1:0] held_bins;
    bin_t held;

    for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
      for (genvar bin = 0; bin < FV_BINS; bin++) begin : g_bin
        assign held_bins[b][bin] = g_bank[k].u_bank.g_buf[b].g_sub[bin%SUBARRAYS].u_ram.u_ram.
            g_flop.mem_r[bin/SUBARRAYS][HIST_W-1:0];
      end
    end

    assign held = held_bins[track_buf_r][track_bin_r];

    // every word of the bank holds a code word, so that a read with one flipped bit is corrected
    logic [BUFFERS-1:0][SUBARRAYS-1:0][SUB_DEPTH-1:0] codeword_bits;
    logic codewords_ok;

    for (genvar b = 0; b < BUFFERS; b++) begin : g_code_buf
      for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_code_sub
        for (genvar w = 0; w < SUB_DEPTH; w++) begin : g_code_word
          logic [HIST_W+CHECK_W-1:0] word;

          assign word = g_bank[k].u_bank.g_buf[b].g_sub[sub].u_ram.u_ram.g_flop.mem_r[w];
          assign codeword_bits[b][sub][w] = word[HIST_W+CHECK_W-1:HIST_W] == check_of(
              word[HIST_W-1:0]
          );
        end
      end
    end

    assign codewords_ok = &codeword_bits;

    // with no update of the bin in flight the RAM holds the issued value, else the newest update
    // in flight computes it
    logic in_flight;
    logic written_ok;
    logic [FLIGHT:1] newest_ok;
    logic [STAGES:FLIGHT] forward_ok;

    always_comb begin
      in_flight = 1'b0;
      for (int j = 1; j <= FLIGHT; j++) begin
        newest_ok[j] = !stage_valid_r[j] || in_flight || stage_new_r[j] == issued_r;
        if (stage_valid_r[j]) begin
          in_flight = 1'b1;
        end
      end
    end

    assign written_ok = in_flight || window || held == issued_r;

    // a read-back starts with the banks idle and holds off the tracked buffer, so the tracked bin has
    // no entry queued or in flight while it runs
    logic tracked_queued;

    always_comb begin
      tracked_queued = 1'b0;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (QUEUE_W'(j) < queue_count_r && queue_r[j].tracked) begin
          tracked_queued = 1'b1;
        end
      end
    end
    assign forward_ok[5] = !stage_valid_r[5] || g_bank[k].u_bank.s5_data_r == stage_new_r[5];
    assign forward_ok[6] = !stage_valid_r[6] || g_bank[k].u_bank.s6_data_r == stage_new_r[6];
    assign forward_ok[7] = !stage_valid_r[7] || g_bank[k].u_bank.s7_data_r == stage_new_r[7];
    assign forward_ok[8] = !stage_valid_r[8] || g_bank[k].u_bank.s8_data_r == stage_new_r[8];

    // The fifo holds the queued entries behind the issue register, stored ones first, and its
    // pointers agree. With these and the stage checks below the properties are inductive.
    localparam int FIFO_ADDR_W = $clog2(FV_FIFO_DEPTH);

    logic fifo_ok;

    always_comb begin
      logic [ENTRY_COUNT_W-1:0] staged;
      logic [QUEUE_W-1:0] base;
      logic [QUEUE_W-1:0] stored;
      base = QUEUE_W'(g_bank[k].u_bank.head_valid_r);
      stored = QUEUE_W'(g_bank[k].u_bank.u_fifo.stored_r);
      fifo_ok = g_bank[k].u_bank.u_fifo.level_r ==
          g_bank[k].u_bank.u_fifo.stored_r +
          (FIFO_ADDR_W + 1)'(g_bank[k].u_bank.u_fifo.stage_count_r) &&
          g_bank[k].u_bank.u_fifo.tail_r ==
          g_bank[k].u_bank.u_fifo.read_ptr_r + FIFO_ADDR_W'(g_bank[k].u_bank.u_fifo.level_r) &&
          g_bank[k].u_bank.u_fifo.level_r <= (FIFO_ADDR_W + 1)'(FV_FIFO_DEPTH);
      for (int i = 0; i < FV_FIFO_DEPTH; i++) begin
        if (QUEUE_W'(i) < stored &&
            g_bank[k].u_bank.u_fifo.mem_r[g_bank[k].u_bank.u_fifo.read_ptr_r + FIFO_ADDR_W'(i)] !=
            queue_r[base+QUEUE_W'(i)].entry) begin
          fifo_ok = 1'b0;
        end
      end
      staged = '0;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (g_bank[k].u_bank.u_fifo.stage_valid_r[lane]) begin
          if (staged != ENTRY_COUNT_W'(lane) ||
              g_bank[k].u_bank.u_fifo.stage_data_r[lane] !=
              queue_r[base+stored+QUEUE_W'(lane)].entry ||
              g_bank[k].u_bank.u_fifo.stage_slot_r[lane] != g_bank[k].u_bank.u_fifo.read_ptr_r +
              FIFO_ADDR_W'(stored) + FIFO_ADDR_W'(lane)) begin
            fifo_ok = 1'b0;
          end
          staged = staged + 1'b1;
        end
      end
      if (staged != ENTRY_COUNT_W'(g_bank[k].u_bank.u_fifo.stage_count_r)) begin
        fifo_ok = 1'b0;
      end
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (QUEUE_W'(j) < queue_count_r && (queue_r[j].tracked != (!queue_r[j].entry.fence &&
            queue_r[j].entry.buf_sel == track_buf_r &&
            queue_r[j].entry.bin[BIN_BITS-1:0] == track_bin_r) || !queue_r[j].entry.fence &&
            (queue_r[j].entry.hits == '0 || queue_r[j].entry.hits > HITS_W'(EV_LANES) ||
            queue_r[j].entry.slot != '0 || queue_r[j].entry.bin >= BIN_W'(FV_BINS)))) begin
          fifo_ok = 1'b0;
        end
      end
    end

    // fences pushed and not yet retired are queued or in the stages
    logic [COUNT_W-1:0] fences_held;

    always_comb begin
      fences_held = COUNT_W'(g_bank[k].u_bank.s1_valid_r && g_bank[k].u_bank.s1_fence_r) +
          COUNT_W'(g_bank[k].u_bank.s2_valid_r && g_bank[k].u_bank.s2_fence_r) +
          COUNT_W'(g_bank[k].u_bank.s3_valid_r && g_bank[k].u_bank.s3_fence_r) +
          COUNT_W'(g_bank[k].u_bank.s4_valid_r && g_bank[k].u_bank.s4_fence_r) +
          COUNT_W'(g_bank[k].u_bank.s5_fence_r);
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (QUEUE_W'(j) < queue_count_r && queue_r[j].entry.fence) begin
          fences_held = fences_held + 1'b1;
        end
      end
    end

    // stage registers against the updates issued, and the registered matches of the head against
    // the stages
    logic stages_ok;
    logic head_ok;
    logic [FLIGHT-1:0] direct_match;
    logic [FLIGHT:1] stage_tracked;

    assign stage_tracked[1] = g_bank[k].u_bank.s1_valid_r && !g_bank[k].u_bank.s1_fence_r &&
        g_bank[k].u_bank.s1_buf_r == track_buf_r &&
        {g_bank[k].u_bank.s1_addr_r, g_bank[k].u_bank.s1_sub_r} == track_bin_r;
    assign stage_tracked[2] = g_bank[k].u_bank.s2_valid_r && !g_bank[k].u_bank.s2_fence_r &&
        g_bank[k].u_bank.s2_buf_r == track_buf_r &&
        {g_bank[k].u_bank.s2_addr_r, g_bank[k].u_bank.s2_sub_r} == track_bin_r;
    assign stage_tracked[3] = g_bank[k].u_bank.s3_valid_r && !g_bank[k].u_bank.s3_fence_r &&
        g_bank[k].u_bank.s3_buf_r == track_buf_r &&
        {g_bank[k].u_bank.s3_addr_r, g_bank[k].u_bank.s3_sub_r} == track_bin_r;
    assign stage_tracked[4] = g_bank[k].u_bank.s4_valid_r && !g_bank[k].u_bank.s4_fence_r &&
        g_bank[k].u_bank.s4_buf_r == track_buf_r &&
        {g_bank[k].u_bank.s4_addr_r, g_bank[k].u_bank.s4_sub_r} == track_bin_r;
    assign stage_tracked[5] = g_bank[k].u_bank.s5_write_r &&
        g_bank[k].u_bank.s5_buf_r == track_buf_r &&
        {g_bank[k].u_bank.s5_addr_r, g_bank[k].u_bank.s5_sub_r} == track_bin_r;

    assign stages_ok = stage_valid_r[FLIGHT:1] == stage_tracked &&
        stage_update_r[1] == (g_bank[k].u_bank.s1_valid_r && !g_bank[k].u_bank.s1_fence_r) &&
        stage_update_r[2] == (g_bank[k].u_bank.s2_valid_r && !g_bank[k].u_bank.s2_fence_r) &&
        stage_update_r[3] == (g_bank[k].u_bank.s3_valid_r && !g_bank[k].u_bank.s3_fence_r) &&
        stage_update_r[4] == (g_bank[k].u_bank.s4_valid_r && !g_bank[k].u_bank.s4_fence_r) &&
        stage_update_r[5] == g_bank[k].u_bank.s5_write_r &&
        (stage_valid_r & ~stage_update_r) == '0;

    assign direct_match[0] = g_bank[k].u_bank.s1_valid_r && !g_bank[k].u_bank.s1_fence_r &&
        g_bank[k].u_bank.s1_buf_r == g_bank[k].u_bank.head_r.buf_sel &&
        g_bank[k].u_bank.s1_sub_r == g_bank[k].u_bank.head_sub &&
        g_bank[k].u_bank.s1_addr_r == g_bank[k].u_bank.head_addr;
    assign direct_match[1] = g_bank[k].u_bank.s2_valid_r && !g_bank[k].u_bank.s2_fence_r &&
        g_bank[k].u_bank.s2_buf_r == g_bank[k].u_bank.head_r.buf_sel &&
        g_bank[k].u_bank.s2_sub_r == g_bank[k].u_bank.head_sub &&
        g_bank[k].u_bank.s2_addr_r == g_bank[k].u_bank.head_addr;
    assign direct_match[2] = g_bank[k].u_bank.s3_valid_r && !g_bank[k].u_bank.s3_fence_r &&
        g_bank[k].u_bank.s3_buf_r == g_bank[k].u_bank.head_r.buf_sel &&
        g_bank[k].u_bank.s3_sub_r == g_bank[k].u_bank.head_sub &&
        g_bank[k].u_bank.s3_addr_r == g_bank[k].u_bank.head_addr;
    assign direct_match[3] = g_bank[k].u_bank.s4_valid_r && !g_bank[k].u_bank.s4_fence_r &&
        g_bank[k].u_bank.s4_buf_r == g_bank[k].u_bank.head_r.buf_sel &&
        g_bank[k].u_bank.s4_sub_r == g_bank[k].u_bank.head_sub &&
        g_bank[k].u_bank.s4_addr_r == g_bank[k].u_bank.head_addr;
    assign direct_match[4] = g_bank[k].u_bank.s5_write_r &&
        g_bank[k].u_bank.s5_buf_r == g_bank[k].u_bank.head_r.buf_sel &&
        g_bank[k].u_bank.s5_sub_r == g_bank[k].u_bank.head_sub &&
        g_bank[k].u_bank.s5_addr_r == g_bank[k].u_bank.head_addr;

    assign head_ok = !g_bank[k].u_bank.head_valid_r ||
        (g_bank[k].u_bank.head_match_r == direct_match &&
        g_bank[k].u_bank.head_read_r == (!g_bank[k].u_bank.head_r.fence && direct_match == '0) &&
        g_bank[k].u_bank.head_wait_r == (g_bank[k].u_bank.head_read_r &&
        g_bank[k].u_bank.s5_write_r &&
        g_bank[k].u_bank.s5_buf_r == g_bank[k].u_bank.head_r.buf_sel &&
        g_bank[k].u_bank.s5_sub_r == g_bank[k].u_bank.head_sub));

    // each update of the tracked bin starts from the one issued before it, and forwards from it
    // when that one is at most five cycles older
    logic [STAGES-1:1] older_ok;
    logic forward_sel_ok;

    always_comb begin
      logic found;
      logic [FLIGHT-1:0] expected_s1;
      logic [FLIGHT-1:0] expected_s2;
      logic [FLIGHT-1:0] expected_s3;
      for (int j = 1; j < STAGES; j++) begin
        older_ok[j] = 1'b1;
        found = 1'b0;
        for (int older = j + 1; older <= STAGES; older++) begin
          if (stage_valid_r[j] && stage_valid_r[older] && !found) begin
            older_ok[j] = stage_old_r[j] == stage_new_r[older];
            found = 1'b1;
          end
        end
      end
      expected_s1 = '0;
      for (int older = FLIGHT + 1; older >= 2; older--) begin
        if (stage_valid_r[older]) begin
          expected_s1 = FLIGHT'(1) << (older - 2);
        end
      end
      expected_s2 = '0;
      for (int older = FLIGHT + 2; older >= 3; older--) begin
        if (stage_valid_r[older]) begin
          expected_s2 = FLIGHT'(1) << (older - 3);
        end
      end
      expected_s3 = '0;
      for (int older = FLIGHT + 3; older >= 4; older--) begin
        if (stage_valid_r[older]) begin
          expected_s3 = FLIGHT'(1) << (older - 4);
        end
      end
      forward_sel_ok = (!stage_valid_r[1] || g_bank[k].u_bank.s1_fwd_r == expected_s1) &&
          (!stage_valid_r[2] || g_bank[k].u_bank.s2_fwd_r == expected_s2) &&
          (!stage_valid_r[3] || g_bank[k].u_bank.s3_fwd_r == expected_s3);
    end

    // how the update of the tracked bin in stage 4 was served: forwarded at distance 1 to 5, or
    // issued after a sub-array wait
    logic [FWD_SEEN-1:0] result_fwd_r;
    logic waited_r;
    logic [4:1] stage_waited_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        waited_r <= 1'b0;
        stage_waited_r <= '0;
      end else begin
        waited_r <= g_bank[k].u_bank.head_valid_r && g_bank[k].u_bank.head_wait_r;
        stage_waited_r <= {stage_waited_r[3:1], head_tracked && waited_r};
      end
      result_fwd_r <= g_bank[k].u_bank.s3_fwd_r;
    end
  end

  // same-cycle traffic reached
  logic four_one_bank;
  logic both_banks;
  logic merged_four;

  always_comb begin
    four_one_bank = 1'b0;
    merged_four   = 1'b0;
    for (int k = 0; k < FV_BANKS; k++) begin
      if (push_valid[k] == '1 && !fence_push) begin
        four_one_bank = 1'b1;
      end
      if (push_valid[k][0] && !push[k][0].fence && push[k][0].hits == HITS_W'(EV_LANES)) begin
        merged_four = 1'b1;
      end
    end
    both_banks = !fence_push && push_valid[0] != '0 && push_valid[1] != '0;
  end

  // cover points, reached in any bank
  logic [FV_BANKS-1:0] bank_fifo_full;
  logic [FV_BANKS-1:0][FWD_SEEN-1:0] bank_forward;
  logic [FV_BANKS-1:0] bank_wait;
  logic [FV_BANKS-1:0] bank_held_saturated;
  logic [FV_BANKS-1:0] bank_read_updated;
  logic cover_fifo_full;
  logic [FWD_SEEN-1:0] cover_forward;
  logic cover_wait;
  logic cover_held_saturated;
  logic cover_read_updated;

  for (genvar k = 0; k < FV_BANKS; k++) begin : g_cover
    assign bank_fifo_full[k] = level[k] == LEVEL_W'(FV_FIFO_DEPTH);
    assign bank_forward[k] = g_ghost[k].stage_valid_r[4] ? g_ghost[k].result_fwd_r : '0;
    assign bank_wait[k] = g_ghost[k].stage_valid_r[4] && g_ghost[k].stage_waited_r[4];
    assign bank_held_saturated[k] = ram_check && !window && idle[k] && g_ghost[k].sat_seen_r != '0;
    assign bank_read_updated[k] = check_d3_r && expect_r[k].cnt != '0 &&
        expect_r[k].cnt != preset_r[k].cnt;
  end

  always_comb begin
    cover_forward = '0;
    for (int k = 0; k < FV_BANKS; k++) begin
      cover_forward = cover_forward | bank_forward[k];
    end
  end

  assign cover_fifo_full = |bank_fifo_full;
  assign cover_wait = |bank_wait;
  assign cover_held_saturated = |bank_held_saturated;
  assign cover_read_updated = |bank_read_updated;

`ifdef FORMAL
  // at most one bit of a read is flipped, read by the stand-in of lrp_ram_sp
  f_one_flip :
  assume property (@(posedge i_clk) (i_read_flip & (i_read_flip - 1'b1)) == '0);

  for (genvar k = 0; k < FV_BANKS; k++) begin : g_prop
    // an idle bank holds the shadow, reads it back and has reported the saturated hits
    p_held :
    assert property (@(posedge i_clk) !ram_check || window || !idle[k] ||
        g_ghost[k].held == shadow_r[k]);

    p_value :
    assert property (@(posedge i_clk) !rst_n_r || !check_d3_r || sweep_data[k] == expect_r[k]);

    p_saturated :
    assert property (@(posedge i_clk) !rst_n_r || !idle[k] ||
        g_ghost[k].sat_seen_r == sat_expect_r[k]);

    p_fences :
    assert property (@(posedge i_clk) !rst_n_r || !idle[k] ||
        fences_pushed_r[k] == fences_retired_r[k]);

    p_sat_range :
    assert property (@(posedge i_clk) !rst_n_r || sat[k] <= HITS_W'(EV_LANES));

    p_corrected :
    assert property (@(posedge i_clk) !ram_check || ue_count[k] == '0);

    p_codewords :
    assert property (@(posedge i_clk) !ram_check || g_ghost[k].codewords_ok);

    p_read_back_alone :
    assert property (@(posedge i_clk) !rst_n_r || !window ||
        (!g_ghost[k].in_flight && !g_ghost[k].tracked_queued));

    // steps from the push to the write
    p_queue_level :
    assert property (@(posedge i_clk) !rst_n_r || g_ghost[k].queue_count_r ==
        QUEUE_W'(level[k]) + QUEUE_W'(g_bank[k].u_bank.head_valid_r));

    p_queue_head :
    assert property (@(posedge i_clk) !rst_n_r || !g_bank[k].u_bank.head_valid_r ||
        g_bank[k].u_bank.head_r == g_ghost[k].queue_r[0].entry);

    p_merged :
    assert property (@(posedge i_clk) !rst_n_r || &g_ghost[k].pushed_ok);

    p_pending :
    assert property (@(posedge i_clk) !rst_n_r || (shadow_r[k] == g_ghost[k].pending &&
        &g_ghost[k].chain_ok && sat_expect_r[k] == g_ghost[k].sat_pending));

    p_stage :
    assert property (@(posedge i_clk) !rst_n_r || g_ghost[k].stage_update_r[4] ==
        (g_bank[k].u_bank.s4_valid_r && !g_bank[k].u_bank.s4_fence_r));

    p_old :
    assert property (@(posedge i_clk) !rst_n_r || !g_ghost[k].stage_valid_r[4] ||
        {g_bank[k].u_bank.old_cnt, g_bank[k].u_bank.old_rsum} == g_ghost[k].stage_old_r[4]);

    p_result :
    assert property (@(posedge i_clk) !rst_n_r || !g_ghost[k].stage_valid_r[4] ||
        g_bank[k].u_bank.updated == g_ghost[k].stage_new_r[4]);

    p_forward :
    assert property (@(posedge i_clk) !rst_n_r || &g_ghost[k].forward_ok);

    p_sat_written :
    assert property (@(posedge i_clk) !rst_n_r ||
        (g_ghost[k].stage_valid_r[FLIGHT] ? sat[k] == g_ghost[k].stage_sat_r[FLIGHT] :
        g_ghost[k].stage_update_r[FLIGHT] || sat[k] == '0));

    p_sat_flight :
    assert property (@(posedge i_clk) !rst_n_r ||
        g_ghost[k].sat_issued_r == g_ghost[k].sat_seen_r + g_ghost[k].sat_flight);

    p_written :
    assert property (@(posedge i_clk) !ram_check ||
        (g_ghost[k].written_ok && &g_ghost[k].newest_ok));

    p_fifo :
    assert property (@(posedge i_clk) !rst_n_r || g_ghost[k].fifo_ok);

    p_fence_count :
    assert property (@(posedge i_clk) !rst_n_r ||
        fences_pushed_r[k] == fences_retired_r[k] + g_ghost[k].fences_held);

    p_stages :
    assert property (@(posedge i_clk) !rst_n_r || (g_ghost[k].stages_ok && g_ghost[k].head_ok &&
        &g_ghost[k].older_ok && g_ghost[k].forward_sel_ok));

  end

  c_fifo_full :
  cover property (@(posedge i_clk) rst_n_r && cover_fifo_full);

  c_result_forward_1 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[0]);

  c_result_forward_2 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[1]);

  c_result_forward_3 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[2]);

  c_result_forward_4 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[3]);

  c_result_forward_5 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[4]);

  c_corrected_read :
  cover property (@(posedge i_clk) rst_n_r && ce_count != '0);

  c_result_wait :
  cover property (@(posedge i_clk) rst_n_r && cover_wait);

  c_held_saturated :
  cover property (@(posedge i_clk) rst_n_r && cover_held_saturated);

  c_read_updated :
  cover property (@(posedge i_clk) rst_n_r && cover_read_updated);

  c_four_one_bank :
  cover property (@(posedge i_clk) four_one_bank);

  c_both_banks :
  cover property (@(posedge i_clk) both_banks);

  c_merged_four :
  cover property (@(posedge i_clk) merged_four);

  c_read_during_updates :
  cover property (@(posedge i_clk) ram_check && window && idle != '1);
`else
  // Every bin of every bank is also shadowed in simulation, and an idle bank must hold all of
  // them. The proof tracks one bin instead, chosen freely.
  bin_t [FV_BANKS-1:0][BUFFERS-1:0][FV_BINS-1:0] every_r;
  bin_t [FV_BANKS-1:0][BUFFERS-1:0][FV_BINS-1:0] every_held;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int k = 0; k < FV_BANKS; k++) begin
        every_r[k] <= {BUFFERS * FV_BINS{i_preset[k]}};
      end
    end else begin
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (accepted[lane]) begin
          every_r[event_bank[lane][BANK_BITS-1:0]][i_event_buf][event_bin[lane][BIN_BITS-1:0]] =
              add_hit(
            every_r[event_bank[lane][BANK_BITS-1:0]][i_event_buf][event_bin[lane][BIN_BITS-1:0]],
            event_res[lane]
          );
        end
      end
      if (check_start) begin
        for (int k = 0; k < FV_BANKS; k++) begin
          every_r[k][track_buf_r][track_bin_r] = '0;
        end
      end
    end
  end

  for (genvar k = 0; k < FV_BANKS; k++) begin : g_prop
    assign every_held[k] = g_ghost[k].held_bins;

    p_held_every :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        ram_check && !window && idle[k] |-> every_held[k] == every_r[k])
    else failures++;

    p_held :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        ram_check && !window && idle[k] |-> g_ghost[k].held == shadow_r[k])
    else failures++;

    p_value :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        check_d3_r |-> sweep_data[k] == expect_r[k])
    else failures++;

    p_saturated :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        idle[k] |-> g_ghost[k].sat_seen_r == sat_expect_r[k])
    else failures++;

    p_fences :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        idle[k] |-> fences_pushed_r[k] == fences_retired_r[k])
    else failures++;

    p_drained :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) drained |-> idle[k])
    else failures++;

    p_sat_range :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) sat[k] <= HITS_W'(EV_LANES))
    else failures++;

    p_corrected :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) ram_check |-> ue_count[k] == '0)
    else failures++;

    p_codewords :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) ram_check |-> g_ghost[k].codewords_ok)
    else failures++;

    p_read_back_alone :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        window |-> !g_ghost[k].in_flight && !g_ghost[k].tracked_queued)
    else failures++;

    p_queue_level :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        g_ghost[k].queue_count_r == QUEUE_W'(level[k]) + QUEUE_W'(g_bank[k].u_bank.head_valid_r))
    else failures++;

    p_queue_head :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        g_bank[k].u_bank.head_valid_r |-> g_bank[k].u_bank.head_r == g_ghost[k].queue_r[0].entry)
    else failures++;

    p_merged :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) &g_ghost[k].pushed_ok)
    else failures++;

    p_pending :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        shadow_r[k] == g_ghost[k].pending && &g_ghost[k].chain_ok &&
        sat_expect_r[k] == g_ghost[k].sat_pending)
    else failures++;

    p_stage :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        g_ghost[k].stage_update_r[4] ==
        (g_bank[k].u_bank.s4_valid_r && !g_bank[k].u_bank.s4_fence_r))
    else failures++;

    p_old :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) g_ghost[k].stage_valid_r[4] |->
        {g_bank[k].u_bank.old_cnt, g_bank[k].u_bank.old_rsum} == g_ghost[k].stage_old_r[4])
    else failures++;

    p_result :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) g_ghost[k].stage_valid_r[4] |->
        g_bank[k].u_bank.updated == g_ghost[k].stage_new_r[4])
    else failures++;

    p_forward :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) &g_ghost[k].forward_ok)
    else failures++;

    p_sat_written :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        g_ghost[k].stage_valid_r[FLIGHT] ? sat[k] == g_ghost[k].stage_sat_r[FLIGHT] :
        g_ghost[k].stage_update_r[FLIGHT] || sat[k] == '0)
    else failures++;

    p_sat_flight :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        g_ghost[k].sat_issued_r == g_ghost[k].sat_seen_r + g_ghost[k].sat_flight)
    else failures++;

    p_written :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        ram_check |-> g_ghost[k].written_ok && &g_ghost[k].newest_ok)
    else failures++;

    p_fifo :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) g_ghost[k].fifo_ok)
    else failures++;

    p_fence_count :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        fences_pushed_r[k] == fences_retired_r[k] + g_ghost[k].fences_held)
    else failures++;

    p_stages :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        g_ghost[k].stages_ok && g_ghost[k].head_ok && &g_ghost[k].older_ok &&
        g_ghost[k].forward_sel_ok)
    else failures++;

  end

  c_fifo_full :
  cover property (@(posedge i_clk) rst_n_r && cover_fifo_full) covered[0]++;

  c_result_forward_1 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[0]) covered[1]++;

  c_result_forward_2 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[1]) covered[2]++;

  c_result_forward_3 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[2]) covered[3]++;

  c_result_forward_4 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[3]) covered[4]++;

  c_result_forward_5 :
  cover property (@(posedge i_clk) rst_n_r && cover_forward[4]) covered[12]++;

  c_corrected_read :
  cover property (@(posedge i_clk) rst_n_r && ce_count != '0) covered[13]++;

  c_result_wait :
  cover property (@(posedge i_clk) rst_n_r && cover_wait) covered[5]++;

  c_held_saturated :
  cover property (@(posedge i_clk) rst_n_r && cover_held_saturated) covered[6]++;

  c_read_updated :
  cover property (@(posedge i_clk) rst_n_r && cover_read_updated) covered[7]++;

  c_four_one_bank :
  cover property (@(posedge i_clk) four_one_bank) covered[8]++;

  c_both_banks :
  cover property (@(posedge i_clk) both_banks) covered[9]++;

  c_merged_four :
  cover property (@(posedge i_clk) merged_four) covered[10]++;

  c_read_during_updates :
  cover property (@(posedge i_clk) ram_check && window && idle != '1) covered[11]++;
`endif

endmodule
