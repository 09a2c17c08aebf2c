module lrp_coinc_buf
  import lrp_pkg::*;
#(
    localparam int SLOT_IDX_W = $clog2(COINC_SLOTS),
    localparam int COUNT_W    = $clog2(CANDIDATES + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  ctx_t        [     CONTEXTS-1:0] i_ctx,
    input  logic                            i_valid,
    input  cand_rec_t                       i_item,
    // reference marked, per context
    input  logic        [     CONTEXTS-1:0] i_point_ecc,
    // a channel is complete and readable
    output logic                            o_arrived,
    // lists of the channel being decided and of the channel after it
    input  logic        [   SLOT_IDX_W-1:0] i_own_slot,
    output coinc_list_t                     o_own_list,
    output logic        [      COUNT_W-1:0] o_own_count,
    output logic        [        CTX_W-1:0] o_own_ctx,
    output logic                            o_own_mark,
    input  logic        [   SLOT_IDX_W-1:0] i_next_slot,
    output coinc_list_t                     o_next_list,
    output logic                            o_next_mark,
    // candidate of rank i_cand_rank in the own slot
    input  logic        [  CAND_RANK_W-1:0] i_cand_rank,
    output logic        [COINC_RANGE_W-1:0] o_cand_rs,
    output logic                            o_cand_valid,
    output logic                            o_cand_strong,
    output logic        [  CAND_RANK_W-1:0] o_cand_index,
    // echo at a time index, with the fields of its channel
    input  logic        [   SLOT_IDX_W-1:0] i_out_slot,
    input  logic        [  CAND_RANK_W-1:0] i_out_index,
    output echo_rec_t                       o_out_rec,
    input  logic                            i_free
);

  localparam int INDEX_W = $clog2(CANDIDATES);
  localparam logic [CH_W-1:0] LAST_CHAN = CH_W'(RX_CHANNELS - 1);
  localparam logic signed [RANGE_W-1:0] RS_MAX = 2 ** (COINC_RANGE_W - 1) - 1;
  localparam logic signed [RANGE_W-1:0] RS_MIN = -(2 ** (COINC_RANGE_W - 1));

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [CH_W-1:0]   chan;
    rec_flags_t        flags;
    logic [BSUM_W-1:0] bsum;
    logic [7:0]        ref_missing;
    logic [7:0]        ref_double;
  } chan_info_t;

  typedef struct packed {
    logic [TIME_W-1:0]         time16;
    logic [SIG_W-1:0]          sig;
    logic [WIDTH_W-1:0]        width;
    logic signed [RANGE_W-1:0] range16;
  } echo_t;

  // input register
  logic      in_valid_r;
  cand_rec_t in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_r <= i_item;
  end

  // position of the item in its channel
  logic [     INDEX_W:0] index_r;
  logic                  in_first;
  logic [SLOT_IDX_W-1:0] in_slot;

  assign in_first = index_r == '0;
  assign in_slot  = in_r.chan[SLOT_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (in_valid_r) begin
      index_r <= in_r.last ? '0 : index_r + 1'b1;
    end
  end

  // range saturated to 22 bits, strong candidate
  logic                      in_cand;
  logic [ COINC_RANGE_W-1:0] in_rs;
  logic                      in_strong;
  logic [COINC_STRONG_W-1:0] in_strong_min;

  assign in_cand = in_r.has_echo && !in_r.dropped;
  assign in_strong_min = i_ctx[in_r.ctx].cfg.coinc.strong_min;

  always_comb begin
    if (in_r.range16 > RS_MAX) begin
      in_rs = COINC_RANGE_W'(RS_MAX);
    end else if (in_r.range16 < RS_MIN) begin
      in_rs = COINC_RANGE_W'(RS_MIN);
    end else begin
      in_rs = COINC_RANGE_W'(in_r.range16);
    end
  end

  assign in_strong = in_strong_min != '0 && in_r.sig >= SIG_W'(in_strong_min);

  // slots, one channel each; ranges, valid and strong bits by rank, echoes by time index
  chan_info_t [COINC_SLOTS-1:0]                                    info_r;
  logic       [COINC_SLOTS-1:0][   COUNT_W-1:0]                    count_r;
  echo_t      [COINC_SLOTS-1:0][CANDIDATES-1:0]                    echo_r;
  logic       [COINC_SLOTS-1:0][CANDIDATES-1:0][COINC_RANGE_W-1:0] rs_r;
  logic       [COINC_SLOTS-1:0][CANDIDATES-1:0]                    valid_r;
  logic       [COINC_SLOTS-1:0][CANDIDATES-1:0]                    strong_r;
  logic       [COINC_SLOTS-1:0][CANDIDATES-1:0][      INDEX_W-1:0] order_r;
  logic       [COINC_SLOTS-1:0]                                    busy_r;
  logic       [COINC_SLOTS-1:0]                                    mark_r;
  rec_flags_t                                                      in_flags;

  always_comb begin
    in_flags              = in_r.flags;
    in_flags.echo_dropped = 1'b0;
    in_flags.coinc_drop   = 1'b0;
    in_flags.hist_ecc     = in_r.flags.hist_ecc || i_point_ecc[in_r.ctx];
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      info_r[in_slot] <= '{in_r.ctx, in_r.chan, in_flags, in_r.bsum, in_r.ref_missing, in_r.ref_double};
      mark_r[in_slot] <= in_r.flags.hist_ecc;
      echo_r[in_slot][index_r[INDEX_W-1:0]] <= '{in_r.time16, in_r.sig, in_r.width, in_r.range16};
      rs_r[in_slot][in_r.rank] <= in_rs;
      strong_r[in_slot][in_r.rank] <= in_strong;
      order_r[in_slot][in_r.rank] <= index_r[INDEX_W-1:0];
    end
  end

  // the first item clears the valid bits of the ranks its channel lacks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= '0;
    end else if (in_valid_r) begin
      if (in_first) begin
        count_r[in_slot] <= COUNT_W'(in_r.has_echo);
        valid_r[in_slot] <= CANDIDATES'(in_cand) << in_r.rank;
      end else begin
        count_r[in_slot]            <= count_r[in_slot] + COUNT_W'(in_r.has_echo);
        valid_r[in_slot][in_r.rank] <= in_cand;
      end
    end
  end

  // a slot is busy from the first item of its channel until the last output item
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (i_free) begin
        busy_r[i_out_slot] <= 1'b0;
      end
      if (in_valid_r && in_first) begin
        busy_r[in_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arrived <= 1'b0;
    end else begin
      o_arrived <= in_valid_r && in_r.last;
    end
  end

  // read ports
  assign o_own_list    = '{valid_r[i_own_slot], rs_r[i_own_slot]};
  assign o_own_count   = count_r[i_own_slot];
  assign o_own_ctx     = info_r[i_own_slot].ctx;
  assign o_own_mark    = mark_r[i_own_slot];
  assign o_next_list   = '{valid_r[i_next_slot], rs_r[i_next_slot]};
  assign o_next_mark   = mark_r[i_next_slot];
  assign o_cand_rs     = rs_r[i_own_slot][i_cand_rank];
  assign o_cand_valid  = valid_r[i_own_slot][i_cand_rank];
  assign o_cand_strong = strong_r[i_own_slot][i_cand_rank];
  assign o_cand_index  = order_r[i_own_slot][i_cand_rank];

  chan_info_t out_info;
  echo_t      out_echo;

  assign out_info = info_r[i_out_slot];
  assign out_echo = echo_r[i_out_slot][i_out_index];

  always_comb begin
    o_out_rec             = '0;
    o_out_rec.ctx         = out_info.ctx;
    o_out_rec.chan        = out_info.chan;
    o_out_rec.flags       = out_info.flags;
    o_out_rec.bsum        = out_info.bsum;
    o_out_rec.ref_missing = out_info.ref_missing;
    o_out_rec.ref_double  = out_info.ref_double;
    o_out_rec.time16      = out_echo.time16;
    o_out_rec.sig         = out_echo.sig;
    o_out_rec.width       = out_echo.width;
    o_out_rec.range16     = out_echo.range16;
  end

`ifndef SYNTHESIS
  // input order: channels 0 to 63 in turn, one context per point, ranks 0 to n-1 once each
  logic [      CH_W-1:0] expect_chan_r;
  logic [     CTX_W-1:0] point_ctx_r;
  logic [CANDIDATES-1:0] ranks_r;
  logic [CANDIDATES-1:0] ranks_nxt;

  assign ranks_nxt = (in_first ? '0 : ranks_r) | (in_r.has_echo ? CANDIDATES'(1) << in_r.rank : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_chan_r <= '0;
      point_ctx_r   <= '0;
      ranks_r       <= '0;
    end else if (in_valid_r) begin
      ranks_r <= ranks_nxt;
      if (in_r.last) begin
        expect_chan_r <= in_r.chan == LAST_CHAN ? '0 : in_r.chan + 1'b1;
      end
      if (in_r.chan == '0) begin
        point_ctx_r <= in_r.ctx;
      end
    end
  end

  a_input_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_valid));

  a_item_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> !$isunknown(
      {i_item.ctx, i_item.chan, i_item.last, i_item.has_echo, i_item.dropped, i_item.rank}
  ));

  a_channel_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) in_valid_r |-> in_r.chan == expect_chan_r);

  a_point_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      in_valid_r && in_r.chan != '0 |-> in_r.ctx == point_ctx_r);

  a_eight_items :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) in_valid_r |-> index_r < (INDEX_W + 1)'(CANDIDATES));

  a_empty_item_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      in_valid_r && !in_r.has_echo |-> in_first && in_r.last);

  a_rank_once :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      in_valid_r && in_r.has_echo && !in_first |-> !ranks_r[in_r.rank]);

  a_ranks_complete :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      in_valid_r && in_r.last |-> (ranks_nxt & (ranks_nxt + 1'b1)) == '0);

  // the credits of the merge keep at most four channels in the unit
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) in_valid_r && in_first |-> !busy_r[in_slot]);

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_free |-> busy_r[i_out_slot]);
`endif

endmodule
