module lrp_pileup_mon
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input ctx_t      [CONTEXTS-1:0] i_ctx,
    input lane_bin_t                i_bin
);

  string lane_name;
  ctx_t ctx;
  int unsigned next_bin;
  bit in_order;
  lane_bin_t held[BINS];

  // one line per channel: lane, point, slot, SHOTS, MODE, PILEUP, in-order flag, then h c cf c_sat floor_hit of
  // every bin
  initial begin
    lane_name = $sformatf("%m");
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        next_bin = 0;
        in_order = 0;
      end else if (i_bin.pos.valid && lane_bins_fd != 0) begin
        if (i_bin.pos.bin == '0) begin
          ctx = i_ctx[i_bin.pos.ctx];
          next_bin = 0;
          in_order = 1;
        end
        if (i_bin.pos.bin != BIN_W'(next_bin)) in_order = 0;
        held[i_bin.pos.bin] = i_bin;
        next_bin++;
        if (i_bin.pos.bin == BIN_W'(BINS - 1)) begin
          $fwrite(lane_bins_fd, "lane %s %0d %0d %0d %0d %0d %0d", lane_name, ctx.point, i_bin.pos.slot,
                  ctx.cfg.shots, ctx.cfg.mode, ctx.cfg.pileup, in_order && next_bin == BINS);
          foreach (held[b])
          $fwrite(lane_bins_fd, " %0d %0d %0d %0d %0d", held[b].h, held[b].c, held[b].cf, held[b].c_sat,
                  held[b].floor_hit);
          $fwrite(lane_bins_fd, "\n");
          lane_bins_channels++;
          next_bin = 0;
          in_order = 0;
        end
      end
    end
  end

endmodule

bind lrp_pileup lrp_pileup_mon u_pileup_mon (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ctx  (i_ctx),
    .i_bin  (o_bin)
);
