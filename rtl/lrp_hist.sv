module lrp_hist
  import lrp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [BANKS-1:0][EV_LANES-1:0] i_upd_valid,
    input upd_t [BANKS-1:0][EV_LANES-1:0] i_upd,
    output logic [BANKS-1:0][LEVEL_W-1:0] o_fifo_level,
    output logic o_init_done,
    output logic o_fence_done,
    output logic o_fence_buf,
    output logic [BANKS-1:0][HITS_W-1:0] o_sat_events,
    input logic i_sweep_start,
    input logic i_sweep_buf,
    input logic [CTX_W-1:0] i_sweep_ctx,
    input logic i_sweep_dump,
    output logic o_sweep_busy,
    output logic [BUFFERS-1:0] o_buf_free,
    input logic i_chan_credit,
    output logic o_slot_issue,
    input logic i_dump_ok,
    output sweep_t o_sweep,
    output bin_t [RX_BANKS-1:0] o_sweep_data,
    output bin_t [REF_CHANNELS-1:0] o_ref_data,
    output logic [RX_BANKS-1:0] o_sweep_ecc,
    output logic [REF_CHANNELS-1:0] o_ref_ecc,
    input logic i_coarse_valid,
    input logic [CTX_W-1:0] i_coarse_ctx,
    input logic i_coarse_buf,
    input logic i_pick_done,
    output pick_pos_t o_pick_pos,
    output bin_t [RX_BANKS-1:0] o_pick_data,
    input logic i_arm,
    input logic i_running,
    input logic i_ctx_busy,
    // the table scrub enable of the configuration is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ecc_cfg_t i_ecc_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input ecc_inj_t i_ecc_inj,
    output ecc_ev_t o_ecc_ev,
    output ecc_inj_done_t o_ecc_inj_done
);

  localparam int INIT_ADDR_W = $clog2(CLEAR_CYCLES);
  localparam int HIST_CODE_W = HIST_W + ecc_check_bits(HIST_W);
  localparam int SUB_INDEX_W = $clog2(BUFFERS * SUBARRAYS);
  localparam int SUB_COUNT_W = SUB_INDEX_W + 1;
  localparam int RX_BANK_W = $clog2(RX_BANKS);
  localparam int SCRUB_TIMER_W = 1 << ECC_INTERVAL_W;
  localparam int MARK_SLOTS = SLOTS;

  typedef enum logic [2:0] {
    BUF_INIT = 3'd0,
    BUF_FREE = 3'd1,
    BUF_ACCUM = 3'd2,
    BUF_CLOSING = 3'd3,
    BUF_CLOSED = 3'd4,
    BUF_SWEEP = 3'd5
  } buf_state_e;

  // initial clear
  logic init_r;
  logic init_done_r;
  logic [INIT_ADDR_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == INIT_ADDR_W'(CLEAR_CYCLES - 1)) begin
        init_r      <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // sweep sequencing
  logic sweep_read;
  logic sweep_read_ref;
  logic sweep_buf;
  logic [SLOT_W-1:0] sweep_slot;
  logic [BIN_W-1:0] sweep_bin;
  logic sweep_done;

  lrp_hist_sweep u_sweep (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_sweep_start),
      .i_buf        (i_sweep_buf),
      .i_ctx        (i_sweep_ctx),
      .i_dump       (i_sweep_dump),
      .i_chan_credit(i_chan_credit),
      .i_dump_ok    (i_dump_ok),
      .o_read       (sweep_read),
      .o_read_ref   (sweep_read_ref),
      .o_buf        (sweep_buf),
      .o_slot       (sweep_slot),
      .o_bin        (sweep_bin),
      .o_slot_issue (o_slot_issue),
      .o_busy       (o_sweep_busy),
      .o_done       (sweep_done),
      .o_sweep      (o_sweep)
  );

  // pick sweep position, driven below
  logic pick_read_r;
  logic pick_buf_r;
  logic [SLOT_W-1:0] pick_slot_r;
  logic [PICK_BIN_W-1:0] pick_bin_r;

  // banks
  logic [BANKS-1:0] fence_retire;
  logic [BANKS-1:0] fence_coarse;
  logic [BANKS-1:0] fence_retire_buf;
  logic [BANKS-1:0] bank_idle;
  bin_t [BANKS-1:0] bank_data;
  logic [BANKS-1:0] bank_sweep_ue;
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_flip_take;
  logic [BANKS-1:0][SUB_INDEX_W-1:0] bank_flip_sub;
  logic [BANKS-1:0][ECC_WORD_W-1:0] bank_flip_word;
  logic [BANKS-1:0][SUB_COUNT_W-1:0] bank_ce_count;
  logic [BANKS-1:0][SUB_COUNT_W-1:0] bank_ue_count;
  logic [BANKS-1:0][SUB_INDEX_W-1:0] bank_ue_sub;
  logic [BANKS-1:0][ECC_WORD_W-1:0] bank_ue_word;
  logic [BANKS-1:0][BUFFERS-1:0][MARK_SLOTS-1:0] bank_mark;
  logic scrub_read;
  logic [ECC_WORD_W-1:0] scrub_addr_r;
  logic [HIST_CODE_W-1:0] flip_mask;
  // the reference banks have no pick sweep
  /* verilator lint_off UNUSEDSIGNAL */
  bin_t [BANKS-1:0] pick_bank_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam bit IS_REF = bank >= REF_BANK0;
    localparam int BANK_SLOTS = IS_REF ? 1 : SLOTS;

    logic [BUFFERS-1:0][BANK_SLOTS-1:0] mark;

    lrp_hist_bank #(
        .SLOTS_P    (BANK_SLOTS),
        .BINS_P     (BINS),
        .FIFO_DEPTH (BANK_FIFO_DEPTH),
        .INIT_ADDR_W(INIT_ADDR_W),
        .PICK_P     (!IS_REF)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push_valid  (i_upd_valid[bank]),
        .i_push        (i_upd[bank]),
        .o_level       (o_fifo_level[bank]),
        .i_init        (init_r),
        .i_init_addr   (init_addr_r),
        .i_init_data   ('0),
        .i_sweep_read  (IS_REF ? sweep_read_ref : sweep_read),
        .i_sweep_buf   (sweep_buf),
        .i_sweep_slot  (sweep_slot),
        .i_sweep_bin   (sweep_bin),
        .o_sweep_data  (bank_data[bank]),
        .o_sweep_ue    (bank_sweep_ue[bank]),
        .i_pick_read   (IS_REF ? 1'b0 : pick_read_r),
        .i_pick_buf    (pick_buf_r),
        .i_pick_slot   (pick_slot_r),
        .i_pick_bin    (BIN_W'(pick_bin_r)),
        .i_pick_done   (IS_REF ? 1'b0 : i_pick_done),
        .o_pick_data   (pick_bank_data[bank]),
        .i_scrub_read  (scrub_read),
        .i_scrub_addr  (scrub_addr_r),
        .i_flip_take   (bank_flip_take[bank]),
        .i_flip_mask   (flip_mask),
        .o_write_any   (bank_write[bank]),
        .o_flip_sub    (bank_flip_sub[bank]),
        .o_flip_word   (bank_flip_word[bank]),
        .o_ce_count    (bank_ce_count[bank]),
        .o_ue_count    (bank_ue_count[bank]),
        .o_ue_sub      (bank_ue_sub[bank]),
        .o_ue_word     (bank_ue_word[bank]),
        .o_mark        (mark),
        .o_fence_retire(fence_retire[bank]),
        .o_fence_coarse(fence_coarse[bank]),
        .o_fence_buf   (fence_retire_buf[bank]),
        .o_sat         (o_sat_events[bank]),
        .o_idle        (bank_idle[bank])
    );

    for (genvar b = 0; b < BUFFERS; b++) begin : g_mark
      if (IS_REF) begin : g_ref
        assign bank_mark[bank][b] = {{(MARK_SLOTS - 1) {1'b0}}, mark[b]};
      end else begin : g_rx
        assign bank_mark[bank][b] = mark[b];
      end
    end
  end

  assign o_sweep_data = bank_data[RX_BANKS-1:0];
  assign o_ref_data   = bank_data[BANKS-1:REF_BANK0];
  assign o_pick_data  = pick_bank_data[RX_BANKS-1:0];

  // fence retirement across banks
  logic [BUFFERS-1:0][BANKS-1:0] fence_seen_r;
  logic [BUFFERS-1:0][BANKS-1:0] fence_seen;
  logic [BUFFERS-1:0] fence_all;
  logic fence_done_r;
  logic fence_buf_r;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        fence_seen[b][bank] = fence_seen_r[b][bank] ||
            (fence_retire[bank] && !fence_coarse[bank] && fence_retire_buf[bank] == 1'(b));
      end
      fence_all[b] = &fence_seen[b];
    end
  end

  // a buffer whose fence completes together with the other one's is reported a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_seen_r <= '0;
      fence_done_r <= 1'b0;
      fence_buf_r  <= 1'b0;
    end else begin
      fence_seen_r <= fence_seen;
      fence_done_r <= |fence_all;
      if (fence_all[0]) begin
        fence_seen_r[0] <= '0;
        fence_buf_r     <= 1'b0;
      end else if (fence_all[1]) begin
        fence_seen_r[1] <= '0;
        fence_buf_r     <= 1'b1;
      end
    end
  end

  assign o_fence_done = fence_done_r;
  assign o_fence_buf  = fence_buf_r;

  // pick sweep of the coarse bins, once the coarse fence has left every receive bank
  localparam logic [SLOT_W-1:0] PICK_LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [PICK_BIN_W-1:0] PICK_LAST_BIN = PICK_BIN_W'(PICK_BINS - 1);

  typedef enum logic [1:0] {
    PICK_IDLE  = 2'd0,
    PICK_DRAIN = 2'd1,
    PICK_SWEEP = 2'd2,
    PICK_END   = 2'd3
  } pick_state_e;

  pick_state_e pick_state_r;
  logic [CTX_W-1:0] pick_ctx_r;
  logic [RX_BANKS-1:0] coarse_seen_r;
  logic [RX_BANKS-1:0] coarse_seen;
  logic coarse_all;
  logic pick_last;
  logic pick_d1_r;
  logic [SLOT_W-1:0] pick_d1_slot_r;
  logic [PICK_BIN_W-1:0] pick_d1_bin_r;
  logic pick_d2_r;
  logic [SLOT_W-1:0] pick_d2_slot_r;
  logic [PICK_BIN_W-1:0] pick_d2_bin_r;
  logic pick_d2_last;
  logic pick_d3_r;
  logic [SLOT_W-1:0] pick_d3_slot_r;
  logic [PICK_BIN_W-1:0] pick_d3_bin_r;
  pick_pos_t pick_pos_r;

  assign coarse_seen = coarse_seen_r | fence_coarse[RX_BANKS-1:0];
  assign coarse_all = &coarse_seen;
  assign pick_last = pick_slot_r == PICK_LAST_SLOT && pick_bin_r == PICK_LAST_BIN;
  assign pick_d2_last = pick_d2_r && pick_d2_slot_r == PICK_LAST_SLOT &&
      pick_d2_bin_r == PICK_LAST_BIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_state_r  <= PICK_IDLE;
      pick_ctx_r    <= '0;
      pick_buf_r    <= 1'b0;
      coarse_seen_r <= '0;
    end else begin
      coarse_seen_r <= coarse_all ? '0 : coarse_seen;
      case (pick_state_r)
        PICK_IDLE: begin
          if (i_coarse_valid) begin
            pick_state_r <= PICK_DRAIN;
            pick_ctx_r   <= i_coarse_ctx;
            pick_buf_r   <= i_coarse_buf;
          end
        end
        PICK_DRAIN: begin
          if (coarse_all) begin
            pick_state_r <= PICK_SWEEP;
          end
        end
        PICK_SWEEP: begin
          if (pick_d2_last) begin
            pick_state_r <= PICK_END;
          end
        end
        PICK_END: begin
          if (i_pick_done) begin
            pick_state_r <= PICK_IDLE;
          end
        end
        default: pick_state_r <= PICK_IDLE;
      endcase
    end
  end

  // read, clear two cycles later, data two cycles after that, never pausing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_read_r <= 1'b0;
      pick_slot_r <= '0;
      pick_bin_r  <= '0;
      pick_d1_r   <= 1'b0;
      pick_d2_r   <= 1'b0;
      pick_d3_r   <= 1'b0;
      pick_pos_r  <= '0;
    end else begin
      if (coarse_all) begin
        pick_read_r <= 1'b1;
        pick_slot_r <= '0;
        pick_bin_r  <= '0;
      end else if (pick_read_r) begin
        if (pick_last) begin
          pick_read_r <= 1'b0;
        end
        if (pick_bin_r == PICK_LAST_BIN) begin
          pick_bin_r  <= '0;
          pick_slot_r <= pick_slot_r + 1'b1;
        end else begin
          pick_bin_r <= pick_bin_r + 1'b1;
        end
      end
      pick_d1_r  <= pick_read_r;
      pick_d2_r  <= pick_d1_r;
      pick_d3_r  <= pick_d2_r;
      pick_pos_r <= '0;
      if (pick_d3_r) begin
        pick_pos_r.valid   <= 1'b1;
        pick_pos_r.ctx     <= pick_ctx_r;
        pick_pos_r.buf_sel <= pick_buf_r;
        pick_pos_r.slot    <= pick_d3_slot_r;
        pick_pos_r.bin     <= pick_d3_bin_r;
        pick_pos_r.first   <= pick_d3_bin_r == '0;
        pick_pos_r.last    <= pick_d3_bin_r == PICK_LAST_BIN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pick_d1_slot_r <= pick_slot_r;
    pick_d1_bin_r  <= pick_bin_r;
    pick_d2_slot_r <= pick_d1_slot_r;
    pick_d2_bin_r  <= pick_d1_bin_r;
    pick_d3_slot_r <= pick_d2_slot_r;
    pick_d3_bin_r  <= pick_d2_bin_r;
  end

  assign o_pick_pos = pick_pos_r;

  // buffer ownership
  logic [BUFFERS-1:0] entry_push;
  logic [BUFFERS-1:0] fence_push;
  buf_state_e [BUFFERS-1:0] buf_state_r;

  always_comb begin
    entry_push = '0;
    fence_push = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (i_upd_valid[bank][lane]) begin
          entry_push[i_upd[bank][lane].buf_sel] = 1'b1;
          if (i_upd[bank][lane].fence && !i_upd[bank][lane].coarse) begin
            fence_push[i_upd[bank][lane].buf_sel] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_own
    buf_state_e state_nxt;

    always_comb begin
      state_nxt = buf_state_r[b];
      case (buf_state_r[b])
        BUF_INIT: begin
          if (init_addr_r == INIT_ADDR_W'(CLEAR_CYCLES - 1)) begin
            state_nxt = BUF_FREE;
          end
        end
        BUF_FREE: begin
          if (fence_push[b]) begin
            state_nxt = BUF_CLOSING;
          end else if (entry_push[b]) begin
            state_nxt = BUF_ACCUM;
          end
        end
        BUF_ACCUM: begin
          if (fence_push[b]) begin
            state_nxt = BUF_CLOSING;
          end
        end
        BUF_CLOSING: begin
          if (fence_all[b] && (b == 0 || !fence_all[0])) begin
            state_nxt = BUF_CLOSED;
          end
        end
        BUF_CLOSED: begin
          if (i_sweep_start && !o_sweep_busy && i_sweep_buf == 1'(b)) begin
            state_nxt = BUF_SWEEP;
          end
        end
        BUF_SWEEP: begin
          if (sweep_done) begin
            state_nxt = BUF_FREE;
          end
        end
        default: state_nxt = buf_state_r[b];
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        buf_state_r[b] <= BUF_INIT;
      end else begin
        buf_state_r[b] <= state_nxt;
      end
    end

    assign o_buf_free[b] = buf_state_r[b] == BUF_FREE;
  end

  // channel marks per buffer: receive channel 8 slot + bank, reference channel 64 + j
  logic [BUFFERS-1:0][CHANNELS-1:0] mark_r;
  logic [BUFFERS-1:0][CHANNELS-1:0] mark_set;
  logic [CHANNELS-1:0] mark_clear;
  logic [RX_BANKS-1:0] sweep_mark;
  logic [REF_CHANNELS-1:0] ref_mark;

  always_comb begin
    mark_set = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          mark_set[b][slot*RX_BANKS+bank] = bank_mark[bank][b][slot];
        end
      end
      for (int ref_index = 0; ref_index < REF_CHANNELS; ref_index++) begin
        mark_set[b][RX_CHANNELS+ref_index] = bank_mark[REF_BANK0+ref_index][b][0];
      end
    end

    // an uncorrectable sweep read marks its channel for the bins after it
    if (o_sweep.valid) begin
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        if (bank_sweep_ue[bank]) begin
          mark_set[sweep_buf][{1'b0, o_sweep.slot, RX_BANK_W'(bank)}] = 1'b1;
        end
      end
      if (o_sweep.slot == '0) begin
        for (int ref_index = 0; ref_index < REF_CHANNELS; ref_index++) begin
          if (bank_sweep_ue[REF_BANK0+ref_index]) begin
            mark_set[sweep_buf][RX_CHANNELS+ref_index] = 1'b1;
          end
        end
      end
    end

    // the last bin of a channel takes its mark with it
    mark_clear = '0;
    if (o_sweep.valid && o_sweep.last) begin
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        mark_clear[{1'b0, o_sweep.slot, RX_BANK_W'(bank)}] = 1'b1;
      end
      if (o_sweep.slot == '0) begin
        mark_clear[CHANNELS-1:RX_CHANNELS] = '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (b == int'(sweep_buf)) begin
          mark_r[b] <= (mark_r[b] | mark_set[b]) & ~mark_clear;
        end else begin
          mark_r[b] <= mark_r[b] | mark_set[b];
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < RX_BANKS; bank++) begin
      sweep_mark[bank] = mark_r[sweep_buf][{1'b0, o_sweep.slot, RX_BANK_W'(bank)}];
    end
    for (int ref_index = 0; ref_index < REF_CHANNELS; ref_index++) begin
      ref_mark[ref_index] = mark_r[sweep_buf][RX_CHANNELS+ref_index] && o_sweep.slot == '0;
    end
  end

  assign o_sweep_ecc = o_sweep.valid ? bank_sweep_ue[RX_BANKS-1:0] | sweep_mark : '0;
  assign o_ref_ecc   = o_sweep.valid ? bank_sweep_ue[BANKS-1:REF_BANK0] | ref_mark : '0;

  // histogram scrubber
  logic [SCRUB_TIMER_W-2:0] scrub_timer_r;
  logic [SCRUB_TIMER_W-2:0] tick_mask;
  logic scrub_tick;
  logic hist_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_timer_r <= '0;
    end else begin
      scrub_timer_r <= scrub_timer_r + 1'b1;
    end
  end

  assign tick_mask = ~({(SCRUB_TIMER_W - 1) {1'b1}} << i_ecc_cfg.interval);
  assign scrub_tick = (scrub_timer_r & tick_mask) == '0;
  assign hist_idle = !i_arm && !i_running && !i_ctx_busy && &bank_idle && !o_sweep_busy &&
      pick_state_r == PICK_IDLE && init_done_r;
  assign scrub_read = i_ecc_cfg.hist_scrub && scrub_tick && hist_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_addr_r <= '0;
    end else if (scrub_read) begin
      scrub_addr_r <= scrub_addr_r + 1'b1;
    end
  end

  // read counts: banks count their sub-arrays, then the banks are summed and the first
  // uncorrectable read is the lowest bank's
  ecc_ev_t ev_sum;
  ecc_ev_t ev_sum_r;
  ecc_ev_t ev_r;

  always_comb begin
    ev_sum = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      ev_sum.ce = ev_sum.ce + ECC_NUM_W'(bank_ce_count[bank]);
      ev_sum.ue = ev_sum.ue + ECC_NUM_W'(bank_ue_count[bank]);
    end
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_ue_count[bank] != '0) begin
        ev_sum.ue_inst = ECC_INST_W'(bank * BUFFERS * SUBARRAYS) + ECC_INST_W'(bank_ue_sub[bank]);
        ev_sum.ue_word = bank_ue_word[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_sum_r <= '0;
      ev_r     <= '0;
    end else begin
      ev_sum_r <= ev_sum;
      ev_r     <= ev_sum_r;
    end
  end

  assign o_ecc_ev = ev_r;

  // injection: the first write from the cycle the registered arming shows, lowest instance
  ecc_inj_t inj_r;
  logic inj_taken_r;
  logic inj_open;
  logic [BANK_W-1:0] flip_bank;
  ecc_inj_done_t inj_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_r <= '0;
    end else begin
      inj_r <= i_ecc_inj;
    end
  end

  assign inj_open  = inj_r.arm && inj_r.cls == ECC_HIST && !inj_taken_r;
  assign flip_mask = inj_r.mask[HIST_CODE_W-1:0];

  always_comb begin
    flip_bank = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_write[bank]) begin
        flip_bank = BANK_W'(bank);
      end
    end
    bank_flip_take = '0;
    bank_flip_take[flip_bank] = inj_open && bank_write != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_taken_r <= 1'b0;
      inj_done_r  <= '0;
    end else begin
      if (!inj_r.arm) begin
        inj_taken_r <= 1'b0;
      end else if (bank_flip_take != '0) begin
        inj_taken_r <= 1'b1;
      end
      inj_done_r <= '0;
      if (bank_flip_take != '0) begin
        inj_done_r.done <= 1'b1;
        inj_done_r.inst <= ECC_INST_W'(flip_bank) * ECC_INST_W'(BUFFERS * SUBARRAYS) +
            ECC_INST_W'(bank_flip_sub[flip_bank]);
        inj_done_r.word <= bank_flip_word[flip_bank];
      end
    end
  end

  assign o_ecc_inj_done = inj_done_r;

`ifndef SYNTHESIS
  // an update after the fence of its buffer in the same bank
  logic [BANKS-1:0][BUFFERS-1:0] fenced_r;
  logic [BANKS-1:0] late_update;

  always_comb begin
    late_update = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BUFFERS-1:0] fenced;
      fenced = fenced_r[bank];
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (i_upd_valid[bank][lane]) begin
          if (fenced[i_upd[bank][lane].buf_sel] &&
              !(i_upd[bank][lane].fence && !i_upd[bank][lane].coarse)) begin
            late_update[bank] = 1'b1;
          end
          if (i_upd[bank][lane].fence && !i_upd[bank][lane].coarse) begin
            fenced[i_upd[bank][lane].buf_sel] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < EV_LANES; lane++) begin
          if (i_upd_valid[bank][lane] && i_upd[bank][lane].fence && !i_upd[bank][lane].coarse) begin
            fenced_r[bank][i_upd[bank][lane].buf_sel] <= 1'b1;
          end
        end
        for (int b = 0; b < BUFFERS; b++) begin
          if (buf_state_r[b] == BUF_SWEEP && sweep_done) begin
            fenced_r[bank][b] <= 1'b0;
          end
        end
      end
    end
  end

  logic [BUFFERS-1:0] push_into_busy;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_own_check
    assign push_into_busy[b] = entry_push[b] && (buf_state_r[b] == BUF_INIT ||
        buf_state_r[b] == BUF_CLOSED || buf_state_r[b] == BUF_SWEEP);

    a_fence_done_while_closing :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        fence_all[b] |-> buf_state_r[b] == BUF_CLOSING);

    a_sweep_of_closed :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        i_sweep_start && i_sweep_buf == 1'(b) |-> buf_state_r[b] == BUF_CLOSED);
  end

  a_fences_not_together :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(fence_all[0] && fence_all[1]));

  a_no_update_to_busy_buffer :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) push_into_busy == '0);

  a_no_update_after_fence :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) late_update == '0);

  a_no_sweep_during_init :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_sweep_start |-> init_done_r);

  a_no_sweep_of_accumulating :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      sweep_read |-> buf_state_r[sweep_buf] == BUF_SWEEP);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_upd_valid, i_sweep_start, i_chan_credit, i_dump_ok, i_coarse_valid, i_pick_done}
  ));

  // pick
  localparam int AGE_W = $clog2(PICK_CYCLES) + 1;

  logic [AGE_W-1:0] pick_age_r;
  logic [BANKS-1:0] push_other_buffer;
  logic [BANKS-1:0] push_coarse_ref;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_age_r <= '0;
    end else if (i_coarse_valid) begin
      pick_age_r <= AGE_W'(1);
    end else if (pick_state_r != PICK_IDLE && pick_age_r != '1) begin
      pick_age_r <= pick_age_r + 1'b1;
    end
  end

  always_comb begin
    push_other_buffer = '0;
    push_coarse_ref   = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (i_upd_valid[bank][lane] && i_upd[bank][lane].buf_sel != pick_buf_r) begin
          push_other_buffer[bank] = 1'b1;
        end
        if (i_upd_valid[bank][lane] && i_upd[bank][lane].fence && i_upd[bank][lane].coarse &&
            bank >= REF_BANK0) begin
          push_coarse_ref[bank] = 1'b1;
        end
      end
    end
  end

  a_one_pick_at_a_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_coarse_valid |-> pick_state_r == PICK_IDLE);

  a_coarse_fences_while_draining :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      fence_coarse[RX_BANKS-1:0] != '0 |-> pick_state_r == PICK_DRAIN);

  a_coarse_fence_of_pick :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      (fence_coarse & (fence_retire_buf ^ {BANKS{pick_buf_r}})) == '0);

  a_no_coarse_fence_in_reference_bank :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) push_coarse_ref == '0);

  a_pick_done_after_sweep :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_pick_done |-> pick_state_r == PICK_END);

  a_pick_in_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick_state_r != PICK_IDLE |-> pick_age_r <= AGE_W'(PICK_CYCLES - 1));

  a_pick_point_only :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick_state_r != PICK_IDLE |-> push_other_buffer == '0);

  a_pick_of_accumulating :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick_read_r |-> buf_state_r[pick_buf_r] == BUF_ACCUM || buf_state_r[pick_buf_r] == BUF_CLOSING);

  a_pick_beside_sweep :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick_read_r && sweep_read |-> sweep_buf != pick_buf_r);

  // ecc
  logic swept_last_r;
  logic swept_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_last_r <= 1'b0;
      swept_buf_r  <= 1'b0;
    end else begin
      swept_last_r <= o_sweep.valid && o_sweep.last && o_sweep.slot == SLOT_W'(SLOTS - 1);
      swept_buf_r  <= sweep_buf;
    end
  end

  a_marks_cleared_by_sweep :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      swept_last_r |-> mark_r[swept_buf_r] == '0);

  a_no_scrub_while_armed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_arm |-> !scrub_read);

  a_scrub_interval_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      scrub_read |-> i_ecc_cfg.interval != '0);

  a_one_injection :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
      bank_flip_take
  ) && (bank_flip_take & ~bank_write) == '0);

  a_injection_taken_once :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      bank_flip_take != '0 |=> inj_taken_r);

  a_ecc_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {scrub_read, bank_flip_take, o_ecc_ev.ce, o_ecc_ev.ue, o_ecc_inj_done.done}
  ));

  a_pick_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {pick_state_r, pick_read_r, coarse_all}
  ));
`endif

endmodule
