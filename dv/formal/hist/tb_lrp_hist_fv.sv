`timescale 1ns / 1ps

module tb_lrp_hist_fv;
  import lrp_pkg::*;

  localparam int FV_BANKS = 2;
  localparam int FV_BINS = 16;
  localparam int CYCLES = 60_000;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic [EV_LANES-1:0] event_valid;
  logic [EV_LANES-1:0][BANK_W-1:0] event_chan;
  logic [EV_LANES-1:0][BIN_W-1:0] event_bin;
  logic [EV_LANES-1:0][RES_W-1:0] event_res;
  logic event_buf;
  logic fence;
  logic fence_buf;
  logic check;
  logic track_buf;
  logic [BIN_W-1:0] track_bin;
  bin_t [FV_BANKS-1:0] preset;

  lrp_hist_fv #(
      .FV_BANKS(FV_BANKS),
      .FV_BINS (FV_BINS)
  ) u_fv (
      .i_clk        (clk),
      .i_event_valid(event_valid),
      .i_event_chan (event_chan),
      .i_event_bin  (event_bin),
      .i_event_res  (event_res),
      .i_event_buf  (event_buf),
      .i_fence      (fence),
      .i_fence_buf  (fence_buf),
      .i_check      (check),
      .i_track_buf  (track_buf),
      .i_track_bin  (track_bin),
      .i_preset     (preset),
      .i_read_flip  ('0)
  );

  int checks;
  int saturated_checks;
  int busy_checks;
  int held_checks;
  int rate;
  int hot_bin;
  int missed;

  initial begin
    checks = 0;
    saturated_checks = 0;
    busy_checks = 0;
    held_checks = 0;
    rate = 2;
    hot_bin = 0;
    for (int k = 0; k < FV_BANKS; k++) begin
      preset[k].cnt  = CNT_W'($urandom_range(990, 1023));
      preset[k].rsum = RSUM_W'($urandom_range(0, 20000));
    end
    event_valid = '0;
    event_chan = '0;
    event_bin = '0;
    event_res = '0;
    event_buf = 1'b0;
    fence = 1'b0;
    fence_buf = 1'b0;
    check = 1'b0;
    track_buf = 1'($urandom);
    track_bin = BIN_W'($urandom_range(0, FV_BINS - 1));
    hot_bin = int'(track_bin);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (u_fv.check_d3_r) begin
        for (int k = 0; k < FV_BANKS; k++) begin
          checks++;
          if (u_fv.expect_r[k].cnt == '1) saturated_checks++;
          if (u_fv.expect_r[k].cnt > 1 && u_fv.expect_r[k].cnt != '1) busy_checks++;
        end
      end
      if (u_fv.ram_check) begin
        for (int k = 0; k < FV_BANKS; k++) begin
          if (u_fv.idle[k]) held_checks++;
        end
      end
      if (cycle % 200 == 0) begin
        rate = $urandom_range(1, 100);
      end
      for (int lane = 0; lane < EV_LANES; lane++) begin
        event_valid[lane] = $urandom_range(0, 99) < rate;
        event_chan[lane]  = BANK_W'($urandom);
        event_bin[lane]   = BIN_W'($urandom);
        event_res[lane]   = RES_W'($urandom);
        // the tracked bin and its sub-array neighbours often, so that updates forward and wait
        if ($urandom_range(0, 1) == 0) begin
          event_bin[lane] = BIN_W'((hot_bin + 4 * $urandom_range(0, 1)) % FV_BINS);
        end
      end
      if ($urandom_range(0, 49) == 0) event_buf = ~event_buf;
      fence = $urandom_range(0, 199) == 0;
      fence_buf = 1'($urandom);
      check = $urandom_range(0, 19) == 0;
    end

    $display("read-back checks %0d (saturated %0d, other counts above 1 %0d), idle bank checks %0d",
             checks, saturated_checks, busy_checks, held_checks);
    $display("failed assertions %0d", u_fv.failures);
    $display(
        "covers: fifo full %0d, result after forwarding at distance 1/2/3/4/5 %0d/%0d/%0d/%0d/%0d",
        u_fv.covered[0], u_fv.covered[1], u_fv.covered[2], u_fv.covered[3], u_fv.covered[4],
        u_fv.covered[12]);
    $display("covers: result after a wait %0d, idle with saturated hits %0d, updated read-back %0d",
             u_fv.covered[5], u_fv.covered[6], u_fv.covered[7]);
    $display("covers: four entries to one bank %0d, both banks %0d, four hits merged %0d",
             u_fv.covered[8], u_fv.covered[9], u_fv.covered[10]);
    $display("covers: read-back while a bank is busy %0d, corrected read %0d", u_fv.covered[11],
             u_fv.covered[13]);
    missed = 0;
    foreach (u_fv.covered[i]) begin
      if (u_fv.covered[i] == 0) missed++;
    end
    if (u_fv.failures == 0 && checks > 0 && saturated_checks > 0 && busy_checks > 0 &&
        held_checks > 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("formal harness properties failed or did not run");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
