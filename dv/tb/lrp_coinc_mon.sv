module lrp_coinc_mon
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_valid,
    input cand_rec_t i_item
);

  // Points are numbered in the order in which their channel 63 ends, from the opening of the file, because the
  // port carries a context and not a point number. A reset is written as a line of its own.
  int unsigned point_index;
  bit in_reset;

  initial begin
    point_index = 0;
    in_reset = 0;
    forever begin
      @(posedge i_clk);
      if (i_rst_n !== 1'b1) begin
        if (!in_reset && coinc_cands_fd != 0) $fwrite(coinc_cands_fd, "reset\n");
        in_reset = 1;
      end else begin
        in_reset = 0;
        if (i_valid === 1'b1 && coinc_cands_fd != 0) begin
          $fwrite(coinc_cands_fd, "cand %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", point_index, i_item.ctx, i_item.chan,
                  i_item.has_echo, i_item.rank, i_item.dropped, $signed(i_item.range16), i_item.sig, i_item.time16);
          coinc_cands_items++;
          if (i_item.chan == CH_W'(RX_CHANNELS - 1) && i_item.last) point_index++;
        end
      end
    end
  end

endmodule

bind lrp_coinc lrp_coinc_mon u_coinc_mon (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_item (i_item)
);
