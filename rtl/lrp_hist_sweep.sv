module lrp_hist_sweep
  import lrp_pkg::*;
#(
    parameter int SLOTS_P = SLOTS,
    parameter int BINS_P  = BINS
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic                i_buf,
    input  logic   [ CTX_W-1:0] i_ctx,
    input  logic                i_dump,
    input  logic                i_chan_credit,
    input  logic                i_dump_ok,
    output logic                o_read,
    output logic                o_read_ref,
    output logic                o_buf,
    output logic   [SLOT_W-1:0] o_slot,
    output logic   [ BIN_W-1:0] o_bin,
    output logic                o_slot_issue,
    output logic                o_busy,
    output logic                o_done,
    output sweep_t              o_sweep
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS_P - 1);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS_P - 1);

  // sweep position
  logic              busy_r;
  logic              active_r;
  logic              buf_r;
  logic [ CTX_W-1:0] ctx_r;
  logic              dump_r;
  logic [SLOT_W-1:0] slot_r;
  logic [ BIN_W-1:0] bin_r;
  logic              allowed;
  logic              last_bin;

  assign allowed  = active_r && (bin_r != '0 || i_chan_credit) && (!dump_r || i_dump_ok);
  assign last_bin = slot_r == LAST_SLOT && bin_r == LAST_BIN;

  // slot issue stage and the two stages behind it
  logic                read_r;
  logic   [SLOT_W-1:0] read_slot_r;
  logic   [ BIN_W-1:0] read_bin_r;
  logic                d1_valid_r;
  logic   [SLOT_W-1:0] d1_slot_r;
  logic   [ BIN_W-1:0] d1_bin_r;
  logic                d2_valid_r;
  logic   [SLOT_W-1:0] d2_slot_r;
  logic   [ BIN_W-1:0] d2_bin_r;
  logic                d2_last;
  sweep_t              sweep_r;

  assign d2_last = d2_valid_r && d2_slot_r == LAST_SLOT && d2_bin_r == LAST_BIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      active_r <= 1'b0;
      buf_r    <= 1'b0;
      ctx_r    <= '0;
      dump_r   <= 1'b0;
      slot_r   <= '0;
      bin_r    <= '0;
    end else if (i_start && !busy_r) begin
      busy_r   <= 1'b1;
      active_r <= 1'b1;
      buf_r    <= i_buf;
      ctx_r    <= i_ctx;
      dump_r   <= i_dump;
      slot_r   <= '0;
      bin_r    <= '0;
    end else begin
      if (d2_last) begin
        busy_r <= 1'b0;
      end
      if (allowed) begin
        if (last_bin) begin
          active_r <= 1'b0;
        end
        if (bin_r == LAST_BIN) begin
          bin_r  <= '0;
          slot_r <= slot_r + 1'b1;
        end else begin
          bin_r <= bin_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r     <= 1'b0;
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
      sweep_r    <= '0;
    end else begin
      read_r     <= allowed;
      d1_valid_r <= read_r;
      d2_valid_r <= d1_valid_r;
      sweep_r    <= '0;
      if (d2_valid_r) begin
        sweep_r.valid <= 1'b1;
        sweep_r.ctx   <= ctx_r;
        sweep_r.slot  <= d2_slot_r;
        sweep_r.bin   <= d2_bin_r;
        sweep_r.first <= d2_bin_r == '0;
        sweep_r.last  <= d2_bin_r == LAST_BIN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    read_slot_r <= slot_r;
    read_bin_r  <= bin_r;
    d1_slot_r   <= read_slot_r;
    d1_bin_r    <= read_bin_r;
    d2_slot_r   <= d1_slot_r;
    d2_bin_r    <= d1_bin_r;
  end

  // The read is issued in the decision cycle, a cycle ahead of the slot issue, so that the decode
  // stage of the sub-arrays keeps the bin on o_sweep four cycles after the decision.
  assign o_read       = allowed;
  assign o_read_ref   = allowed && slot_r == '0;
  assign o_buf        = buf_r;
  assign o_slot       = slot_r;
  assign o_bin        = bin_r;
  assign o_slot_issue = read_r && read_bin_r == '0;
  assign o_busy       = busy_r;
  assign o_done       = d2_last;
  assign o_sweep      = sweep_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_start |-> !busy_r);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_start, active_r, allowed, read_r}
  ));

  a_issue_only_while_busy :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) read_r |-> busy_r);

  a_read_while_active :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) allowed |-> busy_r && !i_start);

  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) d2_last |-> busy_r && !active_r);
`endif

endmodule
