module lrp_coinc
  import lrp_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  ctx_t       [        CONTEXTS-1:0] i_ctx,
    input  logic                              i_valid,
    input  cand_rec_t                         i_item,
    input  logic                              i_ref_valid,
    input  logic       [           CTX_W-1:0] i_ref_ctx,
    input  logic                              i_ref_ecc,
    output logic                              o_valid,
    output coinc_rec_t                        o_item,
    output logic       [COINC_DROP_INC_W-1:0] o_drop_inc
);

  localparam int SLOT_IDX_W = $clog2(COINC_SLOTS);
  localparam int COUNT_W = $clog2(CANDIDATES + 1);
  localparam int ROW_W = $clog2(RX_CHANNELS);
  localparam int PENDING_W = $clog2(COINC_SLOTS + 1);
  localparam logic [ROW_W-1:0] LAST_CHAN = ROW_W'(RX_CHANNELS - 1);

  // marked reference channel of the point in each context, in place before the point's first item
  logic [CONTEXTS-1:0] point_ecc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_ecc_r <= '0;
    end else if (i_ref_valid) begin
      point_ecc_r[i_ref_ctx] <= i_ref_ecc;
    end
  end

  // item buffer
  logic                            arrived;
  logic        [   SLOT_IDX_W-1:0] own_slot;
  logic        [   SLOT_IDX_W-1:0] next_slot;
  coinc_list_t                     own_list;
  coinc_list_t                     next_list;
  logic        [      COUNT_W-1:0] own_count;
  logic        [        CTX_W-1:0] own_ctx;
  logic                            own_mark;
  logic                            next_mark;
  logic        [  CAND_RANK_W-1:0] step;
  logic        [COINC_RANGE_W-1:0] cand_rs;
  logic                            cand_valid;
  logic                            cand_strong;
  logic        [  CAND_RANK_W-1:0] cand_index;
  logic        [   SLOT_IDX_W-1:0] read_slot;
  logic        [  CAND_RANK_W-1:0] read_index;
  echo_rec_t                       read_rec;
  logic                            free;

  lrp_coinc_buf u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (i_ctx),
      .i_valid      (i_valid),
      .i_item       (i_item),
      .i_point_ecc  (point_ecc_r),
      .o_arrived    (arrived),
      .i_own_slot   (own_slot),
      .o_own_list   (own_list),
      .o_own_count  (own_count),
      .o_own_ctx    (own_ctx),
      .o_own_mark   (own_mark),
      .i_next_slot  (next_slot),
      .o_next_list  (next_list),
      .o_next_mark  (next_mark),
      .i_cand_rank  (step),
      .o_cand_rs    (cand_rs),
      .o_cand_valid (cand_valid),
      .o_cand_strong(cand_strong),
      .o_cand_index (cand_index),
      .i_out_slot   (read_slot),
      .i_out_index  (read_index),
      .o_out_rec    (read_rec),
      .i_free       (free)
  );

  // steps: channel c starts once channel c + 1 is complete, channel 63 once it is complete itself,
  // and takes one step per candidate in rank order
  logic [      ROW_W-1:0] chan_r;
  logic [CAND_RANK_W-1:0] step_r;
  logic                   in_chan_r;
  logic [  PENDING_W-1:0] pending_r;
  logic                   prev_absent_r;
  logic                   ready;
  logic                   issue;
  logic                   first;
  logic                   last;
  logic                   empty;
  logic [CAND_RANK_W-1:0] last_step;

  assign own_slot  = chan_r[SLOT_IDX_W-1:0];
  assign next_slot = own_slot + 1'b1;
  assign step      = in_chan_r ? step_r : '0;
  assign empty     = own_count == '0;
  assign last_step = empty ? '0 : CAND_RANK_W'(own_count - 1'b1);
  assign ready     = pending_r >= PENDING_W'(2) || (pending_r != '0 && chan_r == LAST_CHAN);
  assign issue     = in_chan_r || ready;
  assign first     = !in_chan_r;
  assign last      = step == last_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_r    <= '0;
      step_r    <= '0;
      in_chan_r <= 1'b0;
      pending_r <= '0;
    end else begin
      if (issue) begin
        if (last) begin
          chan_r    <= chan_r + 1'b1;
          in_chan_r <= 1'b0;
        end else begin
          step_r    <= step + 1'b1;
          in_chan_r <= 1'b1;
        end
      end
      pending_r <= pending_r + PENDING_W'(arrived) - PENDING_W'(issue && first);
    end
  end

  // the next point has no previous point after a ZOOM_SHORT point, nor after a reset
  logic       start;
  coinc_cfg_t cfg;
  logic       has_prev;

  assign start    = issue && first;
  assign cfg      = i_ctx[own_ctx].cfg.coinc;
  assign has_prev = !i_ctx[own_ctx].run_first && !prev_absent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_absent_r <= 1'b1;
    end else if (start && chan_r == LAST_CHAN) begin
      prev_absent_r <= i_ctx[own_ctx].zoom_short;
    end
  end

  // point store: row c + 1 of the previous point is read and row c written with this point
  // when channel c starts, the rows c - 1 and c having been read before
  coinc_list_t prev_list;
  logic        prev_mark;
  logic        prev_written;

  lrp_coinc_store u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (start),
      .i_write_row   (chan_r),
      .i_write_list  (own_list),
      .i_write_mark  (own_mark),
      .i_read        (start),
      .i_read_row    (chan_r + 1'b1),
      .o_read_list   (prev_list),
      .o_read_mark   (prev_mark),
      .o_read_written(prev_written)
  );

  // support and pass
  logic                   dec_valid;
  logic                   dec_first;
  logic                   dec_last;
  logic                   dec_empty;
  logic [ SLOT_IDX_W-1:0] dec_slot;
  logic [CAND_RANK_W-1:0] dec_index;
  logic                   dec_dropped;
  logic [  SUPPORT_W-1:0] dec_support;
  logic                   dec_pass;
  logic                   dec_enable;
  logic                   dec_ecc;
  logic                   dec_remove;
  logic [            2:0] dec_echoes;

  lrp_coinc_support u_support (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (issue),
      .i_first       (first),
      .i_last        (last),
      .i_empty       (empty),
      .i_slot        (own_slot),
      .i_chan        (chan_r),
      .i_cfg         (cfg),
      .i_echoes      (i_ctx[own_ctx].cfg.echoes),
      .i_has_prev    (has_prev),
      .i_own_list    (own_list),
      .i_own_mark    (own_mark),
      .i_next_list   (next_list),
      .i_next_mark   (next_mark),
      .i_prev_list   (prev_list),
      .i_prev_mark   (prev_mark),
      .i_prev_written(prev_written),
      .i_cand_rs     (cand_rs),
      .i_cand_valid  (cand_valid),
      .i_cand_strong (cand_strong),
      .i_cand_index  (cand_index),
      .o_valid       (dec_valid),
      .o_first       (dec_first),
      .o_last        (dec_last),
      .o_empty       (dec_empty),
      .o_slot        (dec_slot),
      .o_index       (dec_index),
      .o_dropped     (dec_dropped),
      .o_support     (dec_support),
      .o_pass        (dec_pass),
      .o_enable      (dec_enable),
      .o_ecc         (dec_ecc),
      .o_remove      (dec_remove),
      .o_echoes      (dec_echoes)
  );

  // echo cut and record items
  lrp_coinc_cut u_cut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (dec_valid),
      .i_first     (dec_first),
      .i_last      (dec_last),
      .i_empty     (dec_empty),
      .i_slot      (dec_slot),
      .i_index     (dec_index),
      .i_dropped   (dec_dropped),
      .i_support   (dec_support),
      .i_pass      (dec_pass),
      .i_enable    (dec_enable),
      .i_ecc       (dec_ecc),
      .i_remove    (dec_remove),
      .i_echoes    (dec_echoes),
      .o_read_slot (read_slot),
      .o_read_index(read_index),
      .i_read_rec  (read_rec),
      .o_free      (free),
      .o_valid     (o_valid),
      .o_item      (o_item),
      .o_drop_inc  (o_drop_inc)
  );

`ifndef SYNTHESIS
  // the last record of a point leaves within 64 cycles of the last item of channel 63
  localparam int POINT_END_LIMIT = 64;

  logic       end_wait_r;
  logic [6:0] end_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_wait_r   <= 1'b0;
      end_cycles_r <= '0;
    end else begin
      if (i_valid && i_item.last && i_item.chan == CH_W'(LAST_CHAN)) begin
        end_wait_r   <= 1'b1;
        end_cycles_r <= '0;
      end else if (o_valid && o_item.rec.last && o_item.rec.chan == CH_W'(LAST_CHAN)) begin
        end_wait_r <= 1'b0;
      end else if (end_wait_r && end_cycles_r != '1) begin
        end_cycles_r <= end_cycles_r + 1'b1;
      end
    end
  end

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) pending_r <= PENDING_W'(COINC_SLOTS));

  a_point_end_in_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) end_wait_r |-> end_cycles_r < 7'(POINT_END_LIMIT));

  a_ref_valid_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_ref_valid));

  a_ref_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_ref_valid |-> !$isunknown(
      {i_ref_ctx, i_ref_ecc}
  ));

  a_issue_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({issue, last, pending_r}));

  a_issue_context_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) start |-> !$isunknown(
      {cfg, has_prev, i_ctx[own_ctx].cfg.echoes}
  ));
`endif

endmodule
