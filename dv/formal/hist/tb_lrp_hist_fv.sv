`timescale 1ns / 1ps

module tb_lrp_hist_fv;
  import lrp_pkg::*;

  localparam int FV_BANKS = 2;
  localparam int CYCLES = 60_000;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic [FV_BANKS-1:0][EV_LANES-1:0] push_valid;
  upd_t [FV_BANKS-1:0][EV_LANES-1:0] push;
  logic [FV_BANKS-1:0] check;
  logic [FV_BANKS-1:0] track_buf;
  logic [FV_BANKS-1:0][BIN_W-1:0] track_bin;
  bin_t [FV_BANKS-1:0] preset;

  lrp_hist_fv #(
      .FV_BANKS(FV_BANKS),
      .FV_BINS (16)
  ) u_fv (
      .i_clk       (clk),
      .i_push_valid(push_valid),
      .i_push      (push),
      .i_check     (check),
      .i_track_buf (track_buf),
      .i_track_bin (track_bin),
      .i_preset    (preset)
  );

  int checks;
  int saturated_checks;
  int busy_checks;
  int rate;

  initial begin
    checks = 0;
    saturated_checks = 0;
    busy_checks = 0;
    rate = 2;
    for (int k = 0; k < FV_BANKS; k++) begin
      track_buf[k]   = 1'($urandom);
      track_bin[k]   = BIN_W'($urandom_range(0, 15));
      preset[k].cnt  = CNT_W'($urandom_range(990, 1023));
      preset[k].rsum = RSUM_W'($urandom_range(0, 20000));
    end
    push_valid = '0;
    push = '0;
    check = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (u_fv.g_bank[0].check_d2_r) begin
        checks++;
        if (u_fv.g_bank[0].expect_r.cnt == '1) saturated_checks++;
        if (u_fv.g_bank[0].expect_r.cnt > 1 && u_fv.g_bank[0].expect_r.cnt != '1) busy_checks++;
      end
      if (u_fv.g_bank[1].check_d2_r) begin
        checks++;
        if (u_fv.g_bank[1].expect_r.cnt == '1) saturated_checks++;
        if (u_fv.g_bank[1].expect_r.cnt > 1 && u_fv.g_bank[1].expect_r.cnt != '1) busy_checks++;
      end
      if (cycle % 200 == 0) rate = $urandom_range(1, 100);
      for (int k = 0; k < FV_BANKS; k++) begin
        for (int lane = 0; lane < EV_LANES; lane++) begin
          push_valid[k][lane] = $urandom_range(0, 99) < rate;
          push[k][lane] = upd_t'({$urandom, $urandom});
          push[k][lane].fence = $urandom_range(0, 49) == 0;
          // the tracked bin and its sub-array neighbours often
          if ($urandom_range(0, 1) == 0) begin
            push[k][lane].buf_sel = track_buf[k];
            push[k][lane].bin = BIN_W'((int'(track_bin[k]) + 4 * $urandom_range(0, 1)) % 16);
          end
        end
        check[k] = $urandom_range(0, 19) == 0;
      end
    end

    $display(
        "read-back checks %0d (saturated %0d, other counts above 1 %0d), failed assertions %0d",
        checks, saturated_checks, busy_checks, u_fv.failures);
    $display("covers: saturated %0d, forwarded at distance 2/3/4 %0d/%0d/%0d, waited %0d",
             u_fv.covered[0], u_fv.covered[1], u_fv.covered[2], u_fv.covered[3], u_fv.covered[4]);
    if (u_fv.failures == 0 && checks > 0 && saturated_checks > 0 && busy_checks > 0 &&
        u_fv.covered[0] > 0 && u_fv.covered[1] > 0 && u_fv.covered[2] > 0 &&
        u_fv.covered[3] > 0 && u_fv.covered[4] > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("formal harness properties failed or did not run");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
