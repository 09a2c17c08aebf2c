module lrp_merge
  import lrp_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [PROC_LANES-1:0] i_cand_valid,
    input  echo_item_t [PROC_LANES-1:0] i_cand,
    output logic       [PROC_LANES-1:0] o_win_read,
    output win_ptr_t   [PROC_LANES-1:0] o_win_read_ptr,
    input  echo_win_t  [PROC_LANES-1:0] i_win_data,
    input  logic                        i_slot_issue,
    output logic                        o_chan_credit,
    input  logic                        i_ref_valid,
    input  logic       [     CTX_W-1:0] i_ref_ctx,
    input  logic                        i_rec_pop,
    output logic                        o_valid,
    output echo_cand_t                  o_cand
);

  localparam int unsigned ITEM_W = $bits(echo_item_t);
  localparam int unsigned CHAN_CREDITS = 2;
  localparam int unsigned LANE_FIFO_DEPTH = CHAN_CREDITS * CANDIDATES;
  localparam int unsigned LEVEL_BITS = $clog2(LANE_FIFO_DEPTH) + 1;
  localparam int unsigned LANE_ID_W = $clog2(PROC_LANES);
  localparam int unsigned CHAN_CREDIT_W = $clog2(CHAN_CREDITS + 1);
  localparam int unsigned REC_CREDITS = 4;
  localparam int unsigned REC_CREDIT_W = $clog2(REC_CREDITS + 1);
  localparam logic [CH_W-1:0] LAST_CHANNEL = CH_W'(RX_CHANNELS - 1);

  // lrp_coinc holds one channel per record credit
  if (REC_CREDITS != COINC_SLOTS) begin : g_bad_credits
    $error("lrp_merge: REC_CREDITS must equal COINC_SLOTS");
  end

  // lane result fifos
  logic       [PROC_LANES-1:0]                 fifo_full;
  logic       [PROC_LANES-1:0]                 fifo_empty;
  logic       [PROC_LANES-1:0]                 fifo_pop;
  echo_item_t [PROC_LANES-1:0]                 fifo_head;

  // lint waiver: the channel credits bound the occupancy, the level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [PROC_LANES-1:0][LEVEL_BITS-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < PROC_LANES; lane++) begin : g_lane
    logic [ITEM_W-1:0] head_bits;

    lrp_fifo #(
        .WIDTH(ITEM_W),
        .DEPTH(LANE_FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_cand_valid[lane]),
        .i_data (i_cand[lane]),
        .o_full (fifo_full[lane]),
        .i_pop  (fifo_pop[lane]),
        .o_data (head_bits),
        .o_empty(fifo_empty[lane]),
        .o_level(fifo_level[lane])
    );

    assign fifo_head[lane] = echo_item_t'(head_bits);
  end

  // forwarding decision; the wide item select has its own copy of the lane to keep the fanout of
  // the decision low, and carries keep because synthesis would join the two copies again
  logic [   LANE_ID_W-1:0] lane_r;
  (* keep *)logic [   LANE_ID_W-1:0] item_lane_r;
  logic [  PROC_LANES-1:0] lane_onehot_r;
  logic [  PROC_LANES-1:0] lane_go;
  logic                    credit_ok;
  logic                    mid_r;
  logic [REC_CREDIT_W-1:0] rec_credit_r;
  logic [    CONTEXTS-1:0] ref_done_r;
  logic [       CTX_W-1:0] head_ctx;
  logic [        CH_W-1:0] head_chan;
  logic                    head_last;
  logic                    head_has_echo;
  logic                    forward;
  logic                    chan_done;
  logic                    chan_start;

  // Each lane's readiness is formed before the lane choice, so the pop of a FIFO
  // does not wait for the 8-to-1 choice of the head item.
  always_comb begin
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      lane_go[lane] = !fifo_empty[lane] && ref_done_r[fifo_head[lane].ctx];
    end
  end

  assign head_ctx = fifo_head[lane_r].ctx;
  assign head_chan = fifo_head[lane_r].chan;
  assign head_last = fifo_head[lane_r].last;
  assign head_has_echo = fifo_head[lane_r].has_echo;
  assign credit_ok = mid_r || rec_credit_r != '0;
  assign forward = |(lane_onehot_r & lane_go) && credit_ok;
  assign chan_done = forward && head_last;
  assign chan_start = forward && !mid_r;
  assign fifo_pop   = credit_ok ? lane_onehot_r & lane_go : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r        <= '0;
      item_lane_r   <= '0;
      lane_onehot_r <= PROC_LANES'(1);
      mid_r         <= 1'b0;
    end else if (forward) begin
      mid_r <= !head_last;
      if (head_last) begin
        lane_r        <= lane_r + 1'b1;
        item_lane_r   <= item_lane_r + 1'b1;
        lane_onehot_r <= {lane_onehot_r[PROC_LANES-2:0], lane_onehot_r[PROC_LANES-1]};
      end
    end
  end

  // record credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_credit_r <= REC_CREDIT_W'(REC_CREDITS);
    end else if (chan_start && !i_rec_pop) begin
      rec_credit_r <= rec_credit_r - 1'b1;
    end else if (!chan_start && i_rec_pop) begin
      rec_credit_r <= rec_credit_r + 1'b1;
    end
  end

  // reference results per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_done_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (i_ref_valid && i_ref_ctx == CTX_W'(c)) begin
          ref_done_r[c] <= 1'b1;
        end else if (chan_done && head_chan == LAST_CHANNEL && head_ctx == CTX_W'(c)) begin
          ref_done_r[c] <= 1'b0;
        end
      end
    end
  end

  // window read, one cycle after the forwarding decision
  logic                       read_valid_r;
  logic       [LANE_ID_W-1:0] read_lane_r;
  logic                       chan_left;

  // lint waiver: the window pointer of the item has gone to the lane a cycle before
  /* verilator lint_off UNUSEDSIGNAL */
  echo_item_t                 read_item_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      o_win_read   <= '0;
    end else begin
      read_valid_r <= forward;
      for (int lane = 0; lane < PROC_LANES; lane++) begin
        o_win_read[lane] <= forward && head_has_echo && lane_r == LANE_ID_W'(lane);
      end
    end
  end

  // loaded in every cycle and used only in the cycle after a forward, so the decision does not
  // enable them
  always_ff @(posedge i_clk) begin
    read_lane_r <= item_lane_r;
    read_item_r <= fifo_head[item_lane_r];
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      o_win_read_ptr[lane] <= fifo_head[lane].win;
    end
  end

  // the window store of a lane holds two channels, one per credit, so a bank is free again
  // once the last echo of its channel has left
  assign chan_left = read_valid_r && read_item_r.last;

  // channel credit per lane
  logic [PROC_LANES-1:0][CHAN_CREDIT_W-1:0] chan_credit_r;
  logic [PROC_LANES-1:0]                    lane_has_credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < PROC_LANES; lane++) begin
        chan_credit_r[lane] <= CHAN_CREDIT_W'(CHAN_CREDITS);
      end
    end else begin
      for (int lane = 0; lane < PROC_LANES; lane++) begin
        if (i_slot_issue && !(chan_left && read_lane_r == LANE_ID_W'(lane))) begin
          chan_credit_r[lane] <= chan_credit_r[lane] - 1'b1;
        end else if (!i_slot_issue && chan_left && read_lane_r == LANE_ID_W'(lane)) begin
          chan_credit_r[lane] <= chan_credit_r[lane] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < PROC_LANES; lane++) begin
      lane_has_credit[lane] = chan_credit_r[lane] != '0;
    end
  end

  assign o_chan_credit = &lane_has_credit;

  // output register
  echo_win_t window;

  assign window = i_win_data[read_lane_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      o_cand.ctx      <= read_item_r.ctx;
      o_cand.chan     <= read_item_r.chan;
      o_cand.last     <= read_item_r.last;
      o_cand.has_echo <= read_item_r.has_echo;
      o_cand.idx      <= read_item_r.idx;
      o_cand.rank     <= read_item_r.rank;
      o_cand.flags    <= read_item_r.flags;
      o_cand.bsum     <= read_item_r.bsum;
      o_cand.pos      <= read_item_r.pos;
      o_cand.wvalid   <= window.wvalid;
      o_cand.wh       <= window.wh;
      o_cand.wr       <= window.wr;
      o_cand.wc       <= window.wc;
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < PROC_LANES; lane++) begin : g_check
    a_fifo_no_overflow :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_cand_valid[lane] |-> !fifo_full[lane]);

    a_credit_in_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        chan_credit_r[lane] <= CHAN_CREDIT_W'(CHAN_CREDITS));

    a_items_of_own_lane :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        i_cand_valid[lane] |-> i_cand[lane].chan[LANE_ID_W-1:0] == LANE_ID_W'(lane));
  end

  a_issue_with_credit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_slot_issue |-> o_chan_credit);

  a_record_credit_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) rec_credit_r <= REC_CREDIT_W'(REC_CREDITS));

  a_no_pop_beyond_credit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rec_pop |-> rec_credit_r != REC_CREDIT_W'(REC_CREDITS) || chan_start);

  a_one_window_read :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(o_win_read));

  a_window_read_with_item :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_win_read != '0 |-> read_valid_r);

  a_forward_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(forward));

  a_lane_copies_equal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) item_lane_r == lane_r);

  a_lane_onehot :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) lane_onehot_r == PROC_LANES'(1) << lane_r);
`endif

endmodule
