`timescale 1ns / 1ps

module tb_lrp_health;
  import lrp_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = !i_clk;

  logic [15:0] rate_hi = 16'hffff;
  logic [15:0] rate_lo = 16'h0000;
  logic [15:0] sat_thr = 16'hffff;
  logic [EV_LANES-1:0] acc_valid = '0;
  logic [EV_LANES-1:0][CH_W-1:0] acc_chan = '0;
  logic [BANKS-1:0][HITS_W-1:0] sat_events = '0;
  logic point_close = 1'b0;
  logic fence_done = 1'b0;
  logic ref_valid = 1'b0;
  logic [REF_CHANNELS-1:0] ref_have = '0;
  logic overrun = 1'b0;
  logic [4:0] clear = '0;
  logic [4:0] status;
  logic [CH_W-1:0] chan;
  logic evt;

  lrp_health u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rate_hi    (rate_hi),
      .i_rate_lo    (rate_lo),
      .i_sat_thr    (sat_thr),
      .i_acc_valid  (acc_valid),
      .i_acc_chan   (acc_chan),
      .i_sat_events (sat_events),
      .i_point_close(point_close),
      .i_fence_done (fence_done),
      .i_ref_valid  (ref_valid),
      .i_ref_have   (ref_have),
      .i_overrun    (overrun),
      .i_clear      (clear),
      .o_status     (status),
      .o_chan       (chan),
      .o_evt        (evt)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int trips = 0;
  int sat_trips = 0;
  int fence_decided = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 10) $error("[%0d] check failed: %s", cycle, what);
    end
  endtask

  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // model state, updated at each clock edge from the inputs of the cycle before it
  int cnt[64];
  int sat_cnt;
  int snap[64];
  int snap_sat;
  int rate_hi_snap;
  int rate_lo_snap;
  int sat_thr_snap;
  int sat_at_close;
  bit close_d1;
  bit close_d2;
  bit fence_d1;
  bit fence_d2;
  logic [4:0] set_rate_d1;
  logic [4:0] set_sat_d1;
  logic [CH_W-1:0] chan_rate_d1;
  bit trip_d1;
  logic [4:0] set_ref_d1;
  logic [4:0] exp_status;
  logic [CH_W-1:0] exp_chan;
  bit exp_evt;

  function automatic int sat16(input int value);
    return value > 65535 ? 65535 : value;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (cnt[c]) cnt[c] = 0;
      sat_cnt = 0;
      sat_at_close = 0;
      close_d1 = 0;
      close_d2 = 0;
      fence_d1 = 0;
      fence_d2 = 0;
      set_rate_d1 = '0;
      set_sat_d1 = '0;
      trip_d1 = 0;
      chan_rate_d1 = '0;
      set_ref_d1 = '0;
      exp_status = '0;
      exp_chan = '0;
      exp_evt = 0;
    end else begin
      logic [4:0] set_now;
      logic [4:0] next_status;
      int inc[64];
      int sat_inc;

      cycle++;
      check(status == exp_status, $sformatf("status %b expected %b", status, exp_status));
      check(chan == exp_chan, $sformatf("chan %0d expected %0d", chan, exp_chan));
      check(evt == exp_evt, $sformatf("evt %0d expected %0d", evt, exp_evt));

      // rate results of a close and saturation results of a fence two cycles back
      set_now = set_ref_d1;
      if (close_d2) begin
        set_now |= set_rate_d1;
        if (trip_d1) begin
          exp_chan = chan_rate_d1;
          trips++;
        end
      end
      if (fence_d2) begin
        set_now |= set_sat_d1;
      end

      // results of a close or a fence one cycle back, against the thresholds of that cycle
      if (close_d1) begin
        logic [4:0] rate_set;
        rate_set = '0;
        trip_d1  = 0;
        for (int c = 0; c < 64; c++) begin
          if (snap[c] > rate_hi_snap) rate_set[0] = 1;
          if (snap[c] < rate_lo_snap) rate_set[1] = 1;
          if (snap[c] > rate_hi_snap || snap[c] < rate_lo_snap) begin
            trip_d1 = 1;
            chan_rate_d1 = CH_W'(c);
          end
        end
        set_rate_d1 = rate_set;
      end
      if (fence_d1) begin
        set_sat_d1 = '0;
        set_sat_d1[2] = snap_sat > sat_thr_snap;
        if (set_sat_d1[2]) sat_trips++;
        // saturation that arrived between close and fence decided the outcome
        if ((snap_sat > sat_thr_snap) != (sat_at_close > sat_thr_snap)) fence_decided++;
      end
      next_status = (exp_status & ~clear) | set_now;
      exp_evt = (next_status & ~exp_status) != 0;
      exp_status = next_status;
      close_d2 = close_d1;
      fence_d2 = fence_d1;

      // counts from this cycle's inputs
      foreach (inc[c]) inc[c] = 0;
      for (int l = 0; l < EV_LANES; l++) begin
        if (acc_valid[l] && acc_chan[l] < 64) inc[acc_chan[l]]++;
      end
      sat_inc = 0;
      for (int b = 0; b < BANKS; b++) sat_inc += int'(sat_events[b]);
      close_d1 = point_close;
      fence_d1 = fence_done;
      if (point_close) begin
        foreach (cnt[c]) begin
          snap[c] = cnt[c];
          cnt[c]  = inc[c];
        end
        sat_at_close = sat_cnt;
        rate_hi_snap = int'(rate_hi);
        rate_lo_snap = int'(rate_lo);
      end else begin
        foreach (cnt[c]) cnt[c] = sat16(cnt[c] + inc[c]);
      end
      if (fence_done) begin
        snap_sat = sat_cnt;
        sat_cnt = sat_inc;
        sat_thr_snap = int'(sat_thr);
      end else begin
        sat_cnt = sat16(sat_cnt + sat_inc);
      end
      set_ref_d1 = '0;
      set_ref_d1[3] = ref_valid && ref_have == 0;
      set_ref_d1[4] = overrun;
    end
  end

  // stimulus
  int fence_due[$];

  initial begin
    int point_len;
    int point_max;
    int hot;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    point_len = 0;
    point_max = 500;
    hot = 5;
    for (int k = 0; k < CYCLES; k++) begin
      @(posedge i_clk);
      // fences retire in close order, 6 to 80 cycles after their close
      fence_done <= 1'b0;
      if (fence_due.size() != 0 && k >= fence_due[0]) begin
        fence_done <= 1'b1;
        void'(fence_due.pop_front());
      end
      for (int l = 0; l < EV_LANES; l++) begin
        acc_valid[l] <= ($urandom % 4) != 0;
        // one hot channel, lanes often on one channel, some reference channels
        case ($urandom % 4)
          0: acc_chan[l] <= CH_W'(hot);
          1: acc_chan[l] <= CH_W'(64 + $urandom % 2);
          default: acc_chan[l] <= CH_W'($urandom % 64);
        endcase
      end
      for (int b = 0; b < BANKS; b++)
      sat_events[b] <= ($urandom % 8 == 0) ? HITS_W'($urandom % 5) : '0;
      // thresholds that move right after a close or a fence must not reach its check
      if ((point_close || fence_done) && $urandom % 2 == 0) begin
        rate_hi <= 16'($urandom % 110);
        rate_lo <= 16'($urandom % 30);
        sat_thr <= 16'($urandom % 220);
      end
      point_len++;
      point_close <= 1'b0;
      if (point_len > point_max) begin
        point_close <= 1'b1;
        point_len = 0;
        // some short points close again before the fence of the last one
        point_max = ($urandom % 4 == 0) ? 10 + $urandom % 40 : 300 + $urandom % 500;
        fence_due.push_back(
            (fence_due.size() != 0 && fence_due[$] >= k + 6) ? fence_due[$] + 1 : k + 6 + $urandom % 75);
        hot = $urandom % 64;
        // narrow thresholds near the typical count put counts on the limits
        if ($urandom % 2 == 0) begin
          rate_hi <= 16'(8 + $urandom % 12);
          rate_lo <= 16'(4 + $urandom % 12);
          sat_thr <= 16'(5 + $urandom % 30);
        end else begin
          rate_hi <= 16'(30 + $urandom % 80);
          rate_lo <= 16'($urandom % 20);
          sat_thr <= 16'(20 + $urandom % 200);
        end
      end
      ref_valid <= ($urandom % 200) == 0;
      ref_have <= REF_CHANNELS'($urandom);
      overrun <= ($urandom % 500) == 0;
      clear <= ($urandom % 40 == 0) ? 5'($urandom) : '0;
    end
    $display(
        "checks %0d, errors %0d, rate trips %0d, saturation trips %0d, decided at the fence %0d",
        checks, errors, trips, sat_trips, fence_decided);
    if (errors == 0 && checks > 0 && trips > 0 && sat_trips > 0 && fence_decided > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
