package lrp_win_owner_pkg;
  import lrp_pkg::*;

  // figures of every lane, filled in as each monitor finishes
  int lane_rewrites[PROC_LANES];
  int lane_closest [PROC_LANES];
  int lane_at_bound[PROC_LANES];
  int lanes_reported;
endpackage

module lrp_win_owner_mon
  import lrp_pkg::*;
  import lrp_win_owner_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_win_write,
    input logic       i_win_bank,
    input logic       i_cand_valid,
    input echo_item_t i_cand,
    input logic       i_win_read,
    input win_ptr_t   i_win_read_ptr
);

  // The read that frees a bank returns the channel credit, which the sweep sees a cycle later.
  // Its next slot leaves the sweep 4 cycles after that, lrp_pileup adds 36, and bin 0 of the
  // channel reaches the capture stage of lrp_peak 13 steps after it enters, so a write can follow
  // the release by 54 cycles at the earliest.
  localparam int CREDIT_BOUND = 1 + 4 + 36 + 13;

  // entries held by the merge
  // An item without an echo has no window, so it holds no entry.
  logic [1:0][CANDIDATES-1:0] held_r;
  logic [1:0][CANDIDATES-1:0] held_nxt;
  logic                       push;
  logic                       read;
  logic                       write;

  assign push  = i_cand_valid === 1'b1 && i_cand.has_echo === 1'b1;
  assign read  = i_win_read === 1'b1;
  assign write = i_win_write === 1'b1;

  always_comb begin
    held_nxt = held_r;
    if (push) held_nxt[i_cand.win.bank][i_cand.win.slot] = 1'b1;
    if (read) held_nxt[i_win_read_ptr.bank][i_win_read_ptr.slot] = 1'b0;
  end

  // release of a bank and the next write into it
  longint unsigned       cycle_r;
  longint unsigned       release_r[2];
  logic            [1:0] freed_r;
  longint unsigned       distance;
  logic                  rewrite;

  assign distance = cycle_r - release_r[i_win_bank];
  assign rewrite  = write && freed_r[i_win_bank];

  always_ff @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      cycle_r <= 0;
      held_r  <= '0;
      freed_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1;
      held_r  <= held_nxt;
      if (read && held_r[i_win_read_ptr.bank] != '0 && held_nxt[i_win_read_ptr.bank] == '0) begin
        freed_r[i_win_read_ptr.bank]   <= 1'b1;
        release_r[i_win_read_ptr.bank] <= cycle_r;
      end
      if (rewrite) freed_r[i_win_bank] <= 1'b0;
    end
  end

  // closest write of the lane, kept across resets
  // Checks start with the first reset, because a random start state is not cleared before it.
  bit armed;
  int rewrites;
  int closest;
  int at_bound;

  initial begin
    armed    = 1'b0;
    rewrites = 0;
    closest  = 0;
    at_bound = 0;
    forever begin
      @(posedge i_clk);
      if (i_rst_n !== 1'b1) armed = 1'b1;
      else if (armed && rewrite) begin
        if (rewrites == 0 || distance < longint'(closest)) closest = int'(distance);
        if (distance == longint'(CREDIT_BOUND)) at_bound++;
        rewrites++;
      end
    end
  end

  // the last monitor to finish prints the line for all lanes
  final begin
    string lanes;
    int    best;
    int    total;
    lane_rewrites[LANE] = rewrites;
    lane_closest[LANE]  = closest;
    lane_at_bound[LANE] = at_bound;
    lanes_reported++;
    if (lanes_reported == PROC_LANES) begin
      best  = -1;
      total = 0;
      foreach (lane_closest[lane]) begin
        if (lane_rewrites[lane] == 0) begin
          lanes = {lanes, " -"};
        end else begin
          lanes = {lanes, $sformatf(" %0d", lane_closest[lane])};
          if (best < 0 || lane_closest[lane] < best) best = lane_closest[lane];
        end
        total += lane_at_bound[lane];
      end
      if (best < 0) $display("window store: closest write none, no bank was written again after its release");
      else
        $display("window store: closest write %0d cycles after release, %0d at the credit bound of %0d, per lane%s",
                 best, total, CREDIT_BOUND, lanes);
    end
  end

  a_write_to_free_bank :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || !armed)
      write |-> held_r[i_win_bank] == '0 && !(push && i_cand.win.bank == i_win_bank))
  else $error("lane %0d: window write into bank %0d while the merge holds its entries %b", LANE,
              $sampled(i_win_bank), $sampled(held_r[i_win_bank]));

  a_read_of_held_entry :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || !armed)
      read |-> held_r[i_win_read_ptr.bank][i_win_read_ptr.slot])
  else $error("lane %0d: window read of entry %p, which holds no item", LANE, $sampled(i_win_read_ptr));

  a_entry_handed_once :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || !armed)
      push |-> !held_r[i_cand.win.bank][i_cand.win.slot])
  else $error("lane %0d: item handed over for entry %p, which is still held", LANE, $sampled(i_cand.win));

endmodule

bind lrp_peak_post lrp_win_owner_mon #(
    .LANE(LANE)
) u_win_owner_mon (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_win_write   (i_win_write),
    .i_win_bank    (i_win_bank),
    .i_cand_valid  (o_cand_valid),
    .i_cand        (o_cand),
    .i_win_read    (i_win_read),
    .i_win_read_ptr(i_win_read_ptr)
);
