module lrp_coinc_support
  import lrp_pkg::*;
#(
    localparam int SLOT_IDX_W = $clog2(COINC_SLOTS),
    localparam int ROW_W      = $clog2(RX_CHANNELS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // step issued: candidate of one rank, or the only step of a channel without candidates
    input  logic                            i_valid,
    input  logic                            i_first,
    input  logic                            i_last,
    input  logic                            i_empty,
    input  logic        [   SLOT_IDX_W-1:0] i_slot,
    input  logic        [        ROW_W-1:0] i_chan,
    // channel configuration, read with the first step; STRONG is applied as the items arrive
    /* verilator lint_off UNUSEDSIGNAL */
    input  coinc_cfg_t                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [              2:0] i_echoes,
    input  logic                            i_has_prev,
    // lists and channel marks loaded with the first step: this channel and the next of this
    // point, and the store row c + 1 of the previous point, which the store holds from the
    // cycle after
    input  coinc_list_t                     i_own_list,
    input  logic                            i_own_mark,
    input  coinc_list_t                     i_next_list,
    input  logic                            i_next_mark,
    input  coinc_list_t                     i_prev_list,
    input  logic                            i_prev_mark,
    input  logic                            i_prev_written,
    // candidate of the step
    input  logic        [COINC_RANGE_W-1:0] i_cand_rs,
    input  logic                            i_cand_valid,
    input  logic                            i_cand_strong,
    input  logic        [  CAND_RANK_W-1:0] i_cand_index,
    // decision of the step, in rank order
    output logic                            o_valid,
    output logic                            o_first,
    output logic                            o_last,
    output logic                            o_empty,
    output logic        [   SLOT_IDX_W-1:0] o_slot,
    output logic        [  CAND_RANK_W-1:0] o_index,
    output logic                            o_dropped,
    output logic        [    SUPPORT_W-1:0] o_support,
    output logic                            o_pass,
    output logic                            o_enable,
    output logic                            o_ecc,
    output logic                            o_remove,
    output logic        [              2:0] o_echoes
);

  localparam int LISTS = COINC_NEIGHBOURS;
  localparam int DIFF_W = COINC_RANGE_W + 1;
  localparam int W16_W = COINC_WIN_W + 4;
  localparam logic [ROW_W-1:0] LAST_CHAN = ROW_W'(RX_CHANNELS - 1);

  // neighbour lists
  localparam int L_LEFT = 0;
  localparam int L_RIGHT = 1;
  localparam int L_PREV = 2;
  localparam int L_PREV_LEFT = 3;
  localparam int L_PREV_RIGHT = 4;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // a list counts as support without a compare when it is enabled and absent
  typedef struct packed {
    logic [ROW_W-1:0]        chan;
    logic                    has_prev;
    logic [LISTS-1:0]        free;
    logic [LISTS-1:0]        compare;
    logic [COINC_NEED_W-1:0] need;
    logic [W16_W-1:0]        w16;
    logic                    enable;
    logic                    has_cand;
    logic                    remove;
    logic [2:0]              echoes;
  } chan_t;

  typedef struct packed {
    logic                   first;
    logic                   last;
    logic                   empty;
    logic [SLOT_IDX_W-1:0]  slot;
    logic [CAND_RANK_W-1:0] index;
    logic                   cand;
    logic                   strong_sig;
  } step_t;

  // channel configuration
  chan_t             chan_in;
  chan_t             chan_cur;
  chan_t             chan_r;
  logic  [LISTS-1:0] present;
  logic  [LISTS-1:0] enabled;

  always_comb begin
    present[L_LEFT]       = i_chan != '0;
    present[L_RIGHT]      = i_chan != LAST_CHAN;
    present[L_PREV]       = i_has_prev;
    present[L_PREV_LEFT]  = i_has_prev && i_chan != '0;
    present[L_PREV_RIGHT] = i_has_prev && i_chan != LAST_CHAN;
    enabled[L_LEFT]       = i_cfg.space;
    enabled[L_RIGHT]      = i_cfg.space;
    enabled[L_PREV]       = i_cfg.prev;
    enabled[L_PREV_LEFT]  = i_cfg.diag;
    enabled[L_PREV_RIGHT] = i_cfg.diag;

    chan_in.chan          = i_chan;
    chan_in.has_prev      = i_has_prev;
    chan_in.free          = enabled & ~present;
    chan_in.compare       = enabled & present;
    chan_in.need          = i_cfg.need;
    chan_in.w16           = {i_cfg.window, 4'b0000};
    chan_in.enable        = i_cfg.enable;
    chan_in.has_cand      = |i_own_list.valid;
    chan_in.remove        = i_cfg.enable && i_cfg.action == COINC_DROP;
    chan_in.echoes        = i_echoes;
  end

  assign chan_cur = i_first ? chan_in : chan_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      chan_r <= chan_cur;
    end
  end

  // window: lists of this point and of the previous one around the channel
  coinc_list_t cur_left_r;
  coinc_list_t cur_mid_r;
  coinc_list_t cur_right_r;
  coinc_list_t prev_left_r;
  coinc_list_t prev_mid_r;
  logic        prev_left_written_r;
  logic        prev_mid_written_r;
  logic        cur_left_mark_r;
  logic        cur_mid_mark_r;
  logic        cur_right_mark_r;
  logic        prev_left_mark_r;
  logic        prev_mid_mark_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      cur_left_r  <= cur_mid_r;
      cur_mid_r   <= i_own_list;
      cur_right_r <= i_next_list;
      prev_left_r <= prev_mid_r;
      prev_mid_r  <= i_prev_list;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_left_mark_r  <= 1'b0;
      cur_mid_mark_r   <= 1'b0;
      cur_right_mark_r <= 1'b0;
      prev_left_mark_r <= 1'b0;
      prev_mid_mark_r  <= 1'b0;
    end else if (i_valid && i_first) begin
      cur_left_mark_r  <= cur_mid_mark_r;
      cur_mid_mark_r   <= i_own_mark;
      cur_right_mark_r <= i_next_mark;
      prev_left_mark_r <= prev_mid_mark_r;
      prev_mid_mark_r  <= i_prev_mark;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_left_written_r <= 1'b0;
      prev_mid_written_r  <= 1'b0;
    end else if (i_valid && i_first) begin
      prev_left_written_r <= prev_mid_written_r;
      prev_mid_written_r  <= i_prev_written;
    end
  end

  // stage s: candidate against every neighbour; the range has one copy per list to keep its fanout
  // low, and the copies carry keep because synthesis would join equal registers again
  logic                                 s_valid_r;
  step_t                                s_step_r;
  chan_t                                s_chan_r;
  (* keep *)logic  [LISTS-1:0][COINC_RANGE_W-1:0] s_rs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else begin
      s_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s_step_r <= '{i_first, i_last, i_empty, i_slot, i_cand_index, i_cand_valid && !i_empty, i_cand_strong};
    s_chan_r <= chan_cur;
    s_rs_r   <= {LISTS{i_cand_rs}};
  end

  coinc_list_t [LISTS-1:0] lists;
  logic        [LISTS-1:0] marks;

  always_comb begin
    lists[L_LEFT]       = cur_left_r;
    lists[L_RIGHT]      = cur_right_r;
    lists[L_PREV]       = prev_mid_r;
    lists[L_PREV_LEFT]  = prev_left_r;
    lists[L_PREV_RIGHT] = i_prev_list;
    marks[L_LEFT]       = cur_left_mark_r;
    marks[L_RIGHT]      = cur_right_mark_r;
    marks[L_PREV]       = prev_mid_mark_r;
    marks[L_PREV_LEFT]  = prev_left_mark_r;
    marks[L_PREV_RIGHT] = i_prev_mark;
  end

  logic                              c_valid_r;
  step_t                             c_step_r;
  chan_t                             c_chan_r;
  diff_t [LISTS-1:0][CANDIDATES-1:0] c_diff_r;
  logic  [LISTS-1:0][CANDIDATES-1:0] c_near_valid_r;
  logic  [LISTS-1:0]                 c_mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_step_r <= s_step_r;
    c_chan_r <= s_chan_r;
    c_mark_r <= marks;
    for (int list = 0; list < LISTS; list++) begin
      for (int entry = 0; entry < CANDIDATES; entry++) begin
        c_diff_r[list][entry] <= $signed(
            {s_rs_r[list][COINC_RANGE_W-1], s_rs_r[list]}
        ) - $signed(
            {lists[list].rs[entry][COINC_RANGE_W-1], lists[list].rs[entry]}
        );
        c_near_valid_r[list][entry] <= lists[list].valid[entry];
      end
    end
  end

  // stage c: |d| <= 16 WINDOW as d <= 16 WINDOW and ~d < 16 WINDOW, so no negation is needed
  diff_t             window_signed;
  logic  [LISTS-1:0] near;
  logic              p_valid_r;
  step_t             p_step_r;
  // the channel number, the previous-point mark and the window are not used past stage c
  /* verilator lint_off UNUSEDSIGNAL */
  chan_t             p_chan_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [LISTS-1:0] p_hit_r;
  logic  [LISTS-1:0] p_mark_r;

  assign window_signed = $signed(DIFF_W'(c_chan_r.w16));

  always_comb begin
    for (int list = 0; list < LISTS; list++) begin
      near[list] = 1'b0;
      for (int entry = 0; entry < CANDIDATES; entry++) begin
        near[list] |= c_near_valid_r[list][entry] && c_diff_r[list][entry] <= window_signed &&
            ~c_diff_r[list][entry] < window_signed;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
    end else begin
      p_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p_step_r <= c_step_r;
    p_chan_r <= c_chan_r;
    p_hit_r  <= near;
    p_mark_r <= c_mark_r;
  end

  // stage p: support and pass
  logic [    LISTS-1:0] support_bits;
  logic [SUPPORT_W-1:0] support;
  logic                 pass;
  logic                 ecc;

  assign support_bits = p_chan_r.free | (p_chan_r.compare & (p_mark_r | p_hit_r));
  assign ecc          = p_chan_r.enable && p_chan_r.has_cand && (p_chan_r.compare & p_mark_r) != '0;

  always_comb begin
    support = '0;
    for (int list = 0; list < LISTS; list++) begin
      support += SUPPORT_W'(support_bits[list]);
    end
  end

  assign pass = support >= p_chan_r.need || p_step_r.strong_sig;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= p_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_first   <= p_step_r.first;
    o_last    <= p_step_r.last;
    o_empty   <= p_step_r.empty;
    o_slot    <= p_step_r.slot;
    o_index   <= p_step_r.index;
    o_dropped <= !p_step_r.cand;
    o_support <= p_chan_r.enable ? support : '0;
    o_pass    <= p_chan_r.enable && pass;
    o_enable  <= p_chan_r.enable;
    o_ecc     <= ecc;
    o_remove  <= p_chan_r.remove;
    o_echoes  <= p_chan_r.echoes;
  end

`ifndef SYNTHESIS
  // a point with a previous point reads only rows written since reset
  a_rows_written :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s_valid_r && s_step_r.first && s_chan_r.has_prev |-> prev_mid_written_r &&
      (s_chan_r.chan == '0 || prev_left_written_r) && (s_chan_r.chan == LAST_CHAN || i_prev_written));

  a_first_starts_channel :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid && !i_first |-> s_valid_r && !s_step_r.last);

  a_channel_ends :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) s_valid_r && !s_step_r.last |-> i_valid && !i_first);

  a_empty_one_step :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid && i_empty |-> i_first && i_last);

  a_step_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_valid, s_valid_r, c_valid_r, p_valid_r, o_valid}
  ));

  a_decision_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> !$isunknown(
      {o_first, o_last, o_empty, o_slot, o_index, o_dropped, o_support, o_pass}
  ));
`endif

endmodule
