module lrp_cal_snap
  import lrp_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  ctx_t [         CONTEXTS-1:0]                  i_ctx,
    input  logic                                          i_point_start,
    input  logic [            CTX_W-1:0]                  i_point_ctx,
    input  logic                                          i_start_bank,
    input  logic [                  1:0]                  i_bank_new,
    input  logic                                          i_hold,
    input  logic                                          i_clear_done,
    output logic                                          o_idle,
    // table loads
    input  logic                                          i_load_start,
    output logic                                          o_load_hold,
    // table reads
    output logic                                          o_rd,
    output logic                                          o_rd_bank,
    output logic [       TBL_ADDR_W-1:0]                  o_rd_addr,
    input  logic [                 31:0]                  i_rdata,
    input  logic                                          i_rdata_ue,
    // coefficient set writes
    output logic                                          o_coef_we,
    output logic [            CTX_W-1:0]                  o_coef_ctx,
    output logic [             CH_W-1:0]                  o_coef_addr,
    output logic [OFFS_I_W+GDEV_I_W-1:0]                  o_coef_data,
    output logic                                          o_walk_we,
    output logic [            CTX_W-1:0]                  o_walk_ctx,
    output logic [                  3:0]                  o_walk_addr,
    output logic [                 31:0]                  o_walk_data,
    // point values
    output logic [         CONTEXTS-1:0]                  o_ready,
    output logic [         CONTEXTS-1:0]                  o_clamped,
    output logic [         CONTEXTS-1:0]                  o_new_epoch,
    output logic [         CONTEXTS-1:0][RX_CHANNELS-1:0] o_ecc_chan,
    output logic [         CONTEXTS-1:0]                  o_ecc_all,
    output logic [         CONTEXTS-1:0][   OFFS_I_W-1:0] o_nom64,
    output logic [         CONTEXTS-1:0][   OFFS_I_W-1:0] o_nom65
);

  localparam int ROW_STEPS = 2 * CHANNELS;
  localparam int WALK_WORDS = WALK_ENTRIES / 2;
  localparam int STEPS = ROW_STEPS + WALK_WORDS;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int RX_CH_W = $clog2(RX_CHANNELS);
  localparam int D_W = TEMP_W + 1;
  localparam int W_W = 8;
  localparam int W_SLICE = 2;
  localparam int W_SLICES = W_W / W_SLICE;
  localparam int DIFF_W = OFFS_W + 1;
  localparam int PART_W = DIFF_W + W_SLICE + 1;
  localparam int PAIR_W = DIFF_W + 2 * W_SLICE + 1;
  localparam int PROD_W = DIFF_W + W_W;
  localparam logic [TBL_ADDR_W-1:0] WALK_BASE = TBL_ADDR_W'(TBL_ROWS);

  typedef enum logic [2:0] {
    SNAP_IDLE  = 3'd0,
    SNAP_SETUP = 3'd1,
    SNAP_ROWS  = 3'd2,
    SNAP_READ  = 3'd3,
    SNAP_DRAIN = 3'd4
  } snap_state_e;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [OFFS_I_W-1:0] value_t;

  // queue of point starts
  logic           queue_empty;
  logic           queue_full;
  logic           queue_pop;
  logic [CTX_W:0] queue_head;
  logic [    2:0] queue_level;

  lrp_fifo #(
      .WIDTH(CTX_W + 1),
      .DEPTH(CONTEXTS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_point_start),
      .i_data ({i_start_bank, i_point_ctx}),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_level(queue_level)
  );

  // sequencer
  snap_state_e              state_r;
  snap_state_e              state_nxt;
  logic        [STEP_W-1:0] step_r;
  logic        [ CTX_W-1:0] ctx_r;
  logic                     bank_r;
  logic        [       3:0] row_lo_r;
  logic        [       3:0] row_hi_r;
  logic        [   W_W-1:0] weight_r;
  logic        [       3:0] shift_r;
  logic        [       3:0] drain_r;
  logic                     last_step;

  assign last_step = step_r == STEP_W'(STEPS - 1);
  assign queue_pop = state_r == SNAP_IDLE && !queue_empty && !i_hold && i_clear_done;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      SNAP_IDLE: begin
        if (queue_pop) begin
          state_nxt = SNAP_SETUP;
        end
      end
      SNAP_SETUP: begin
        state_nxt = SNAP_ROWS;
      end
      SNAP_ROWS: begin
        state_nxt = SNAP_READ;
      end
      SNAP_READ: begin
        if (last_step) begin
          state_nxt = SNAP_DRAIN;
        end
      end
      SNAP_DRAIN: begin
        if (drain_r == '0) begin
          state_nxt = SNAP_IDLE;
        end
      end
      default: begin
        state_nxt = SNAP_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SNAP_IDLE;
      step_r  <= '0;
      drain_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == SNAP_SETUP) begin
        step_r <= '0;
      end else if (state_r == SNAP_READ) begin
        step_r <= step_r + 1'b1;
      end
      if (state_r == SNAP_READ) begin
        drain_r <= 4'd7;
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
    end
  end

  assign o_idle = state_r == SNAP_IDLE && queue_empty;

  // a load may write once the snapshots queued or running at its start have ended, because a swap after their
  // starts can have made their copy the shadow; later snapshots read the active copy, since a load blocks swaps
  logic [2:0] in_flight;
  logic       snap_end;
  logic [2:0] load_wait_r;

  assign in_flight = queue_level + 3'(state_r != SNAP_IDLE);
  assign snap_end  = state_r == SNAP_DRAIN && drain_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_wait_r <= '0;
    end else if (i_load_start) begin
      load_wait_r <= in_flight - 3'(snap_end);
    end else if (snap_end && load_wait_r != '0) begin
      load_wait_r <= load_wait_r - 1'b1;
    end
  end

  assign o_load_hold = load_wait_r != '0;

  // Breakpoint rows and weight, from the temperature difference taken in the setup cycle. The weight w is
  // held as w * 2^(8 - S), which is exact because w < 2^S, so the scaled product is shifted by the constant 8.
  logic signed [D_W-1:0] temp_delta;
  logic signed [D_W-1:0] delta_r;
  logic        [D_W-1:0] top_delta;
  logic        [    3:0] setup_shift;
  logic        [    3:0] ctx_shift;

  assign ctx_shift = i_ctx[ctx_r].cfg.t_shift;
  assign setup_shift = ctx_shift > 4'd8 ? 4'd8 : ctx_shift;
  assign temp_delta = $signed({1'b0, i_ctx[ctx_r].temp}) - $signed({1'b0, i_ctx[ctx_r].cfg.t_base});
  assign top_delta = D_W'(15) << shift_r;

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      ctx_r  <= queue_head[CTX_W-1:0];
      bank_r <= queue_head[CTX_W];
    end
  end

  logic [CONTEXTS-1:0] clamped_r;
  logic [CONTEXTS-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    if (state_r == SNAP_SETUP) begin
      delta_r <= temp_delta;
      shift_r <= setup_shift;
    end
    if (state_r == SNAP_ROWS) begin
      if (delta_r < 0) begin
        row_lo_r <= 4'd0;
        row_hi_r <= 4'd0;
        weight_r <= '0;
      end else if (unsigned'(delta_r) >= top_delta) begin
        row_lo_r <= 4'd15;
        row_hi_r <= 4'd15;
        weight_r <= '0;
      end else begin
        row_lo_r <= 4'(unsigned'(delta_r) >> shift_r);
        row_hi_r <= 4'(unsigned'(delta_r) >> shift_r) + 4'd1;
        weight_r <= W_W'(unsigned'(delta_r) << (4'(W_W) - shift_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamped_r <= '0;
      ready_r   <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (state_r == SNAP_ROWS && int'(ctx_r) == c) begin
          clamped_r[c] <= delta_r < 0 || unsigned'(delta_r) > top_delta;
        end
        if (i_point_start && int'(i_point_ctx) == c) begin
          ready_r[c] <= 1'b0;
        end else if (state_r == SNAP_DRAIN && drain_r == '0 && int'(ctx_r) == c) begin
          ready_r[c] <= 1'b1;
        end
      end
    end
  end

  assign o_clamped = clamped_r;
  assign o_ready   = ready_r;

  // Each set notes whether its copy is in another table epoch than the copy of the set before it. Sets are read
  // in point order, and a copy keeps its epoch from a point's start until its snapshot reads it (a load into it
  // waits, a factory group waits for the queue to empty), so comparing the bank and the copy's epoch changes
  // since the previous read is exact; an epoch count would wrap after any number of swaps between two points.
  logic                last_bank_r;
  logic [         1:0] bank_moved_r;
  logic [CONTEXTS-1:0] new_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_bank_r  <= 1'b0;
      bank_moved_r <= '0;
      new_epoch_r  <= '0;
    end else if (state_r == SNAP_SETUP) begin
      last_bank_r        <= bank_r;
      bank_moved_r       <= i_bank_new;
      new_epoch_r[ctx_r] <= bank_r != last_bank_r || bank_moved_r[bank_r];
    end else begin
      bank_moved_r <= bank_moved_r | i_bank_new;
    end
  end

  assign o_new_epoch = new_epoch_r;

  // read address
  logic [CH_W-1:0] step_chan;
  logic            step_upper;
  logic            step_walk;

  assign step_chan  = CH_W'(step_r >> 1);
  assign step_upper = step_r[0];
  assign step_walk  = step_r >= STEP_W'(ROW_STEPS);

  always_comb begin
    o_rd      = state_r == SNAP_READ;
    o_rd_bank = bank_r;
    if (step_walk) begin
      o_rd_addr = WALK_BASE + TBL_ADDR_W'(step_r - STEP_W'(ROW_STEPS));
    end else begin
      o_rd_addr = {step_chan, step_upper ? row_hi_r : row_lo_r};
    end
  end

  // read data returns three cycles later
  logic [2:0]             rd_valid_r;
  logic [2:0][STEP_W-1:0] rd_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[1:0], o_rd};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_step_r <= {rd_step_r[1:0], step_r};
  end

  logic              data_valid;
  logic [STEP_W-1:0] data_step;
  logic              data_walk;
  logic [  CH_W-1:0] data_chan;

  assign data_valid = rd_valid_r[2];
  assign data_step  = rd_step_r[2];
  assign data_walk  = data_step >= STEP_W'(ROW_STEPS);
  assign data_chan  = CH_W'(data_step >> 1);

  // uncorrectable reads: a receive channel's rows mark that channel, the reference rows and walk words the point
  logic [CONTEXTS-1:0][RX_CHANNELS-1:0] ecc_chan_r;
  logic [CONTEXTS-1:0]                  ecc_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_chan_r <= '0;
      ecc_all_r  <= '0;
    end else if (state_r == SNAP_SETUP) begin
      ecc_chan_r[ctx_r] <= '0;
      ecc_all_r[ctx_r]  <= 1'b0;
    end else if (data_valid && i_rdata_ue) begin
      if (data_walk || data_chan >= CH_W'(RX_CHANNELS)) begin
        ecc_all_r[ctx_r] <= 1'b1;
      end else begin
        ecc_chan_r[ctx_r][data_chan[RX_CH_W-1:0]] <= 1'b1;
      end
    end
  end

  assign o_ecc_chan = ecc_chan_r;
  assign o_ecc_all  = ecc_all_r;

  // walk words go straight to the set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk_we <= 1'b0;
    end else begin
      o_walk_we <= data_valid && data_walk;
    end
  end

  always_ff @(posedge i_clk) begin
    o_walk_ctx  <= ctx_r;
    o_walk_addr <= 4'(data_step - STEP_W'(ROW_STEPS));
    o_walk_data <= i_rdata;
  end

  // interpolation, stage 1: differences
  logic  [    31:0] lower_r;
  logic             int1_valid_r;
  logic  [CH_W-1:0] int1_chan_r;
  diff_t            int1_off_diff_r;
  diff_t            int1_gain_diff_r;
  logic  [    15:0] int1_off_r;
  logic  [    15:0] int1_gain_r;

  always_ff @(posedge i_clk) begin
    if (data_valid && !data_walk && !data_step[0]) begin
      lower_r <= i_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int1_valid_r <= 1'b0;
    end else begin
      int1_valid_r <= data_valid && !data_walk && data_step[0];
    end
  end

  always_ff @(posedge i_clk) begin
    int1_chan_r <= data_chan;
    int1_off_diff_r <= $signed(
        {i_rdata[15], i_rdata[15:0]}
    ) - $signed(
        {lower_r[15], lower_r[15:0]}
    );
    int1_gain_diff_r <= $signed(
        {i_rdata[31], i_rdata[31:16]}
    ) - $signed(
        {lower_r[31], lower_r[31:16]}
    );
    int1_off_r <= lower_r[15:0];
    int1_gain_r <= lower_r[31:16];
  end

  // the weight drives eight multipliers, so each value gets its own copy, kept apart from its twin
  (* keep *)logic [W_W-1:0] off_weight_r;
  (* keep *)logic [W_W-1:0] gain_weight_r;

  always_ff @(posedge i_clk) begin
    off_weight_r  <= weight_r;
    gain_weight_r <= weight_r;
  end

  // stage 2: products with the four 2-bit slices of the weight
  logic                 int2_valid_r;
  logic  [    CH_W-1:0] int2_chan_r;
  part_t [W_SLICES-1:0] int2_off_part_r;
  part_t [W_SLICES-1:0] int2_gain_part_r;
  logic  [        15:0] int2_off_r;
  logic  [        15:0] int2_gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int2_valid_r <= 1'b0;
    end else begin
      int2_valid_r <= int1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    int2_chan_r <= int1_chan_r;
    for (int k = 0; k < W_SLICES; k++) begin
      int2_off_part_r[k]  <= int1_off_diff_r * $signed({1'b0, off_weight_r[W_SLICE*k+:W_SLICE]});
      int2_gain_part_r[k] <= int1_gain_diff_r * $signed({1'b0, gain_weight_r[W_SLICE*k+:W_SLICE]});
    end
    int2_off_r  <= int1_off_r;
    int2_gain_r <= int1_gain_r;
  end

  // stage 3: slice products added in pairs
  logic             int3_valid_r;
  logic  [CH_W-1:0] int3_chan_r;
  pair_t [     1:0] int3_off_pair_r;
  pair_t [     1:0] int3_gain_pair_r;
  logic  [    15:0] int3_off_r;
  logic  [    15:0] int3_gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int3_valid_r <= 1'b0;
    end else begin
      int3_valid_r <= int2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    int3_chan_r <= int2_chan_r;
    for (int k = 0; k < 2; k++) begin
      int3_off_pair_r[k] <= pair_t'(int2_off_part_r[2*k]) + (pair_t'(int2_off_part_r[2*k+1]) <<< W_SLICE);
      int3_gain_pair_r[k] <= pair_t'(int2_gain_part_r[2*k]) + (pair_t'(int2_gain_part_r[2*k+1]) <<< W_SLICE);
    end
    int3_off_r  <= int2_off_r;
    int3_gain_r <= int2_gain_r;
  end

  // stage 4: products complete and scaled, 4 extra fractional bits
  logic                       int4_valid_r;
  logic        [    CH_W-1:0] int4_chan_r;
  value_t                     int4_off_base_r;
  logic signed [GDEV_I_W-1:0] int4_gain_base_r;
  value_t                     int4_off_step_r;
  logic signed [GDEV_I_W-1:0] int4_gain_step_r;
  prod_t                      off_prod3;
  prod_t                      gain_prod3;

  assign off_prod3 = prod_t'(int3_off_pair_r[0]) + (prod_t'(int3_off_pair_r[1]) <<< (2 * W_SLICE));
  assign gain_prod3 = prod_t'(int3_gain_pair_r[0]) + (prod_t'(int3_gain_pair_r[1]) <<< (2 * W_SLICE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int4_valid_r <= 1'b0;
    end else begin
      int4_valid_r <= int3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    int4_chan_r <= int3_chan_r;
    int4_off_base_r <= OFFS_I_W'($signed(int3_off_r)) <<< INTERP_EXTRA;
    int4_gain_base_r <= GDEV_I_W'($signed(int3_gain_r)) <<< INTERP_EXTRA;
    int4_off_step_r <= OFFS_I_W'((PROD_W + INTERP_EXTRA)'(off_prod3) <<< INTERP_EXTRA >>> W_W);
    int4_gain_step_r <= GDEV_I_W'((PROD_W + INTERP_EXTRA)'(gain_prod3) <<< INTERP_EXTRA >>> W_W);
  end

  // stage 5: interpolated values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_coef_we <= 1'b0;
    end else begin
      o_coef_we <= int4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_coef_ctx  <= ctx_r;
    o_coef_addr <= int4_chan_r;
    o_coef_data <= {int4_gain_base_r + int4_gain_step_r, int4_off_base_r + int4_off_step_r};
  end

  // nominal reference times, taken a cycle after the set write so that the interpolation sum drives one register
  logic [CONTEXTS-1:0][OFFS_I_W-1:0] nom64_r;
  logic [CONTEXTS-1:0][OFFS_I_W-1:0] nom65_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (o_coef_we && int'(o_coef_ctx) == c && o_coef_addr == CH_W'(RX_CHANNELS)) begin
        nom64_r[c] <= o_coef_data[OFFS_I_W-1:0];
      end
      if (o_coef_we && int'(o_coef_ctx) == c && o_coef_addr == CH_W'(RX_CHANNELS + 1)) begin
        nom65_r[c] <= o_coef_data[OFFS_I_W-1:0];
      end
    end
  end

  assign o_nom64 = nom64_r;
  assign o_nom65 = nom65_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_point_start |-> !queue_full);

  a_start_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_point_start));

  a_no_read_during_clear :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_rd |-> i_clear_done);

  a_level_small :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) queue_level <= 3'(CONTEXTS));

  a_load_wait_in_flight :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) load_wait_r <= in_flight);
`endif

endmodule
