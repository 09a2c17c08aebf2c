module lrp_coinc_cut
  import lrp_pkg::*;
#(
    localparam int SLOT_IDX_W = $clog2(COINC_SLOTS)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // decisions in rank order
    input  logic                              i_valid,
    input  logic                              i_first,
    input  logic                              i_last,
    input  logic                              i_empty,
    input  logic       [      SLOT_IDX_W-1:0] i_slot,
    input  logic       [     CAND_RANK_W-1:0] i_index,
    input  logic                              i_dropped,
    input  logic       [       SUPPORT_W-1:0] i_support,
    input  logic                              i_pass,
    input  logic                              i_enable,
    input  logic                              i_ecc,
    input  logic                              i_remove,
    input  logic       [                 2:0] i_echoes,
    // echo read from the item buffer
    output logic       [      SLOT_IDX_W-1:0] o_read_slot,
    output logic       [     CAND_RANK_W-1:0] o_read_index,
    input  echo_rec_t                         i_read_rec,
    output logic                              o_free,
    // record items
    output logic                              o_valid,
    output coinc_rec_t                        o_item,
    output logic       [COINC_DROP_INC_W-1:0] o_drop_inc
);

  localparam logic [CH_W-1:0] LAST_CHAN = CH_W'(RX_CHANNELS - 1);

  typedef logic [CANDIDATES-1:0][SUPPORT_W-1:0] supports_t;

  // result of a channel, kept in the slot of its channel until it is sent
  typedef struct packed {
    logic [CANDIDATES-1:0]       keep;
    supports_t                   support;
    logic [CANDIDATES-1:0]       pass;
    logic                        echo_dropped;
    logic                        coinc_drop;
    logic                        enable;
    logic                        hist_ecc;
    logic [COINC_DROP_INC_W-1:0] drops;
  } result_t;

  // echo cut: ranks in order, with k the slots used so far
  logic    [2:0] used_r;
  result_t       work_r;
  logic    [2:0] used;
  result_t       work;
  logic          reached;
  logic          removed;

  assign reached = (i_first ? 3'd0 : used_r) < i_echoes;
  assign removed = !i_empty && !i_dropped && i_remove && !i_pass;

  always_comb begin
    used = i_first ? 3'd0 : used_r;
    work = i_first ? '0 : work_r;
    work.enable = i_enable;
    work.hist_ecc = i_ecc;
    if (!i_empty) begin
      if (i_dropped) begin
        if (reached) begin
          work.echo_dropped = 1'b1;
          used = used + 1'b1;
        end
      end else if (removed) begin
        work.coinc_drop = 1'b1;
        work.drops = work.drops + 1'b1;
      end else if (reached) begin
        work.keep[i_index] = 1'b1;
        work.support[i_index] = i_support;
        work.pass[i_index] = i_pass;
        used = used + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      used_r <= used;
      work_r <= work;
    end
  end

  // results by slot
  result_t [COINC_SLOTS-1:0] result_r;
  logic    [COINC_SLOTS-1:0] decided_r;
  logic    [COINC_SLOTS-1:0] decided_nxt;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_last) begin
      result_r[i_slot] <= work;
    end
  end

  // output: the kept echoes of a channel in time order, or one item without echo
  logic    [ SLOT_IDX_W-1:0] out_slot_r;
  logic                      out_busy_r;
  logic    [ CANDIDATES-1:0] out_mask_r;
  logic    [ SLOT_IDX_W-1:0] out_slot_nxt;
  logic                      out_busy_nxt;
  logic    [ CANDIDATES-1:0] out_mask_nxt;
  result_t                   out_result;
  logic                      out_go;
  logic    [ CANDIDATES-1:0] out_mask;
  logic    [ CANDIDATES-1:0] out_lowest;
  logic    [ CANDIDATES-1:0] out_rest;
  logic                      out_last;
  logic    [CAND_RANK_W-1:0] out_index;

  assign out_result = result_r[out_slot_r];
  assign out_go     = out_busy_r || decided_r[out_slot_r];
  assign out_mask   = out_busy_r ? out_mask_r : out_result.keep;
  assign out_lowest = out_mask & (~out_mask + 1'b1);
  assign out_rest   = out_mask & ~out_lowest;
  assign out_last   = out_rest == '0;

  always_comb begin
    out_index = '0;
    for (int index = CANDIDATES - 1; index >= 0; index--) begin
      if (out_mask[index]) begin
        out_index = CAND_RANK_W'(index);
      end
    end
  end

  always_comb begin
    out_slot_nxt = out_slot_r;
    out_busy_nxt = out_busy_r;
    out_mask_nxt = out_mask_r;
    decided_nxt  = decided_r;
    if (out_go) begin
      if (out_last) begin
        out_busy_nxt = 1'b0;
        out_slot_nxt = out_slot_r + 1'b1;
        decided_nxt[out_slot_r] = 1'b0;
      end else begin
        out_busy_nxt = 1'b1;
        out_mask_nxt = out_rest;
      end
    end
    if (i_valid && i_last) begin
      decided_nxt[i_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_slot_r <= '0;
      out_busy_r <= 1'b0;
      out_mask_r <= '0;
      decided_r  <= '0;
    end else begin
      out_slot_r <= out_slot_nxt;
      out_busy_r <= out_busy_nxt;
      out_mask_r <= out_mask_nxt;
      decided_r  <= decided_nxt;
    end
  end

  // selected item, read from the item buffer in the next cycle
  logic                   sel_valid_r;
  logic [ SLOT_IDX_W-1:0] sel_slot_r;
  logic [CAND_RANK_W-1:0] sel_index_r;
  logic                   sel_last_r;
  logic                   sel_echo_r;
  logic                   sel_enable_r;
  logic [  SUPPORT_W-1:0] sel_support_r;
  logic                   sel_pass_r;
  logic                   sel_echo_dropped_r;
  logic                   sel_coinc_drop_r;
  logic                   sel_hist_ecc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      o_drop_inc  <= '0;
    end else begin
      sel_valid_r <= out_go;
      o_drop_inc  <= out_go && !out_busy_r ? out_result.drops : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_slot_r         <= out_slot_r;
    sel_index_r        <= out_index;
    sel_last_r         <= out_last;
    sel_echo_r         <= out_mask != '0;
    sel_enable_r       <= out_result.enable;
    sel_support_r      <= out_result.support[out_index];
    sel_pass_r         <= out_result.pass[out_index];
    sel_echo_dropped_r <= out_result.echo_dropped;
    sel_coinc_drop_r   <= out_result.coinc_drop;
    sel_hist_ecc_r     <= out_result.hist_ecc;
  end

  assign o_read_slot  = sel_slot_r;
  assign o_read_index = sel_index_r;
  assign o_free       = sel_valid_r && sel_last_r;

  // record item
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_item.rec                    <= i_read_rec;
    o_item.rec.last               <= sel_last_r;
    o_item.rec.has_echo           <= sel_echo_r;
    o_item.rec.flags.echo_dropped <= sel_echo_dropped_r;
    o_item.rec.flags.coinc_drop   <= sel_coinc_drop_r;
    o_item.rec.flags.hist_ecc     <= i_read_rec.flags.hist_ecc || sel_hist_ecc_r;
    if (!sel_echo_r) begin
      o_item.rec.time16  <= '0;
      o_item.rec.sig     <= '0;
      o_item.rec.width   <= '0;
      o_item.rec.range16 <= '0;
    end
    o_item.coinc_on <= sel_enable_r;
    o_item.support  <= sel_echo_r ? sel_support_r : '0;
    o_item.pass     <= sel_echo_r && sel_pass_r;
  end

`ifndef SYNTHESIS
  logic [CH_W-1:0] out_chan_r;
  logic            out_first_r;
  logic [     2:0] out_count_r;
  logic [     2:0] out_echoes_r;
  logic            drop_shown_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_chan_r   <= '0;
      out_first_r  <= 1'b1;
      out_count_r  <= '0;
      drop_shown_r <= 1'b0;
    end else begin
      drop_shown_r <= o_drop_inc != '0;
      if (o_valid) begin
        out_first_r <= o_item.rec.last;
        out_count_r <= o_item.rec.last ? '0 : out_count_r + 1'b1;
        if (o_item.rec.last) begin
          out_chan_r <= o_item.rec.chan == LAST_CHAN ? '0 : out_chan_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      out_echoes_r <= i_echoes;
    end
  end

  a_no_output_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && o_drop_inc == '0);

  a_output_channel_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> o_item.rec.chan == out_chan_r);

  a_output_echoes :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_valid |-> out_count_r < 3'(MAX_ECHOES) && (o_item.rec.has_echo || (out_first_r && o_item.rec.last)));

  a_drops_before_channel :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) drop_shown_r |-> o_valid && out_first_r);

  a_decided_once :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid && i_last |-> !decided_r[i_slot]);

  a_kept_within_echoes :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid && i_last |-> $countones(
      work.keep
  ) <= int'(i_echoes));

  a_ecc_enabled :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid && i_ecc |-> i_enable);

  a_echoes_steady :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid && !i_first |-> i_echoes == out_echoes_r);

  a_output_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({o_valid, o_drop_inc}));

  a_item_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> !$isunknown(
      {o_item.rec.chan, o_item.rec.last, o_item.rec.has_echo, o_item.support, o_item.pass}
  ));
`endif

endmodule
