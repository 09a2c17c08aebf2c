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
    input logic i_coarse_valid,
    input logic [CTX_W-1:0] i_coarse_ctx,
    input logic i_coarse_buf,
    input logic i_pick_done,
    output pick_pos_t o_pick_pos,
    output bin_t [RX_BANKS-1:0] o_pick_data
);

  localparam int INIT_ADDR_W = $clog2(CLEAR_CYCLES);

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
  // idle flags serve the formal harness only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] bank_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  bin_t [BANKS-1:0] bank_data;
  // the reference banks have no pick sweep
  /* verilator lint_off UNUSEDSIGNAL */
  bin_t [BANKS-1:0] pick_bank_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam bit IS_REF = bank >= REF_BANK0;

    lrp_hist_bank #(
        .SLOTS_P    (IS_REF ? 1 : SLOTS),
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
        .i_pick_read   (IS_REF ? 1'b0 : pick_read_r),
        .i_pick_buf    (pick_buf_r),
        .i_pick_slot   (pick_slot_r),
        .i_pick_bin    (BIN_W'(pick_bin_r)),
        .i_pick_done   (IS_REF ? 1'b0 : i_pick_done),
        .o_pick_data   (pick_bank_data[bank]),
        .o_fence_retire(fence_retire[bank]),
        .o_fence_coarse(fence_coarse[bank]),
        .o_fence_buf   (fence_retire_buf[bank]),
        .o_sat         (o_sat_events[bank]),
        .o_idle        (bank_idle[bank])
    );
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

  // read, clear two cycles later, data one cycle after that, never pausing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_read_r <= 1'b0;
      pick_slot_r <= '0;
      pick_bin_r  <= '0;
      pick_d1_r   <= 1'b0;
      pick_d2_r   <= 1'b0;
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
      pick_pos_r <= '0;
      if (pick_d2_r) begin
        pick_pos_r.valid   <= 1'b1;
        pick_pos_r.ctx     <= pick_ctx_r;
        pick_pos_r.buf_sel <= pick_buf_r;
        pick_pos_r.slot    <= pick_d2_slot_r;
        pick_pos_r.bin     <= pick_d2_bin_r;
        pick_pos_r.first   <= pick_d2_bin_r == '0;
        pick_pos_r.last    <= pick_d2_bin_r == PICK_LAST_BIN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pick_d1_slot_r <= pick_slot_r;
    pick_d1_bin_r  <= pick_bin_r;
    pick_d2_slot_r <= pick_d1_slot_r;
    pick_d2_bin_r  <= pick_d1_bin_r;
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

  a_pick_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {pick_state_r, pick_read_r, coarse_all}
  ));
`endif

endmodule
