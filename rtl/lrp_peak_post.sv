module lrp_peak_post
  import lrp_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  ctx_t       [          CONTEXTS-1:0]                         i_ctx,
    // window of a captured candidate
    input  logic                                                        i_win_write,
    input  logic                                                        i_win_bank,
    input  logic       [$clog2(CANDIDATES)-1:0]                         i_win_ptr,
    input  logic       [          WIN_BINS-1:0]                         i_win_valid,
    input  logic       [          WIN_BINS-1:0][             CNT_W-1:0] i_win_h,
    input  logic       [          WIN_BINS-1:0][            RSUM_W-1:0] i_win_r,
    input  logic       [          WIN_BINS-1:0][              CF_W-1:0] i_win_c,
    // candidate list at channel end
    input  logic                                                        i_end_valid,
    input  logic                                                        i_end_bank,
    input  logic       [             CTX_W-1:0]                         i_end_ctx,
    input  logic       [            SLOT_W-1:0]                         i_end_slot,
    input  ch_flags_t                                                   i_end_flags,
    input  logic       [        CANDIDATES-1:0]                         i_end_list_valid,
    input  logic       [        CANDIDATES-1:0][            FILT_W-1:0] i_end_list_f,
    input  logic       [        CANDIDATES-1:0][            TBIN_W-1:0] i_end_list_bin,
    input  logic       [        CANDIDATES-1:0][ $clog2(BG_BLOCKS)-1:0] i_end_list_block,
    input  logic       [        CANDIDATES-1:0][$clog2(CANDIDATES)-1:0] i_end_list_ptr,
    input  logic       [TAP_W+$clog2(TAPS)-1:0]                         i_end_tapsum,
    // background of the channel
    input  bg_res_t                                                     i_bg,
    // local thresholds from the root of the lane
    output root_req_t                                                   o_root_req,
    input  root_res_t                                                   i_root_res,
    output logic       [LOCAL_REJECT_INC_W-1:0]                         o_reject_inc,
    output logic                                                        o_cand_valid,
    output echo_item_t                                                  o_cand,
    // window read by the merge
    input  logic                                                        i_win_read,
    input  win_ptr_t                                                    i_win_read_ptr,
    output echo_win_t                                                   o_win_data
);

  localparam int unsigned PTR_W = $clog2(CANDIDATES);
  localparam int unsigned BANKS_W = 2 * CANDIDATES;
  localparam int unsigned TAPSUM_W = TAP_W + $clog2(TAPS);
  localparam int unsigned LIMIT_W = FILT_W + 7;
  localparam int unsigned COUNT_W = $clog2(CANDIDATES + 1);
  localparam int unsigned LANE_ID_W = $clog2(PROC_LANES);
  localparam int unsigned BLOCK_W = $clog2(BG_BLOCKS);
  localparam int unsigned FEED_STAGES = 4;
  localparam logic [LANE_ID_W-1:0] LANE_ID = LANE_ID_W'(LANE);

  typedef enum logic [3:0] {
    POST_IDLE,
    POST_PAIR,
    POST_LOW,
    POST_THR,
    POST_PASS,
    POST_RANK,
    POST_EMIT,
    POST_ASK,
    POST_WAIT
  } post_state_e;

  // window store, one bank per channel parity, one array per field to keep each store small
  // a bank is written again only after the merge has forwarded the last echo of its previous
  // channel, because the merge returns the channel credit of the lane only then
  logic [WIN_BINS-1:0]             win_valid_r[BANKS_W];
  logic [WIN_BINS-1:0][ CNT_W-1:0] win_h_r    [BANKS_W];
  logic [WIN_BINS-1:0][RSUM_W-1:0] win_r_r    [BANKS_W];
  logic [WIN_BINS-1:0][  CF_W-1:0] win_c_r    [BANKS_W];

  always_ff @(posedge i_clk) begin
    if (i_win_write) begin
      win_valid_r[{i_win_bank, i_win_ptr}] <= i_win_valid;
      win_h_r[{i_win_bank, i_win_ptr}]     <= i_win_h;
      win_r_r[{i_win_bank, i_win_ptr}]     <= i_win_r;
      win_c_r[{i_win_bank, i_win_ptr}]     <= i_win_c;
    end
  end

  // read port, zero when idle
  always_comb begin
    o_win_data = '0;
    if (i_win_read) begin
      o_win_data.wvalid = win_valid_r[i_win_read_ptr];
      o_win_data.wh     = win_h_r[i_win_read_ptr];
      o_win_data.wr     = win_r_r[i_win_read_ptr];
      o_win_data.wc     = win_c_r[i_win_read_ptr];
    end
  end

  // post-processing buffer
  post_state_e                               state_r;
  logic                                      full_r;
  logic                                      bank_r;
  logic        [     CTX_W-1:0]              ctx_r;
  logic        [    SLOT_W-1:0]              slot_r;
  ch_flags_t                                 flags_r;
  logic        [CANDIDATES-1:0]              valid_r;
  logic        [CANDIDATES-1:0][ FILT_W-1:0] f_r;
  logic        [CANDIDATES-1:0][ TBIN_W-1:0] bin_r;
  logic        [CANDIDATES-1:0][BLOCK_W-1:0] block_r;
  logic                                      local_r;
  logic        [CANDIDATES-1:0][  PTR_W-1:0] ptr_r;
  logic                                      bg_have_r;
  logic        [     CTX_W-1:0]              bg_ctx_r;
  logic        [    SLOT_W-1:0]              bg_slot_r;
  logic        [    BSUM_W-1:0]              bg_bsum_r;
  logic        [     THR_W-1:0]              bg_thr_r;
  logic                                      bg_no_block_r;
  logic                                      done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else if (i_end_valid) begin
      full_r <= 1'b1;
    end else if (done) begin
      full_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_end_valid) begin
      bank_r  <= i_end_bank;
      ctx_r   <= i_end_ctx;
      slot_r  <= i_end_slot;
      flags_r <= i_end_flags;
      valid_r <= i_end_list_valid;
      f_r     <= i_end_list_f;
      bin_r   <= i_end_list_bin;
      block_r <= i_end_list_block;
      ptr_r   <= i_end_list_ptr;
    end
  end

  // a copy of LOCAL picks between the two compares of the pass, so that it drives only their
  // results and no wide compare waits for it
  (* keep *)logic local_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_r      <= 1'b0;
      local_pass_r <= 1'b0;
    end else if (i_end_valid) begin
      local_r      <= i_ctx[i_end_ctx].cfg.local_thr;
      local_pass_r <= i_ctx[i_end_ctx].cfg.local_thr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_have_r <= 1'b0;
    end else if (i_bg.valid) begin
      bg_have_r <= 1'b1;
    end else if (done) begin
      bg_have_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bg.valid) begin
      bg_ctx_r      <= i_bg.ctx;
      bg_slot_r     <= i_bg.slot;
      bg_bsum_r     <= i_bg.bsum;
      bg_thr_r      <= i_bg.thr;
      bg_no_block_r <= i_bg.no_block;
    end
  end

  // sequence
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned SLICES = (THR_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PAIRS = SLICES / 2;
  localparam int unsigned PART_W = SLICE_W + TAPSUM_W;
  localparam int unsigned PAIR_W = PART_W + SLICE_W;
  localparam int unsigned LOW_W = PAIR_W + 2 * SLICE_W;

  // one tap sum copy for each pair of product slices, kept apart from its twins for a low fanout
  (* keep *)logic      [         PAIRS-1:0][  TAPSUM_W-1:0] tapsum_r;
  logic      [SLICES*SLICE_W-1:0]                 thr_slices;
  logic      [        SLICES-1:0][    PART_W-1:0] part_r;
  logic      [         PAIRS-1:0][    PAIR_W-1:0] pair_r;
  logic      [         LOW_W-1:0]                 low_r;
  logic      [        PAIR_W-1:0]                 top_r;
  logic      [       LIMIT_W-1:0]                 limit_r;

  logic      [    CANDIDATES-1:0]                 pass_r;
  logic      [    CANDIDATES-1:0][CANDIDATES-1:0] before_r;
  logic      [       COUNT_W-1:0]                 pass_count;
  logic      [       COUNT_W-1:0]                 keep_r;
  logic      [    CANDIDATES-1:0][CAND_IDX_W-1:0] order;
  logic      [    CANDIDATES-1:0][CAND_IDX_W-1:0] order_r;
  logic      [    CAND_IDX_W-1:0]                 emit_r;
  logic                                           emit_last;
  logic      [    CAND_IDX_W-1:0]                 ask_r;
  logic      [   FEED_STAGES-1:0]                 feed_valid_r;
  logic      [   FEED_STAGES-1:0][CAND_IDX_W-1:0] feed_tag_r;
  logic                                           feed_last;
  root_res_t                                      answer_r;

  always_comb begin
    pass_count = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      pass_count = pass_count + COUNT_W'(pass_r[i]);
    end
  end

  // place in time order, the count of passing entries at an earlier bin
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      order[i] = '0;
      for (int j = 0; j < CANDIDATES; j++) begin
        if (j != i && pass_r[j] && before_r[j][i]) begin
          order[i] = order[i] + 1'b1;
        end
      end
    end
  end

  assign feed_last = feed_valid_r[FEED_STAGES-1]
      && feed_tag_r[FEED_STAGES-1] == CAND_IDX_W'(CANDIDATES - 1);
  assign emit_last = keep_r == '0 || COUNT_W'(emit_r) == keep_r - 1'b1;
  assign done = state_r == POST_EMIT && emit_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= POST_IDLE;
    end else begin
      case (state_r)
        POST_IDLE: begin
          if (full_r && bg_have_r) begin
            state_r <= local_r ? POST_ASK : POST_PAIR;
          end
        end
        POST_PAIR: state_r <= POST_LOW;
        POST_LOW:  state_r <= POST_THR;
        POST_THR:  state_r <= POST_PASS;
        POST_PASS: state_r <= POST_RANK;
        POST_RANK: state_r <= POST_EMIT;
        POST_EMIT: begin
          if (emit_last) begin
            state_r <= POST_IDLE;
          end
        end
        POST_ASK: begin
          if (ask_r == CAND_IDX_W'(CANDIDATES - 1)) begin
            state_r <= POST_WAIT;
          end
        end
        POST_WAIT: begin
          if (feed_last) begin
            state_r <= POST_PASS;
          end
        end
        default:   state_r <= POST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_end_valid) begin
      tapsum_r <= {PAIRS{i_end_tapsum}};
    end
  end

  // answers are registered at the port, because the valid bit selects the input of every slice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_r.valid <= 1'b0;
    end else begin
      answer_r.valid <= i_root_res.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    answer_r.tag <= i_root_res.tag;
    answer_r.thr <= i_root_res.thr;
  end

  // threshold times tap sum from slices of T, every cycle, as T and the tap sum hold still from
  // the cycle before POST_PAIR or POST_ASK until the buffer is released; an answer takes the
  // input in its own cycle only
  assign thr_slices = (SLICES * SLICE_W)'(answer_r.valid ? answer_r.thr : bg_thr_r);

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLICES; s++) begin
      part_r[s] <= PART_W'(thr_slices[s*SLICE_W+:SLICE_W]) * PART_W'(tapsum_r[s/2]);
    end
    for (int p = 0; p < PAIRS; p++) begin
      pair_r[p] <= PAIR_W'(part_r[2*p]) + (PAIR_W'(part_r[2*p+1]) << SLICE_W);
    end
    low_r   <= LOW_W'(pair_r[0]) + (LOW_W'(pair_r[1]) << (2 * SLICE_W));
    top_r   <= pair_r[2];
    limit_r <= LIMIT_W'(low_r) + (LIMIT_W'(top_r) << (4 * SLICE_W));
  end

  // level of each entry in the order of the requests: its block, the local sums of the block and
  // of its neighbours in the same run, the largest of them, and that against B
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] left_local;
  logic [BG_BLOCKS-1:0][BSUM_W-1:0] right_local;
  logic [BG_BLOCKS-1:0]             left_ok;
  logic [BG_BLOCKS-1:0]             right_ok;

  assign left_local  = {i_bg.blk_local[BG_BLOCKS-2:0], BSUM_W'(0)};
  assign right_local = {BSUM_W'(0), i_bg.blk_local[BG_BLOCKS-1:1]};
  assign left_ok     = {i_bg.blk_local_ok[BG_BLOCKS-2:0], 1'b0} & ~i_bg.blk_run;
  assign right_ok    = {1'b0, i_bg.blk_local_ok[BG_BLOCKS-1:1] & ~i_bg.blk_run[BG_BLOCKS-1:1]};

  always_ff @(posedge i_clk) begin
    if (state_r == POST_ASK) begin
      ask_r <= ask_r + 1'b1;
    end else begin
      ask_r <= '0;
    end
  end

  logic                  entry_req_r;
  logic [CAND_IDX_W-1:0] entry_tag_r;
  logic                  entry_valid_r;
  logic [   BLOCK_W-1:0] entry_block_r;
  logic                  select_req_r;
  logic [CAND_IDX_W-1:0] select_tag_r;
  logic                  select_own_have_r;
  logic                  select_left_have_r;
  logic                  select_right_have_r;
  logic [    BSUM_W-1:0] select_own_r;
  logic [    BSUM_W-1:0] select_left_r;
  logic [    BSUM_W-1:0] select_right_r;
  logic                  max_req_r;
  logic [CAND_IDX_W-1:0] max_tag_r;
  logic                  max_have_r;
  logic [    BSUM_W-1:0] max_local_r;
  logic                  own_over_left;
  logic                  own_over_right;
  logic                  right_over_left;
  logic                  take_own;
  logic                  take_right;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_req_r  <= 1'b0;
      select_req_r <= 1'b0;
      max_req_r    <= 1'b0;
    end else begin
      entry_req_r  <= state_r == POST_ASK;
      select_req_r <= entry_req_r;
      max_req_r    <= select_req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_tag_r   <= ask_r;
    entry_valid_r <= valid_r[ask_r];
    entry_block_r <= block_r[ask_r];
  end

  always_ff @(posedge i_clk) begin
    select_tag_r        <= entry_tag_r;
    select_own_have_r   <= entry_valid_r && i_bg.blk_local_ok[entry_block_r];
    select_left_have_r  <= entry_valid_r && left_ok[entry_block_r];
    select_right_have_r <= entry_valid_r && right_ok[entry_block_r];
    select_own_r        <= i_bg.blk_local[entry_block_r];
    select_left_r       <= left_local[entry_block_r];
    select_right_r      <= right_local[entry_block_r];
  end

  // the three compares run side by side, and ties give the same level whichever is taken
  always_comb begin
    own_over_left = select_own_r > select_left_r;
    own_over_right = select_own_r > select_right_r;
    right_over_left = select_right_r > select_left_r;
    take_own = select_own_have_r && (!select_left_have_r || own_over_left)
        && (!select_right_have_r || own_over_right);
    take_right = select_right_have_r && (!select_left_have_r || right_over_left)
        && (!select_own_have_r || !own_over_right);
  end

  always_ff @(posedge i_clk) begin
    max_tag_r  <= select_tag_r;
    max_have_r <= select_own_have_r || select_left_have_r || select_right_have_r;
    if (take_own) begin
      max_local_r <= select_own_r;
    end else if (take_right) begin
      max_local_r <= select_right_r;
    end else begin
      max_local_r <= select_left_r;
    end
  end

  // one root request per entry and cycle, tagged with its place in the list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_root_req.valid <= 1'b0;
    end else begin
      o_root_req.valid <= max_req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_root_req.tag   <= max_tag_r;
    o_root_req.level <= max_have_r && max_local_r > bg_bsum_r ? max_local_r : bg_bsum_r;
  end

  // the answers follow T through the product slices, and their tags alongside
  logic [   LIMIT_W-1:0]              limit_b_r;
  logic [CANDIDATES-1:0][LIMIT_W-1:0] limit_l_r;
  logic [CANDIDATES-1:0]              limit_have_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_valid_r <= '0;
    end else begin
      feed_valid_r <= {feed_valid_r[FEED_STAGES-2:0], answer_r.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    feed_tag_r <= {feed_tag_r[FEED_STAGES-2:0], answer_r.tag};
  end

  // the limit of T is taken in the last POST_ASK cycle, eight cycles after POST_IDLE fed T in and
  // long before the first answer takes the slices
  always_ff @(posedge i_clk) begin
    if (state_r == POST_ASK && ask_r == CAND_IDX_W'(CANDIDATES - 1)) begin
      limit_b_r <= limit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_have_r <= '0;
    end else if (state_r == POST_IDLE) begin
      limit_have_r <= '0;
    end else if (feed_valid_r[FEED_STAGES-1]) begin
      limit_have_r[feed_tag_r[FEED_STAGES-1]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (feed_valid_r[FEED_STAGES-1]) begin
      limit_l_r[feed_tag_r[FEED_STAGES-1]] <= limit_r;
    end
  end

  // entries that pass T, and rejects of the local threshold
  logic [        CANDIDATES-1:0]                  pass_b_r;
  logic [        CANDIDATES-1:0][CAND_RANK_W-1:0] rank;
  logic [        CANDIDATES-1:0][CAND_RANK_W-1:0] rank_r;
  logic [LOCAL_REJECT_INC_W-1:0]                  reject_count;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      rank[i] = '0;
      for (int j = 0; j < i; j++) begin
        rank[i] = rank[i] + CAND_RANK_W'(pass_r[j]);
      end
    end
    reject_count = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      reject_count = reject_count + LOCAL_REJECT_INC_W'(pass_b_r[i] && !pass_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reject_inc <= '0;
    end else if (state_r == POST_RANK && local_r) begin
      o_reject_inc <= reject_count;
    end else begin
      o_reject_inc <= '0;
    end
  end

  // the list is held in rank order, so the rank of a passing entry is the count of passing entries
  // before it, which is its place in the list while every entry is tested against T
  always_ff @(posedge i_clk) begin
    case (state_r)
      POST_PASS: begin
        for (int i = 0; i < CANDIDATES; i++) begin
          pass_b_r[i] <= valid_r[i] && LIMIT_W'({f_r[i], 6'b0}) >= limit_b_r;
          pass_r[i] <= valid_r[i] && (local_pass_r ? LIMIT_W'({f_r[i], 6'b0}) >= limit_l_r[i]
              : LIMIT_W'({f_r[i], 6'b0}) >= limit_r);
          before_r[i][i] <= 1'b0;
          for (int j = i + 1; j < CANDIDATES; j++) begin
            before_r[i][j] <= bin_r[i] < bin_r[j];
            before_r[j][i] <= !(bin_r[i] < bin_r[j]);
          end
        end
      end
      POST_RANK: begin
        keep_r  <= pass_count;
        order_r <= order;
        rank_r  <= rank;
        emit_r  <= '0;
      end
      POST_EMIT: begin
        emit_r <= emit_r + 1'b1;
      end
      default: begin
      end
    endcase
  end

  // entry of the current output place
  logic       [PTR_W-1:0] pick;
  echo_item_t             item;

  always_comb begin
    pick = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      pick = pick | (pass_r[i] && order_r[i] == emit_r ? PTR_W'(i) : '0);
    end

    item = '0;
    item.ctx = ctx_r;
    item.chan = CH_W'({slot_r, LANE_ID});
    item.last = emit_last;
    item.has_echo = keep_r != '0;
    item.idx = emit_r;
    item.flags = flags_r;
    item.flags.no_block = bg_no_block_r;
    item.bsum = bg_bsum_r;
    if (keep_r != '0) begin
      item.rank = rank_r[pick];
      item.pos = bin_r[pick];
      item.win.bank = bank_r;
      item.win.slot = ptr_r[pick];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cand_valid <= 1'b0;
    end else begin
      o_cand_valid <= state_r == POST_EMIT;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cand <= item;
  end

`ifndef SYNTHESIS
  a_read_other_bank :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_win_write && i_win_read |-> i_win_bank != i_win_read_ptr.bank);

  a_read_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_win_read));

  a_post_free_at_end :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_end_valid |-> !full_r);

  a_one_background :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_bg.valid |-> !bg_have_r);

  // the tap sum comes from the taps of the filter, which are those of the context
  logic [TAPSUM_W-1:0] ctx_tapsum;

  always_comb begin
    ctx_tapsum = '0;
    for (int k = 0; k < TAPS; k++) begin
      ctx_tapsum = ctx_tapsum + TAPSUM_W'(i_ctx[i_end_ctx].cfg.taps[k]);
    end
  end

  a_tapsum_of_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_end_valid |-> i_end_tapsum == ctx_tapsum);

  a_background_matches :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == POST_PAIR |-> bg_ctx_r == ctx_r && bg_slot_r == slot_r);

  // the capture keeps entries apart, so the merge at channel end has nothing to do
  for (genvar i = 0; i < CANDIDATES; i++) begin : g_apart
    for (genvar j = i + 1; j < CANDIDATES; j++) begin : g_pair
      a_entries_apart :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
          state_r == POST_PASS && valid_r[i] && valid_r[j]
              |-> (bin_r[i] > bin_r[j] ? bin_r[i] - bin_r[j] : bin_r[j] - bin_r[i])
                  > TBIN_W'(i_ctx[ctx_r].cfg.pulse_width));

      a_entries_sorted :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
          state_r == POST_PASS && valid_r[j] |-> valid_r[i] && (f_r[i] > f_r[j]
              || (f_r[i] == f_r[j] && bin_r[i] < bin_r[j])));
    end
  end

  a_pass_is_prefix :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == POST_RANK && !local_r |-> ((pass_r + 1'b1) & pass_r) == '0);

  // local threshold: requests and answers only in their own states, every answer in before the
  // pass, and T_e never below T
  a_local_set_of_channel :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == POST_ASK |-> i_bg.ctx == ctx_r && i_bg.slot == slot_r);

  a_local_set_steady :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) entry_req_r |-> $stable(
      {i_bg.blk_local, i_bg.blk_local_ok, i_bg.blk_run}
  ));

  // The disable condition reads the reset after the clock edge, so an attempt can start in the cycle
  // of a one-cycle reset and see the state from before it. Requests are expected only after a cycle
  // out of reset, and a request needs its four cycles from POST_ASK out of reset, so that a request
  // stage a one-cycle reset fails to clear is caught.
  logic [3:0] out_of_reset_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= {out_of_reset_r[2:0], i_rst_n === 1'b1};
  end

  a_request_in_ask :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_root_req.valid |-> out_of_reset_r == '1 && $past(
      state_r == POST_ASK && local_r, 4
  ));

  a_requests_in_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && state_r == POST_ASK && ask_r == '0 |-> ##4 o_root_req.valid && o_root_req.tag == '0);

  a_requests_consecutive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && o_root_req.valid && o_root_req.tag != '1
          |=> o_root_req.valid && o_root_req.tag == $past(
      o_root_req.tag
  ) + 1'b1);

  // the level of every entry formed at once from the held set, for the requests to match
  logic [CANDIDATES-1:0][BSUM_W-1:0] entry_level;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      entry_level[i] = bg_bsum_r;
      for (int d = -1; d <= 1; d++) begin
        int k;
        logic [BLOCK_W-1:0] upper;
        k = int'(block_r[i]) + d;
        upper = d < 0 ? block_r[i] : BLOCK_W'(k);
        if (valid_r[i] && k >= 0 && k < BG_BLOCKS && i_bg.blk_local_ok[k]
            && (d == 0 || !i_bg.blk_run[upper]) && i_bg.blk_local[k] > entry_level[i]) begin
          entry_level[i] = i_bg.blk_local[k];
        end
      end
    end
  end

  a_level_of_entry :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_root_req.valid |-> o_root_req.level == entry_level[o_root_req.tag]);

  a_answer_while_waiting :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_root_res.valid |-> state_r == POST_WAIT);

  a_answers_before_pass :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == POST_PASS && local_r |-> &limit_have_r);

  for (genvar i = 0; i < CANDIDATES; i++) begin : g_local
    a_local_limit_above :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        state_r == POST_PASS && local_r |-> limit_l_r[i] >= limit_b_r);
  end

  a_local_passes_global :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == POST_RANK && local_r |-> (pass_r & ~pass_b_r) == '0);

  a_level_not_below_b :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_root_req.valid |-> o_root_req.level >= bg_bsum_r);

  a_reject_in_emit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_reject_inc != '0 |-> state_r == POST_EMIT && local_r && !o_cand_valid);

  // every output place is held by exactly one passing entry
  logic [CANDIDATES-1:0] place_hit;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      place_hit[i] = pass_r[i] && order_r[i] == emit_r;
    end
  end

  a_one_entry_per_place :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      state_r == POST_EMIT && keep_r != '0 |-> $onehot(
      place_hit
  ));
`endif

endmodule
