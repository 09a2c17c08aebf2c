`timescale 1ns / 1ps

module tb_merge;
  import lrp_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int MAX_POINTS = 64;
  localparam int REC_CREDITS = 4;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  logic       [PROC_LANES-1:0] cand_valid;
  echo_item_t [PROC_LANES-1:0] cand;
  logic       [PROC_LANES-1:0] win_read;
  win_ptr_t   [PROC_LANES-1:0] win_read_ptr;
  echo_win_t  [PROC_LANES-1:0] win_data;
  logic                        slot_issue;
  logic                        chan_credit;
  logic                        ref_valid;
  logic       [     CTX_W-1:0] ref_ctx;
  logic                        rec_pop;
  logic                        out_valid;
  echo_cand_t                  out_cand;

  lrp_merge u_merge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cand_valid  (cand_valid),
      .i_cand        (cand),
      .o_win_read    (win_read),
      .o_win_read_ptr(win_read_ptr),
      .i_win_data    (win_data),
      .i_slot_issue  (slot_issue),
      .o_chan_credit (chan_credit),
      .i_ref_valid   (ref_valid),
      .i_ref_ctx     (ref_ctx),
      .i_rec_pop     (rec_pop),
      .o_valid       (out_valid),
      .o_cand        (out_cand)
  );

  longint cycle = 0;
  int     checks = 0;
  int     errors = 0;
  int     points = 12;
  int     slow_pops = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: simulation did not finish within %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // expected items per point and channel
  echo_cand_t exp_q            [MAX_POINTS] [RX_CHANNELS][$];
  longint     ref_time         [MAX_POINTS];
  bit         ref_sent         [MAX_POINTS];
  bit         point_done       [MAX_POINTS];
  int         issued_slots = 0;
  int         outstanding      [PROC_LANES];

  // jobs handed to the lanes at each slot issue
  typedef struct {
    int point;
    int slot;
  } job_t;

  job_t job_q[PROC_LANES][$];

  // sweep: one slot at a time, only with channel credit
  initial begin
    slot_issue = 1'b0;
    void'($value$plusargs("points=%d", points));
    if (points > MAX_POINTS) points = MAX_POINTS;
    wait (i_rst_n);
    repeat (3) @(negedge i_clk);
    for (int p = 0; p < points; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        while (!chan_credit) @(negedge i_clk);
        slot_issue = 1'b1;
        for (int l = 0; l < PROC_LANES; l++) begin
          job_q[l].push_back('{p, s});
          outstanding[l]++;
          // a last item on the output in this cycle has already given its credit back
          if (outstanding[l] - int'(out_valid && out_cand.last && int'(out_cand.chan) % PROC_LANES == l) > 2) begin
            fail($sformatf("lane %0d holds %0d channels", l, outstanding[l]));
          end
        end
        issued_slots++;
        @(negedge i_clk);
        slot_issue = 1'b0;
        repeat (urange(0, 3) == 0 ? urange(0, 20) : urange(100, 1100)) @(negedge i_clk);
      end
    end
  end

  // window store of each lane model, a bank per channel parity and a slot per item; a model
  // answers every read, also for an item without an echo, so that the whole item is compared
  echo_win_t win_store[PROC_LANES][2][CANDIDATES];

  function automatic echo_item_t lane_item(echo_cand_t item, bit bank, int slot);
    echo_item_t meta;
    meta.ctx      = item.ctx;
    meta.chan     = item.chan;
    meta.last     = item.last;
    meta.has_echo = item.has_echo;
    meta.idx      = item.idx;
    meta.rank     = item.rank;
    meta.flags    = item.flags;
    meta.bsum     = item.bsum;
    meta.pos      = item.pos;
    meta.win.bank = bank;
    meta.win.slot = $bits(meta.win.slot)'(slot);
    return meta;
  endfunction

  // lanes: each channel result after its own random delay, one item per cycle
  for (genvar lane = 0; lane < PROC_LANES; lane++) begin : g_lane
    assign win_data[lane] = win_store[lane][win_read_ptr[lane].bank][win_read_ptr[lane].slot];

    initial begin
      bit bank;
      bank = 1'b0;
      cand_valid[lane] = 1'b0;
      cand[lane] = '0;
      wait (i_rst_n);
      forever begin
        job_t job;
        int   n;
        int   chan;
        int   ranks[$];
        while (job_q[lane].size() == 0) @(negedge i_clk);
        job  = job_q[lane].pop_front();
        bank = !bank;
        repeat (urange(0, 3) == 0 ? urange(1, 30) : urange(30, 2500)) @(negedge i_clk);
        // often a full list of candidates, ranked in any order
        n = urange(0, 1) == 0 ? CANDIDATES : urange(0, CANDIDATES);
        ranks.delete();
        for (int i = 0; i < n; i++) ranks.push_back(i);
        ranks.shuffle();
        chan = 8 * job.slot + lane;
        for (int i = 0; i < (n == 0 ? 1 : n); i++) begin
          echo_cand_t item;
          item = echo_cand_t'({
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          });
          item.ctx = CTX_W'(job.point % CONTEXTS);
          item.chan = CH_W'(chan);
          item.has_echo = n != 0;
          item.idx = CAND_IDX_W'(i);
          item.rank = n == 0 ? '0 : CAND_RANK_W'(ranks[i]);
          item.last = i == (n == 0 ? 0 : n - 1);
          exp_q[job.point][chan].push_back(item);
          @(negedge i_clk);
          cand_valid[lane] = 1'b1;
          cand[lane] = lane_item(item, bank, i);
          win_store[lane][bank][i] = '{item.wvalid, item.wh, item.wr, item.wc};
        end
        @(negedge i_clk);
        cand_valid[lane] = 1'b0;
      end
    end
  end

  // reference results: a context is reused only after its previous point has gone through
  initial begin
    ref_valid = 1'b0;
    ref_ctx   = '0;
    wait (i_rst_n);
    for (int p = 0; p < points; p++) begin
      while (issued_slots <= SLOTS * p) @(negedge i_clk);
      if (p >= CONTEXTS) begin
        while (!point_done[p-CONTEXTS]) @(negedge i_clk);
      end
      repeat (urange(0, 1) == 0 ? urange(0, 50) : urange(1000, 6000)) @(negedge i_clk);
      ref_valid = 1'b1;
      ref_ctx = CTX_W'(p % CONTEXTS);
      ref_time[p] = cycle;
      ref_sent[p] = 1'b1;
      @(negedge i_clk);
      ref_valid = 1'b0;
    end
  end

  // record pops, each a while after its channel's last item
  longint pop_due_q   [$];
  int     started = 0;
  int     popped = 0;

  initial begin
    rec_pop = 1'b0;
    wait (i_rst_n);
    forever begin
      @(negedge i_clk);
      rec_pop = 1'b0;
      if (pop_due_q.size() != 0 && pop_due_q[0] <= cycle) begin
        void'(pop_due_q.pop_front());
        rec_pop = 1'b1;
        popped++;
      end
    end
  end

  // output order and content
  int cur_point = 0;
  int cur_chan = 0;
  bit in_channel = 0;
  int items = 0;
  int channels = 0;
  // peak positions are time bins of 11 bits, above 1,023 in zoom points
  int far_items = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && out_valid) begin
      echo_cand_t e;
      if (cur_point >= points) begin
        fail("item after the last point");
      end else if (exp_q[cur_point][cur_chan].size() == 0) begin
        fail($sformatf(
             "item for point %0d channel %0d before its lane produced it", cur_point, cur_chan));
      end else begin
        e = exp_q[cur_point][cur_chan].pop_front();
        if (out_cand != e) begin
          fail($sformatf(
               "point %0d channel %0d: got chan %0d idx %0d rank %0d, expected idx %0d rank %0d",
               cur_point,
               cur_chan,
               out_cand.chan,
               out_cand.idx,
               out_cand.rank,
               e.idx,
               e.rank
               ));
        end
        if (!ref_sent[cur_point] || ref_time[cur_point] >= cycle - 1) begin
          fail($sformatf("point %0d forwarded before its reference result", cur_point));
        end
        if (!in_channel) begin
          started++;
          if (started - popped > REC_CREDITS) begin
            fail($sformatf("%0d records outstanding", started - popped));
          end
        end
        in_channel = !e.last;
        items++;
        if (e.pos > TBIN_W'(BINS - 1)) far_items++;
        checks++;
        if (e.last) begin
          channels++;
          outstanding[cur_chan%PROC_LANES]--;
          pop_due_q.push_back(cycle + (urange(0, 4) == 0 ? urange(500, 4000) : urange(1, 40)));
          cur_chan++;
          if (cur_chan == RX_CHANNELS) begin
            point_done[cur_point] = 1'b1;
            cur_chan = 0;
            cur_point++;
          end
        end
      end
    end
  end

  // credit never lets the record path run more than four channels ahead
  int max_ahead = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && started - popped > max_ahead) max_ahead = started - popped;
  end

  // two channels of a full list fill a lane's fifo
  int max_level = 0;
  int full_lanes = 0;

  for (genvar lane = 0; lane < PROC_LANES; lane++) begin : g_level
    bit full_seen = 0;

    always @(posedge i_clk) begin
      if (i_rst_n) begin
        if (int'(u_merge.fifo_level[lane]) > max_level) max_level = int'(u_merge.fifo_level[lane]);
        if (int'(u_merge.fifo_level[lane]) == 2 * CANDIDATES && !full_seen) begin
          full_seen = 1;
          full_lanes++;
        end
      end
    end
  end

  initial begin
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;
    wait (cur_point == points);
    repeat (100) @(negedge i_clk);
    for (int l = 0; l < PROC_LANES; l++) begin
      if (job_q[l].size() != 0) fail($sformatf("lane %0d has jobs left", l));
    end
    if (channels != points * RX_CHANNELS) fail($sformatf("%0d channels forwarded", channels));
    if (far_items == 0) fail("no item with a position above 1,023");
    if (full_lanes == 0) fail("no lane fifo held two channels of a full list");
    $display("points %0d, channels %0d, items %0d (%0d beyond bin 1,023), most records ahead %0d",
             points, channels, items, far_items, max_ahead);
    $display("largest fifo level %0d, lanes whose fifo was full %0d", max_level, full_lanes);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
