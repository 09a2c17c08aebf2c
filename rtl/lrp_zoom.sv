module lrp_zoom
  import lrp_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  ctx_t      [  CONTEXTS-1:0]            i_ctx,
    input  logic      [     CNT_W-1:0]            i_stuck_min,
    input  pick_pos_t                             i_pick_pos,
    input  bin_t      [  RX_BANKS-1:0]            i_pick_data,
    output logic                                  o_pick_done,
    input  logic      [  EV_LANES-1:0]            i_ing_buf,
    input  logic      [  EV_LANES-1:0][      5:0] i_ing_chan,
    output logic      [  EV_LANES-1:0][PAGES-1:0] o_ing_mask,
    input  logic                                  i_sweep_buf,
    input  logic      [    SLOT_W-1:0]            i_sweep_slot,
    output zinfo_t    [PROC_LANES-1:0]            o_sweep_info,
    input  logic                                  i_dma_buf,
    input  logic      [           2:0]            i_dma_beat,
    output logic      [AXI_DATA_W-1:0]            o_dma_masks
);

  localparam int unsigned BANK_BITS = $clog2(RX_BANKS);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  if (PROC_LANES != RX_BANKS || AXI_DATA_W != RX_BANKS * PAGES || SLOTS * RX_BANKS != RX_CHANNELS)
      begin : g_bad_param
    $error("lrp_zoom: one mask beat must hold the eight channels of a slot");
  end

  // configuration of the picking point, steady while its pick runs
  acq_mode_e mode_r;
  logic [CNT_W-1:0] min_count_r;
  logic [COARSE_SHOTS_W-1:0] coarse_shots_r;
  logic pick_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= MODE_MULTI_EVENT;
      min_count_r    <= '0;
      coarse_shots_r <= '0;
      pick_buf_r     <= 1'b0;
    end else if (i_pick_pos.valid) begin
      mode_r         <= i_ctx[i_pick_pos.ctx].cfg.mode;
      min_count_r    <= i_ctx[i_pick_pos.ctx].cfg.min_count;
      coarse_shots_r <= i_ctx[i_pick_pos.ctx].cfg.coarse_shots;
      pick_buf_r     <= i_pick_pos.buf_sel;
    end
  end

  // one picker per receive bank, so channel 8 slot + bank
  logic [RX_BANKS-1:0] write;
  logic [RX_BANKS-1:0][SLOT_W-1:0] write_slot;
  zinfo_t [RX_BANKS-1:0] write_info;

  for (genvar bank = 0; bank < RX_BANKS; bank++) begin : g_pick
    lrp_zoom_pick u_pick (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_mode        (mode_r),
        .i_min_count   (min_count_r),
        .i_coarse_shots(coarse_shots_r),
        .i_stuck_min   (i_stuck_min),
        .i_valid       (i_pick_pos.valid),
        .i_slot        (i_pick_pos.slot),
        .i_bin         (i_pick_pos.bin),
        .i_cnt         (i_pick_data[bank].cnt),
        .o_write       (write[bank]),
        .o_slot        (write_slot[bank]),
        .o_info        (write_info[bank])
    );
  end

  // page masks and coarse results, one set per buffer
  zinfo_t [BUFFERS-1:0][RX_CHANNELS-1:0] info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_r <= '0;
    end else begin
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        if (write[bank]) begin
          info_r[pick_buf_r][{write_slot[bank], BANK_BITS'(bank)}] <= write_info[bank];
        end
      end
    end
  end

  assign o_pick_done = write[0] && write_slot[0] == LAST_SLOT;

  // read ports
  always_comb begin
    for (int lane = 0; lane < EV_LANES; lane++) begin
      o_ing_mask[lane] = info_r[i_ing_buf[lane]][i_ing_chan[lane]].mask;
    end
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      o_sweep_info[lane] = info_r[i_sweep_buf][{i_sweep_slot, BANK_BITS'(lane)}];
    end
    for (int bank = 0; bank < RX_BANKS; bank++) begin
      o_dma_masks[bank*PAGES+:PAGES] = info_r[i_dma_buf][{i_dma_beat, BANK_BITS'(bank)}].mask;
    end
  end

`ifndef SYNTHESIS
  // every pick ends a fixed time after its last coarse bin
  localparam int unsigned END_LATENCY = 14;
  localparam int unsigned LATENCY_W = $clog2(END_LATENCY + 2);

  logic pick_active_r;
  logic [SLOT_W-1:0] next_slot_r;
  logic last_seen_r;
  logic [LATENCY_W-1:0] since_last_r;
  logic pick_last;
  logic pick_start;

  assign pick_last  = i_pick_pos.valid && i_pick_pos.last && i_pick_pos.slot == LAST_SLOT;
  assign pick_start = i_pick_pos.valid && i_pick_pos.first && i_pick_pos.slot == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_active_r <= 1'b0;
      next_slot_r   <= '0;
      last_seen_r   <= 1'b0;
      since_last_r  <= '0;
    end else begin
      if (pick_start) begin
        pick_active_r <= 1'b1;
      end else if (o_pick_done) begin
        pick_active_r <= 1'b0;
      end
      if (o_pick_done) begin
        next_slot_r <= '0;
      end else if (write[0]) begin
        next_slot_r <= next_slot_r + 1'b1;
      end
      if (pick_last) begin
        last_seen_r  <= 1'b1;
        since_last_r <= '0;
      end else if (o_pick_done) begin
        last_seen_r <= 1'b0;
      end else if (last_seen_r && since_last_r != '1) begin
        since_last_r <= since_last_r + 1'b1;
      end
    end
  end

  a_pickers_in_step :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      (write == '0 || write == '1) && (write == '0 || write_slot == {RX_BANKS{write_slot[0]}}));

  a_slots_written_in_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      write[0] |-> pick_active_r && write_slot[0] == next_slot_r);

  a_pick_done_in_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_pick_done |-> last_seen_r && since_last_r == LATENCY_W'(END_LATENCY - 1));

  a_pick_not_overdue :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      last_seen_r |-> since_last_r < LATENCY_W'(END_LATENCY));

  a_one_pick_at_a_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) pick_start |-> !pick_active_r);

  a_pick_point_steady :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_pick_pos.valid && pick_active_r |-> i_pick_pos.buf_sel == pick_buf_r);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_pick_pos.valid, write, o_pick_done}
  ));
`endif

endmodule
