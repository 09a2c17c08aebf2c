module lrp_cal_factory
  import lrp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  ctx_t        [  CONTEXTS-1:0] i_ctx,
    input  logic                         i_point_start,
    input  logic        [     CTX_W-1:0] i_point_ctx,
    // first point of a run, for the checks at the end of the file
    input  logic                         i_factory_start,
    input  logic        [          15:0] i_target_t,
    // reference results and record items, of which only some fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         i_ref_valid,
    input  ref_res_t                     i_ref,
    input  logic        [  CONTEXTS-1:0] i_lost,
    input  logic                         i_ecc_point,
    input  logic        [  CONTEXTS-1:0] i_ecc_ctx,
    input  logic                         i_rec_valid,
    input  cand_rec_t                    i_rec,
    input  logic signed [          31:0] i_uncal,
    /* verilator lint_on UNUSEDSIGNAL */
    // table access on the active copy
    input  logic                         i_snap_idle,
    output logic                         o_hold,
    output logic                         o_tbl_rd,
    output logic                         o_tbl_wr,
    output logic        [TBL_ADDR_W-1:0] o_tbl_addr,
    output logic        [          31:0] o_tbl_wdata,
    // the offset half of the old word is replaced
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [          31:0] i_tbl_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_tbl_ue,
    // run status
    output logic                         o_busy,
    output logic                         o_done,
    output logic                         o_err,
    output logic        [  CHANNELS-1:0] o_fail
);

  localparam int SUM_W = 44;
  localparam int COUNT_W = 20;
  localparam int VALUE_W = 32;
  localparam int MAG_W = 22;
  localparam int MEAN_W = MAG_W + 1;
  localparam int RX_CH_W = $clog2(RX_CHANNELS);
  localparam int BKPT_W = 4;
  localparam int D_W = TEMP_W + 2;
  localparam logic [1:0] RMW_WRITE = 2'd3;

  typedef enum logic [2:0] {
    FAC_IDLE = 3'd0,
    FAC_ACCUM = 3'd1,
    FAC_DIVIDE = 3'd2,
    FAC_COLLECT = 3'd3,
    FAC_WAIT_SNAP = 3'd4,
    FAC_WRITE = 3'd5,
    FAC_FINISH = 3'd6
  } fac_state_e;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [MEAN_W-1:0] mean_t;

  logic       [CHANNELS-1:0] fail_r;
  fac_state_e                state_r;
  fac_state_e                state_nxt;
  logic       [    CH_W-1:0] chan_r;
  logic       [    CH_W-1:0] result_count_r;
  logic       [         1:0] phase_r;
  logic       [         1:0] phase_nxt;
  logic       [         2:0] drain_r;
  logic                      run_start;
  logic                      run_end;
  logic                      commit_valid_r;
  logic                      tbl_rmw_ue;

  // run start at the first factory point
  logic                      start_r;
  logic       [   CTX_W-1:0] start_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= i_point_start;
    end
  end

  always_ff @(posedge i_clk) begin
    start_ctx_r <= i_point_ctx;
  end

  assign run_start = state_r == FAC_IDLE && start_r && i_ctx[start_ctx_r].factory;

  // strongest echo of each channel per point, among the ECHOES best-ranked candidates as without the filter; a
  // channel with an ECC flag on any of its items counts as one without an echo, and an all-channel ECC point
  // adds to no sum
  logic               rec_take;
  logic               rec_ecc;
  logic               chan_ecc_r;
  logic               ranked;
  logic               better;
  logic               best_valid_r;
  logic [  SIG_W-1:0] best_sig_r;
  logic [VALUE_W-1:0] best_value_r;
  logic [RX_CH_W-1:0] commit_chan_r;
  logic [VALUE_W-1:0] commit_value_r;

  assign rec_take = i_rec_valid && state_r == FAC_ACCUM && i_ctx[i_rec.ctx].factory && !i_lost[i_rec.ctx]
      && !i_ecc_ctx[i_rec.ctx];
  assign rec_ecc = i_rec.flags.hist_ecc || i_rec.flags.cal_ecc;
  assign ranked = i_rec.rank < i_ctx[i_rec.ctx].cfg.echoes && i_rec.rank < CAND_RANK_W'(MAX_ECHOES);
  assign better = i_rec.has_echo && !i_rec.dropped && ranked && (!best_valid_r || i_rec.sig > best_sig_r);
  assign run_end  = i_rec_valid && state_r == FAC_ACCUM && i_ctx[i_rec.ctx].factory_last && i_rec.last
      && i_rec.chan == CH_W'(RX_CHANNELS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r   <= 1'b0;
      chan_ecc_r     <= 1'b0;
      commit_valid_r <= 1'b0;
    end else begin
      commit_valid_r <= rec_take && i_rec.last && (better || best_valid_r) && !chan_ecc_r && !rec_ecc;
      if (run_start || (rec_take && i_rec.last)) begin
        chan_ecc_r <= 1'b0;
      end else if (rec_take && rec_ecc) begin
        chan_ecc_r <= 1'b1;
      end
      if (run_start || (rec_take && i_rec.last)) begin
        best_valid_r <= 1'b0;
      end else if (rec_take && better) begin
        best_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_take && better) begin
      best_sig_r   <= i_rec.sig;
      best_value_r <= i_uncal;
    end
    commit_chan_r  <= RX_CH_W'(i_rec.chan);
    commit_value_r <= better ? i_uncal : best_value_r;
  end

  // nearest breakpoint of a factory point
  logic                      ref_take;
  logic signed [    D_W-1:0] temp_delta;
  logic        [    D_W-1:0] temp_round;
  logic        [    D_W-1:0] nearest_wide;
  logic        [ BKPT_W-1:0] nearest;
  logic        [ BKPT_W-1:0] run_k_r;
  logic                      run_k_valid_r;
  logic                      run_err_r;
  logic        [COUNT_W-1:0] points_r;

  assign ref_take = i_ref_valid && state_r == FAC_ACCUM && i_ctx[i_ref.ctx].factory;

  // reference results are taken into registers first
  logic                                ref_take_r;
  logic [REF_CHANNELS-1:0]             ref_have_r;
  logic                                ref_ecc_r;
  logic [REF_CHANNELS-1:0][TIME_W-1:0] ref_time_r;
  logic [      TEMP_W-1:0]             ref_temp_r;
  logic [      TEMP_W-1:0]             ref_base_r;
  logic [             3:0]             ref_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_take_r <= 1'b0;
    end else begin
      ref_take_r <= ref_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_have_r  <= i_ref.have;
    ref_ecc_r   <= i_ecc_point;
    ref_time_r  <= i_ref.ch_time;
    ref_temp_r  <= i_ctx[i_ref.ctx].temp;
    ref_base_r  <= i_ctx[i_ref.ctx].cfg.t_base;
    ref_shift_r <= i_ctx[i_ref.ctx].cfg.t_shift > 4'd8 ? 4'd8 : i_ctx[i_ref.ctx].cfg.t_shift;
  end

  // breakpoint over three stages: difference, rounding, shift and check
  logic                  bkpt2_valid_r;
  logic                  bkpt2_have_r;
  logic signed [D_W-1:0] bkpt2_delta_r;
  logic        [D_W-1:0] bkpt2_half_r;
  logic        [    3:0] bkpt2_shift_r;
  logic                  bkpt3_valid_r;
  logic                  bkpt3_have_r;
  logic                  bkpt3_neg_r;
  logic        [D_W-1:0] bkpt3_round_r;
  logic        [    3:0] bkpt3_shift_r;

  assign temp_delta = $signed({2'b00, ref_temp_r}) - $signed({2'b00, ref_base_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bkpt2_valid_r <= 1'b0;
      bkpt3_valid_r <= 1'b0;
    end else begin
      bkpt2_valid_r <= ref_take_r;
      bkpt3_valid_r <= bkpt2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bkpt2_have_r  <= ref_have_r != '0 && !ref_ecc_r;
    bkpt2_delta_r <= temp_delta;
    bkpt2_half_r  <= (D_W'(1) << ref_shift_r) >> 1;
    bkpt2_shift_r <= ref_shift_r;
    bkpt3_have_r  <= bkpt2_have_r;
    bkpt3_neg_r   <= bkpt2_delta_r < 0;
    bkpt3_round_r <= unsigned'(bkpt2_delta_r) + bkpt2_half_r;
    bkpt3_shift_r <= bkpt2_shift_r;
  end

  assign temp_round = bkpt3_round_r;
  assign nearest_wide = temp_round >> bkpt3_shift_r;
  assign nearest = bkpt3_neg_r ? '0 : nearest_wide > D_W'(15) ? BKPT_W'(15) : BKPT_W'(nearest_wide);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_k_valid_r <= 1'b0;
      run_err_r     <= 1'b0;
      points_r      <= '0;
    end else if (run_start) begin
      run_k_valid_r <= 1'b0;
      run_err_r     <= 1'b0;
      points_r      <= '0;
    end else if (bkpt3_valid_r) begin
      run_k_valid_r <= 1'b1;
      if (run_k_valid_r && nearest != run_k_r) begin
        run_err_r <= 1'b1;
      end
      if (bkpt3_have_r) begin
        points_r <= points_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bkpt3_valid_r && !run_k_valid_r) begin
      run_k_r <= nearest;
    end
  end

  // sums and counts: one shared adder for the receive channels, reference rows from their own channel times
  sum_t               rx_sum_r     [ RX_CHANNELS];
  logic [COUNT_W-1:0] rx_count_r   [ RX_CHANNELS];
  sum_t               ref_sum_r    [REF_CHANNELS];
  logic [COUNT_W-1:0] ref_count_r  [REF_CHANNELS];
  logic [COUNT_W-1:0] commit_count;

  // the old sum is read one cycle ahead of the add; a channel commits at most once a point
  logic               add_valid_r;
  logic [RX_CH_W-1:0] add_chan_r;
  sum_t               add_sum_r;
  logic [COUNT_W-1:0] add_count_r;
  logic [VALUE_W-1:0] add_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= commit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    add_chan_r  <= commit_chan_r;
    add_sum_r   <= rx_sum_r[commit_chan_r];
    add_count_r <= rx_count_r[commit_chan_r];
    add_value_r <= commit_value_r;
  end

  // The sum is formed and written in thirds, the lowest one cycle after the add and each of the others with
  // the carry of the third below it one cycle later. Reference rows keep halves.
  localparam int PART_W = (SUM_W + 2) / 3;
  localparam int TOP_W = SUM_W - 2 * PART_W;
  localparam int SUM_LO_W = SUM_W / 2;

  sum_t               add_value_ext;
  logic               mid_valid_r;
  logic [RX_CH_W-1:0] mid_chan_r;
  logic [   PART_W:0] low_part_r;
  logic [ PART_W-1:0] mid_sum_r;
  logic [ PART_W-1:0] mid_value_r;
  logic [  TOP_W-1:0] mid_top_sum_r;
  logic [  TOP_W-1:0] mid_top_value_r;
  logic               high_valid_r;
  logic [RX_CH_W-1:0] high_chan_r;
  logic [   PART_W:0] mid_part_r;
  logic [  TOP_W-1:0] top_sum_r;
  logic [  TOP_W-1:0] top_value_r;
  logic               write_valid_r;
  logic [RX_CH_W-1:0] write_chan_r;
  logic [  TOP_W-1:0] top_part_r;

  assign add_value_ext = SUM_W'($signed(add_value_r));
  assign commit_count  = add_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r   <= 1'b0;
      high_valid_r  <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      mid_valid_r   <= add_valid_r;
      high_valid_r  <= mid_valid_r;
      write_valid_r <= high_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mid_chan_r      <= add_chan_r;
    low_part_r      <= {1'b0, add_sum_r[PART_W-1:0]} + {1'b0, add_value_ext[PART_W-1:0]};
    mid_sum_r       <= add_sum_r[2*PART_W-1:PART_W];
    mid_value_r     <= add_value_ext[2*PART_W-1:PART_W];
    mid_top_sum_r   <= add_sum_r[SUM_W-1:2*PART_W];
    mid_top_value_r <= add_value_ext[SUM_W-1:2*PART_W];

    high_chan_r     <= mid_chan_r;
    mid_part_r      <= {1'b0, mid_sum_r} + {1'b0, mid_value_r} + (PART_W + 1)'(low_part_r[PART_W]);
    top_sum_r       <= mid_top_sum_r;
    top_value_r     <= mid_top_value_r;

    write_chan_r    <= high_chan_r;
    top_part_r      <= top_sum_r + top_value_r + TOP_W'(mid_part_r[PART_W]);
  end

  // reference rows add a time below 2^20, so their high half only takes the carry
  logic [REF_CHANNELS-1:0][SUM_LO_W:0] ref_lo;
  logic [REF_CHANNELS-1:0]             ref_carry_r;

  always_comb begin
    for (int j = 0; j < REF_CHANNELS; j++) begin
      ref_lo[j] = {1'b0, ref_sum_r[j][SUM_LO_W-1:0]} + (SUM_LO_W + 1)'(ref_time_r[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_carry_r <= '0;
    end else begin
      for (int j = 0; j < REF_CHANNELS; j++) begin
        ref_carry_r[j] <= ref_take_r && ref_have_r[j] && !ref_ecc_r && ref_lo[j][SUM_LO_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_start) begin
      for (int ch = 0; ch < RX_CHANNELS; ch++) begin
        rx_sum_r[ch]   <= '0;
        rx_count_r[ch] <= '0;
      end
      for (int j = 0; j < REF_CHANNELS; j++) begin
        ref_sum_r[j]   <= '0;
        ref_count_r[j] <= '0;
      end
    end else begin
      if (add_valid_r) begin
        rx_count_r[add_chan_r] <= commit_count;
      end
      if (mid_valid_r) begin
        rx_sum_r[mid_chan_r][PART_W-1:0] <= low_part_r[PART_W-1:0];
      end
      if (high_valid_r) begin
        rx_sum_r[high_chan_r][2*PART_W-1:PART_W] <= mid_part_r[PART_W-1:0];
      end
      if (write_valid_r) begin
        rx_sum_r[write_chan_r][SUM_W-1:2*PART_W] <= top_part_r;
      end
      for (int j = 0; j < REF_CHANNELS; j++) begin
        if (ref_take_r && ref_have_r[j] && !ref_ecc_r) begin
          ref_sum_r[j][SUM_LO_W-1:0] <= ref_lo[j][SUM_LO_W-1:0];
          ref_count_r[j]             <= ref_count_r[j] + 1'b1;
        end
        if (ref_carry_r[j]) begin
          ref_sum_r[j][SUM_W-1:SUM_LO_W] <= ref_sum_r[j][SUM_W-1:SUM_LO_W] + 1'b1;
        end
      end
    end
  end

  logic [    15:0] offset_r       [CHANNELS];

  // Fail bit and offset of the channel being written. The fail bit is registered as the channel steps, so
  // the channel select stays off the path through the table's write port into the macro.
  logic [CH_W-1:0] chan_nxt;
  logic            next_fail;
  logic            chan_fail_r;
  logic [    15:0] chan_offset;
  logic [    15:0] write_offset_r;

  always_comb begin
    next_fail   = 1'b0;
    chan_offset = '0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (int'(chan_nxt) == ch) begin
        next_fail = fail_r[ch];
      end
      if (int'(chan_r) == ch) begin
        chan_offset = offset_r[ch];
      end
    end
  end

  // sequencer
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      FAC_IDLE: begin
        if (run_start) begin
          state_nxt = FAC_ACCUM;
        end
      end
      FAC_ACCUM: begin
        if (drain_r == 3'd1) begin
          state_nxt = run_err_r ? FAC_FINISH : FAC_DIVIDE;
        end
      end
      FAC_DIVIDE: begin
        if (chan_r == CH_W'(CHANNELS - 1)) begin
          state_nxt = FAC_COLLECT;
        end
      end
      FAC_COLLECT: begin
        if (result_count_r == CH_W'(CHANNELS)) begin
          state_nxt = FAC_WAIT_SNAP;
        end
      end
      FAC_WAIT_SNAP: begin
        if (i_snap_idle) begin
          state_nxt = FAC_WRITE;
        end
      end
      FAC_WRITE: begin
        if (chan_r == CH_W'(CHANNELS - 1) && (chan_fail_r || phase_r == RMW_WRITE)) begin
          state_nxt = FAC_FINISH;
        end
      end
      FAC_FINISH: begin
        state_nxt = FAC_IDLE;
      end
      default: begin
        state_nxt = FAC_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= FAC_IDLE;
      chan_r      <= '0;
      chan_fail_r <= 1'b0;
      phase_r     <= '0;
      drain_r     <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == FAC_ACCUM && run_end) begin
        drain_r <= 3'd4;
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
      chan_r      <= chan_nxt;
      chan_fail_r <= next_fail;
      phase_r     <= phase_nxt;
    end
  end

  always_comb begin
    chan_nxt  = chan_r;
    phase_nxt = '0;
    if (state_r != state_nxt) begin
      chan_nxt = '0;
    end else if (state_r == FAC_DIVIDE || (state_r == FAC_WRITE && (chan_fail_r || phase_r == RMW_WRITE))) begin
      chan_nxt = chan_r + 1'b1;
    end else if (state_r == FAC_WRITE) begin
      phase_nxt = phase_r + 1'b1;
    end
  end

  // sums and counts of every channel, receive channels first
  sum_t               all_sum  [CHANNELS];
  logic [COUNT_W-1:0] all_count[CHANNELS];

  always_comb begin
    for (int ch = 0; ch < RX_CHANNELS; ch++) begin
      all_sum[ch]   = rx_sum_r[ch];
      all_count[ch] = rx_count_r[ch];
    end
    for (int j = 0; j < REF_CHANNELS; j++) begin
      all_sum[RX_CHANNELS+j]   = ref_sum_r[j];
      all_count[RX_CHANNELS+j] = ref_count_r[j];
    end
  end

  // The channel of each division is chosen over three registered stages, a member of every group of eight,
  // then the group, then the magnitude of its sum. Each group has its own copy of the member number to keep
  // the fanout of the select low.
  localparam int MEMBER_W = 3;
  localparam int GROUP_SIZE = 2 ** MEMBER_W;
  localparam int GROUPS = (CHANNELS + GROUP_SIZE - 1) / GROUP_SIZE;

  logic                             pick1_valid_r;
  logic [   CH_W-1:0]               pick1_chan_r;
  (* keep *)logic [ GROUPS-1:0][MEMBER_W-1:0] pick1_member_r;
  logic                             pick2_valid_r;
  logic [   CH_W-1:0]               pick2_chan_r;
  sum_t                             pick2_sum_r    [GROUPS];
  logic [COUNT_W-1:0]               pick2_count_r  [GROUPS];
  logic                             pick3_valid_r;
  logic [   CH_W-1:0]               pick3_chan_r;
  sum_t                             pick3_sum_r;
  logic [COUNT_W-1:0]               pick3_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick1_valid_r <= 1'b0;
      pick2_valid_r <= 1'b0;
      pick3_valid_r <= 1'b0;
    end else begin
      pick1_valid_r <= state_r == FAC_DIVIDE;
      pick2_valid_r <= pick1_valid_r;
      pick3_valid_r <= pick2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pick1_chan_r <= chan_r;
    for (int g = 0; g < GROUPS; g++) begin
      pick1_member_r[g] <= chan_r[MEMBER_W-1:0];
    end

    pick2_chan_r <= pick1_chan_r;
    for (int g = 0; g < GROUPS; g++) begin
      pick2_sum_r[g]   <= '0;
      pick2_count_r[g] <= '0;
      for (int m = 0; m < GROUP_SIZE; m++) begin
        if (g * GROUP_SIZE + m < CHANNELS && int'(pick1_member_r[g]) == m) begin
          pick2_sum_r[g]   <= all_sum[(g*GROUP_SIZE+m)%CHANNELS];
          pick2_count_r[g] <= all_count[(g*GROUP_SIZE+m)%CHANNELS];
        end
      end
    end

    pick3_chan_r  <= pick2_chan_r;
    pick3_sum_r   <= '0;
    pick3_count_r <= '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (int'(pick2_chan_r[CH_W-1:MEMBER_W]) == g) begin
        pick3_sum_r   <= pick2_sum_r[g];
        pick3_count_r <= pick2_count_r[g];
      end
    end
  end

  // means, with the channel check made as each division is issued
  logic               div_in_valid_r;
  logic [  SUM_W-1:0] div_num_r;
  logic [COUNT_W-1:0] div_den_r;
  logic [     CH_W:0] div_in_tag_r;
  logic               div_valid;
  logic [  SUM_W-1:0] div_quo;
  logic [COUNT_W-1:0] div_rem;
  logic [     CH_W:0] div_tag;

  // a zero count is a failed channel, its quotient is not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic               div_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_in_valid_r <= 1'b0;
    end else begin
      div_in_valid_r <= pick3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    div_num_r    <= pick3_sum_r < 0 ? SUM_W'(-pick3_sum_r) : SUM_W'(pick3_sum_r);
    div_den_r    <= pick3_count_r;
    div_in_tag_r <= {pick3_sum_r < 0, pick3_chan_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r <= '0;
    end else if (run_start) begin
      fail_r <= '0;
    end else if (state_r == FAC_ACCUM && drain_r == 3'd1 && run_err_r) begin
      fail_r <= '1;
    end else if (pick3_valid_r) begin
      fail_r[pick3_chan_r] <= pick3_count_r == '0 || {pick3_count_r, 1'b0} < {1'b0, points_r};
    end else if (tbl_rmw_ue) begin
      fail_r[chan_r] <= 1'b1;
    end
  end

  lrp_div #(
      .NUM_W(SUM_W),
      .DEN_W(COUNT_W),
      .TAG_W(CH_W + 1)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(div_in_valid_r),
      .i_num  (div_num_r),
      .i_den  (div_den_r),
      .i_tag  (div_in_tag_r),
      .o_valid(div_valid),
      .o_quo  (div_quo),
      .o_rem  (div_rem),
      .o_tag  (div_tag),
      .o_div0 (div_zero)
  );

  // floor of the signed mean, then the target
  logic  [      3:0]           mean_valid_r;
  logic  [      3:0][CH_W-1:0] mean_chan_r;
  logic                        mean1_neg_r;
  logic                        mean1_up_r;
  logic  [MAG_W-1:0]           mean1_mag_r;
  logic                        mean2_neg_r;
  logic  [MAG_W-1:0]           mean2_mag_r;
  mean_t                       mean3_r;
  mean_t                       mean4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_valid_r   <= '0;
      result_count_r <= '0;
    end else begin
      mean_valid_r <= {mean_valid_r[2:0], div_valid};
      if (state_r == FAC_DIVIDE && chan_r == '0) begin
        result_count_r <= '0;
      end else if (mean_valid_r[3]) begin
        result_count_r <= result_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mean_chan_r <= {mean_chan_r[2:0], div_tag[CH_W-1:0]};
    mean1_neg_r <= div_tag[CH_W];
    mean1_up_r  <= div_tag[CH_W] && div_rem != '0;
    // a magnitude of 2^21 or more saturates the offset whatever the target, so it is held at 2^21
    mean1_mag_r <= |div_quo[SUM_W-1:MAG_W-1] ? MAG_W'(2 ** (MAG_W - 1)) : div_quo[MAG_W-1:0];
    mean2_neg_r <= mean1_neg_r;
    mean2_mag_r <= mean1_mag_r + MAG_W'(mean1_up_r);
    mean3_r     <= mean2_neg_r ? -$signed({1'b0, mean2_mag_r}) : $signed({1'b0, mean2_mag_r});
    if (mean_chan_r[2] < CH_W'(RX_CHANNELS)) begin
      mean4_r <= mean3_r - $signed({{(MEAN_W - 20) {1'b0}}, i_target_t, 4'b0});
    end else begin
      mean4_r <= mean3_r;
    end
    if (mean_valid_r[3]) begin
      if (mean4_r > MEAN_W'(32767)) begin
        offset_r[mean_chan_r[3]] <= 16'h7fff;
      end else if (mean4_r < -MEAN_W'(32768)) begin
        offset_r[mean_chan_r[3]] <= 16'h8000;
      end else begin
        offset_r[mean_chan_r[3]] <= 16'(mean4_r);
      end
    end
  end

  // read, then write back with the new offset; the table drops the write when the read was uncorrectable
  assign tbl_rmw_ue = state_r == FAC_WRITE && !chan_fail_r && phase_r == RMW_WRITE && i_tbl_ue;
  assign o_hold     = state_r == FAC_WRITE || (state_r == FAC_WAIT_SNAP && i_snap_idle);

  // the table accesses come from registers, loaded from the next state, as they steer the table's write data
  logic tbl_rd_r;
  logic tbl_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_rd_r <= 1'b0;
      tbl_wr_r <= 1'b0;
    end else begin
      tbl_rd_r <= state_nxt == FAC_WRITE && !next_fail && phase_nxt == 2'd0;
      tbl_wr_r <= state_nxt == FAC_WRITE && !next_fail && phase_nxt == RMW_WRITE;
    end
  end

  assign o_tbl_rd = tbl_rd_r;
  assign o_tbl_wr = tbl_wr_r;
  assign o_tbl_addr = {chan_r, run_k_r};
  assign o_tbl_wdata = {i_tbl_rdata[31:16], write_offset_r};

  // the offset waits in a register during the read, so the channel select stays off the path to the macro
  always_ff @(posedge i_clk) begin
    write_offset_r <= chan_offset;
  end

  // status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_busy <= 1'b0;
      o_done <= 1'b0;
      o_err  <= 1'b0;
      o_fail <= '0;
    end else begin
      o_busy <= state_nxt != FAC_IDLE;
      o_done <= state_r == FAC_FINISH && !run_err_r;
      o_err  <= state_r == FAC_FINISH && run_err_r;
      if (state_r == FAC_FINISH) begin
        o_fail <= fail_r;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_point_start, i_ref_valid, i_rec_valid}
  ));

  a_no_overlapping_run :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      start_r && i_ctx[start_ctx_r].factory && state_r != FAC_IDLE |-> state_r == FAC_ACCUM);

  a_first_point_while_idle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_factory_start |=> state_r == FAC_IDLE);

  a_end_apart_from_start :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_done || o_err |-> !i_factory_start);

  a_commit_not_in_flight :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) commit_valid_r |->
      !(add_valid_r && add_chan_r == commit_chan_r) && !(mid_valid_r && mid_chan_r == commit_chan_r)
      && !(high_valid_r && high_chan_r == commit_chan_r) && !(write_valid_r && write_chan_r == commit_chan_r));

  a_sums_still_while_chosen :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick1_valid_r |-> !add_valid_r && !mid_valid_r && !high_valid_r && !write_valid_r
      && !ref_take_r && ref_carry_r == '0);

  a_access_registers :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      tbl_rd_r == (state_r == FAC_WRITE && !chan_fail_r && phase_r == 2'd0)
      && tbl_wr_r == (state_r == FAC_WRITE && !chan_fail_r && phase_r == RMW_WRITE));

  a_write_after_its_decode :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == FAC_WRITE && phase_r == RMW_WRITE && !chan_fail_r |-> $past(
      o_tbl_rd, ECC_READ_LAT
  ));

  a_flagged_channel_not_committed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      rec_take && i_rec.last && (rec_ecc || chan_ecc_r) |=> !commit_valid_r);

  a_results_before_write :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) state_r == FAC_WRITE |-> mean_valid_r == '0);
`endif

endmodule
