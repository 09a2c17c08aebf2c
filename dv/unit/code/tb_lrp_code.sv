`timescale 1ns / 1ps

module tb_lrp_code;
  import lrp_pkg::*;

  `include "lrp_code_model.svh"

  localparam int RANDOM_CYCLES = 30000;
  localparam int RESETS = 40;
  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int SWEEP_SEEDS = 7;
  localparam int SPANS = 7;
  localparam int FULL_REQUESTS = 2 * SPANS * 256 * 256;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic rst_n;
  logic init_done;
  code_cfg_t cfg;
  logic req_valid;
  logic [TAG_W-1:0] req_tag;
  logic req_ready;
  logic rsp_valid;
  logic [TAG_W-1:0] rsp_tag;
  logic [CODE_DELAY_W-1:0] rsp_delay;

  lrp_code u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_init_done(init_done),
      .i_cfg      (cfg),
      .i_req_valid(req_valid),
      .i_req_tag  (req_tag),
      .o_req_ready(req_ready),
      .o_rsp_valid(rsp_valid),
      .o_rsp_tag  (rsp_tag),
      .o_rsp_delay(rsp_delay)
  );

  typedef struct {
    longint due;
    bit [TAG_W-1:0] tag;
    bit [CODE_DELAY_W-1:0] delay;
    code_cfg_t cfg;
    bit counted;
    bit full;
  } answer_t;

  answer_t pending[$];
  longint cycle = 0;
  bit checking = 1'b0;
  bit ready_expected = 1'b0;

  int checks = 0;
  int errors = 0;
  int answers = 0;
  int transfers = 0;
  int refused = 0;
  int killed = 0;
  int first_ready_answered = 0;
  int cfg_changes_in_flight = 0;
  int sweeps = 0;
  int resets_done = 0;
  int delay_count[2 ** CODE_DELAY_W];
  int full_answers = 0;
  int seeds[SWEEP_SEEDS];
  int orders_checked = 0;

  bit first_ready_watch = 1'b0;
  longint first_ready_due = -1;
  code_cfg_t last_cfg;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= 20) $fatal(1, "too many failures, stopping");
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic string cfg_text(code_cfg_t value);
    return $sformatf("ENABLE %0d SPAN %0d SEED 0x%02x", value.enable, value.span, value.seed);
  endfunction

  // outputs of the current cycle against the scoreboard

  function automatic void check_outputs();
    answer_t head;
    if (!checking) return;

    checks++;
    if (req_ready !== ready_expected)
      fail($sformatf("o_req_ready is %b, expected %b", req_ready, ready_expected));

    if (pending.size() == 0 || pending[0].due != cycle) begin
      checks++;
      if (rsp_valid !== 1'b0) fail($sformatf("o_rsp_valid is %b with no answer due", rsp_valid));
      return;
    end

    // messages are formatted only on a failure, to keep the full sweep fast
    head = pending.pop_front();
    checks += 3;
    if (rsp_valid !== 1'b1) begin
      fail($sformatf("o_rsp_valid is %b, answer of tag 0x%02x (%s) due", rsp_valid, head.tag,
                     cfg_text(head.cfg)));
      return;
    end
    if (rsp_tag !== head.tag)
      fail($sformatf("o_rsp_tag is 0x%02x, expected 0x%02x", rsp_tag, head.tag));
    if (rsp_delay !== head.delay)
      fail($sformatf("tag 0x%02x under %s: o_rsp_delay is %0d, expected %0d", head.tag,
                     cfg_text(head.cfg), rsp_delay, head.delay));
    answers++;
    if (head.full) full_answers++;
    if (head.counted && !$isunknown(rsp_delay)) delay_count[rsp_delay]++;
    if (first_ready_watch && head.due == first_ready_due) begin
      first_ready_answered++;
      first_ready_watch = 1'b0;
    end
  endfunction

  // one cycle: check the outputs, then drive the inputs of the cycle and note a transfer

  task automatic step(bit rst_value, bit init_value, code_cfg_t cfg_value, bit valid_value,
                      bit [TAG_W-1:0] tag_value, bit counted = 1'b0, bit full = 1'b0);
    bit transfer;
    bit ready_now;
    @(negedge clk);
    cycle++;
    check_outputs();
    ready_now = req_ready === 1'b1;

    rst_n = rst_value;
    init_done = init_value;
    cfg = cfg_value;
    req_valid = valid_value;
    req_tag = tag_value;

    transfer = valid_value && ready_now;
    if (transfer) begin
      transfers++;
      if (pending.size() != 0 && cfg_value != last_cfg) cfg_changes_in_flight++;
      pending.push_back('{due: cycle + longint'(CODE_LATENCY), tag: tag_value,
                          delay: code_delay(cfg_value, tag_value), cfg: cfg_value,
                          counted: counted, full: full});
    end else if (valid_value) begin
      refused++;
    end
    last_cfg = cfg_value;

    // a reset clears every request transferred in this cycle or the three before
    if (!rst_value) begin
      killed += pending.size();
      pending.delete();
    end

    ready_expected = rst_value && init_value;
  endtask

  function automatic code_cfg_t random_cfg();
    code_cfg_t value;
    value.enable = ($urandom % 8) != 0;
    value.span = CODE_SPAN_W'(1 + $urandom % 7);
    value.seed = TAG_W'($urandom);
    return value;
  endfunction

  task automatic idle(int count, code_cfg_t cfg_value);
    repeat (count) step(1'b1, 1'b1, cfg_value, 1'b0, TAG_W'($urandom));
  endtask

  // reset of the given length, then the initial clear, optionally with a request
  // held valid from the first cycle of the clear so it meets the first ready cycle

  task automatic reset_unit(int low_cycles, int clear_cycles, bit request_at_ready,
                            bit stream_during);
    code_cfg_t cfg_value = random_cfg();
    resets_done++;
    for (int k = 0; k < low_cycles; k++)
    step(1'b0, bit'($urandom % 2), cfg_value, stream_during || ($urandom % 2 == 0), TAG_W'($urandom));
    for (int k = 0; k < clear_cycles; k++)
    step(1'b1, 1'b0, cfg_value, request_at_ready || ($urandom % 2 == 0), TAG_W'($urandom));
    if (request_at_ready) begin
      // ready rises in the cycle after the first cycle with init_done high
      step(1'b1, 1'b1, cfg_value, 1'b1, TAG_W'($urandom));
      first_ready_watch = 1'b1;
      first_ready_due = cycle + 1 + longint'(CODE_LATENCY);
      step(1'b1, 1'b1, cfg_value, 1'b1, TAG_W'($urandom));
      if (!ready_now_was_high()) fail("no transfer in the first cycle with o_req_ready high");
    end
  endtask

  function automatic bit ready_now_was_high();
    return pending.size() != 0 && pending[$].due == cycle + longint'(CODE_LATENCY);
  endfunction

  // every tag at one CODE_CFG, back to back, then the histogram of the delays

  task automatic sweep(code_cfg_t cfg_value);
    int values;
    int each;
    foreach (delay_count[v]) delay_count[v] = 0;
    for (int tag = 0; tag < 256; tag++) step(1'b1, 1'b1, cfg_value, 1'b1, TAG_W'(tag), 1'b1);
    idle(CODE_LATENCY + 2, cfg_value);
    sweeps++;

    values = cfg_value.enable ? 2 ** int'(cfg_value.span) : 1;
    each = 256 / values;
    for (int v = 0; v < 2 ** CODE_DELAY_W; v++)
    check(delay_count[v] == ((v < values) ? each : 0),
          $sformatf("%s: delay %0d answered %0d times over 256 tags, expected %0d",
                    cfg_text(cfg_value), v, delay_count[v], (v < values) ? each : 0));
  endtask

  // π_k stepped out of the LFSR on every call, apart from the model's tables

  function automatic bit [7:0] lfsr_taps(int k);
    case (k)
      1: return 8'h01;
      5: return 8'h05;
      8: return 8'h1d;
      default: return 8'h03;
    endcase
  endfunction

  function automatic bit [7:0] pi_of(int k, bit [7:0] i);
    bit [8:0] state = 9'd1;
    if (i == 0) return '0;
    for (int count = 1; count < int'(i); count++) begin
      state = state << 1;
      if (state[k]) state = (state ^ (9'd1 << k)) ^ 9'(lfsr_taps(k));
    end
    return state[7:0];
  endfunction

  function automatic bit [CODE_DELAY_W-1:0] delay_of(code_cfg_t value, bit [TAG_W-1:0] tag);
    int n = int'(value.span);
    bit [7:0] mask = 8'((1 << n) - 1);
    bit [7:0] w;
    if (!value.enable) return '0;
    w = pi_of(8, pi_of(8, tag >> n) ^ value.seed);
    return CODE_DELAY_W'(pi_of(n, pi_of(n, tag & mask) ^ (w & mask)) ^ (w >> (8 - n)));
  endfunction

  // the model against the rule, before it judges the unit

  task automatic check_model();
    code_cfg_t value;
    for (int k = 1; k <= 8; k++) begin
      bit [255:0] seen = '0;
      check(code_perm(k, 0) == 0, $sformatf("model pi_%0d(0) is %0d", k, code_perm(k, 0)));
      for (int i = 1; i <= k; i++)
      check(code_perm(k, 8'(i)) == 8'(1 << (i - 1)), $sformatf("model pi_%0d(%0d) is 0x%02x", k, i,
                                                                 code_perm(k, 8'(i))));
      if (k + 1 < 2 ** k)
        check(code_perm(k, 8'(k + 1)) == lfsr_taps(k), $sformatf("model pi_%0d(%0d) is not F_%0d", k,
                                                                  k + 1, k));
      for (int i = 0; i < 2 ** k; i++) begin
        bit [7:0] image = code_perm(k, 8'(i));
        check(image == pi_of(k, 8'(i)), $sformatf("model pi_%0d(%0d) is 0x%02x, the LFSR gives 0x%02x",
                                                  k, i, image, pi_of(k, 8'(i))));
        if (k <= 2) check(image == 8'(i), $sformatf("model pi_%0d is not the identity at %0d", k, i));
        seen[image] = 1'b1;
      end
      check(seen == (256'(1) << (2 ** k)) - 1, $sformatf("model pi_%0d is not a permutation", k));
    end

    value = code_cfg_of_word(32'h00a5_0701);
    check(value.enable && value.span == 7 && value.seed == 8'ha5, "model CODE_CFG fields misplaced");

    foreach (seeds[s]) begin
      if (s >= 3) break;
      for (int span = 1; span <= SPANS; span++) begin
        value.enable = 1'b1;
        value.span = CODE_SPAN_W'(span);
        value.seed = TAG_W'(seeds[s]);
        for (int tag = 0; tag < 256; tag++)
        check(code_delay(value, TAG_W'(tag)) == delay_of(value, TAG_W'(tag)),
              $sformatf("model delay of tag 0x%02x under %s", tag, cfg_text(value)));
        value.enable = 1'b0;
        check(code_delay(value, 8'h5a) == 0, "model delay with ENABLE 0");
      end
    end
  endtask

  // properties of the code over every tag, SPAN and SEED, on the model's delays

  function automatic longint unsigned order_hash(code_cfg_t value, int epoch);
    longint unsigned hash = 64'hcbf2_9ce4_8422_2325;
    int size = 1 << int'(value.span);
    for (int x = 0; x < size; x++)
    hash = (hash ^ longint'(code_delay(value, TAG_W'(epoch * size + x)))) * 64'h0000_0100_0000_01b3;
    return hash;
  endfunction

  function automatic bit same_order(code_cfg_t first, code_cfg_t second, int epoch);
    int size = 1 << int'(first.span);
    for (int x = 0; x < size; x++)
    if (code_delay(first, TAG_W'(epoch * size + x)) != code_delay(second, TAG_W'(epoch * size + x)))
      return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_code_properties();
    code_cfg_t value;
    value.enable = 1'b1;
    for (int span = 1; span <= SPANS; span++) begin
      int size = 1 << span;
      int epochs = 256 / size;
      int expected_orders = (span >= 4) ? 256 : ((span == 3) ? 64 : size);
      int orders[][longint unsigned][$];
      int order_count[];
      orders = new[epochs];
      order_count = new[epochs];
      foreach (order_count[e]) order_count[e] = 0;
      value.span = CODE_SPAN_W'(span);

      for (int seed = 0; seed < 256; seed++) begin
        int delay[256];
        int count[];
        longint unsigned hashes[];
        bit repeated = 1'b0;
        int errors_before = errors;
        value.seed = TAG_W'(seed);
        for (int tag = 0; tag < 256; tag++) delay[tag] = int'(code_delay(value, TAG_W'(tag)));

        // range, and every delay once within each epoch
        count = new[size];
        for (int e = 0; e < epochs; e++) begin
          foreach (count[v]) count[v] = 0;
          for (int x = 0; x < size; x++) begin
            int d = delay[e * size + x];
            if (d < size) count[d]++;
          end
          foreach (count[v])
          if (count[v] != 1)
            fail($sformatf("%s: delay %0d taken %0d times in epoch %0d", cfg_text(value), v,
                           count[v], e));
        end
        checks++;

        // every window of 2^SPAN tags, counted modulo 256, takes each delay at most twice
        foreach (count[v]) count[v] = 0;
        for (int x = 0; x < size; x++) count[delay[x]]++;
        for (int start = 0; start < 256; start++) begin
          foreach (count[v])
          if (count[v] > 2)
            fail($sformatf("%s: delay %0d taken %0d times in the %0d tags from 0x%02x",
                           cfg_text(value), v, count[v], size, start));
          count[delay[start]]--;
          count[delay[(start+size)%256]]++;
        end
        checks++;

        // every 256 consecutive tags take each delay 2^(8 - SPAN) times
        foreach (count[v]) count[v] = 0;
        foreach (delay[t]) count[delay[t]]++;
        foreach (count[v])
        if (count[v] != 256 / size)
          fail($sformatf("%s: delay %0d taken %0d times in 256 tags, expected %0d", cfg_text(value),
                         v, count[v], 256 / size));
        checks++;

        // orders of the epochs, collected over the seeds
        hashes = new[epochs];
        for (int e = 0; e < epochs; e++) begin
          bit known = 1'b0;
          hashes[e] = order_hash(value, e);
          if (orders[e].exists(hashes[e])) begin
            for (int i = 0; i < orders[e][hashes[e]].size(); i++) begin
              code_cfg_t other = value;
              other.seed = TAG_W'(orders[e][hashes[e]][i]);
              if (same_order(value, other, e)) known = 1'b1;
            end
          end
          if (!known) begin
            orders[e][hashes[e]].push_back(seed);
            order_count[e]++;
          end
          orders_checked++;
        end

        // at SPAN 1 to 3 some order repeats within the 256 tags of every seed
        if (span <= 3) begin
          for (int e = 0; e < epochs && !repeated; e++)
          for (int other = 0; other < e && !repeated; other++)
          if (hashes[e] == hashes[other]) begin
            repeated = 1'b1;
            for (int x = 0; x < size; x++)
            if (delay[e * size + x] != delay[other * size + x]) repeated = 1'b0;
          end
          check(repeated, $sformatf("%s: no epoch order repeats within 256 tags", cfg_text(value)));
        end
        if (errors != errors_before) return;
      end

      foreach (order_count[e])
      check(order_count[e] == expected_orders,
            $sformatf("SPAN %0d: the 256 seeds give %0d orders in epoch %0d, expected %0d", span,
                      order_count[e], e, expected_orders));
    end
  endtask

  // every tag under every SPAN and SEED back to back, coded and not, with CODE_CFG changing in flight

  task automatic full_sweep();
    code_cfg_t value;
    for (int enable = 1; enable >= 0; enable--)
    for (int seed = 0; seed < 256; seed++)
    for (int span = 1; span <= SPANS; span++) begin
      value.enable = 1'(enable);
      value.span = CODE_SPAN_W'(span);
      value.seed = TAG_W'(seed);
      for (int tag = 0; tag < 256; tag++) step(1'b1, 1'b1, value, 1'b1, TAG_W'(tag), 1'b0, 1'b1);
    end
    idle(CODE_LATENCY + 2, value);
    check(full_answers == FULL_REQUESTS,
          $sformatf("full sweep: %0d answers, expected %0d", full_answers, FULL_REQUESTS));
  endtask

  // random traffic: gaps, tags and CODE_CFG between requests or in every cycle

  task automatic random_traffic(int cycles);
    code_cfg_t cfg_value = random_cfg();
    int valid_percent = 100;
    bit cfg_every_cycle = 1'b0;
    for (int k = 0; k < cycles; k++) begin
      bit valid_value;
      if (k % 500 == 0) begin
        case ($urandom % 4)
          0: valid_percent = 100;
          1: valid_percent = 90;
          2: valid_percent = 50;
          default: valid_percent = 10;
        endcase
        cfg_every_cycle = ($urandom % 2) != 0;
      end
      valid_value = ($urandom % 100) < valid_percent;
      if (cfg_every_cycle || (!valid_value && $urandom % 4 == 0)) cfg_value = random_cfg();
      step(1'b1, 1'b1, cfg_value, valid_value, TAG_W'($urandom));
      if ($urandom % 1000 == 0) begin
        reset_unit(1 + $urandom % 4, $urandom % 12, ($urandom % 2) != 0, 1'b1);
      end
    end
  endtask

  initial begin
    code_cfg_t value;
    rst_n = 1'b0;
    init_done = 1'b0;
    cfg = CODE_CFG_RESET;
    req_valid = 1'b0;
    req_tag = '0;
    last_cfg = CODE_CFG_RESET;

    seeds = '{0, 255, 128, 1, int'($urandom % 256), int'($urandom % 256), int'($urandom % 256)};
    check_model();
    check_code_properties();

    // power-up: outputs are judged from the first cycle after a reset cycle
    repeat (2) @(negedge clk);
    checking = 1'b1;
    ready_expected = 1'b0;
    reset_unit(3, 20, 1'b1, 1'b0);
    idle(8, CODE_CFG_RESET);

    // every tag under every SPAN at fixed and random seeds, coded and not
    foreach (seeds[s]) begin
      for (int span = 1; span <= 7; span++) begin
        value.enable = 1'b1;
        value.span = CODE_SPAN_W'(span);
        value.seed = TAG_W'(seeds[s]);
        sweep(value);
        if (s < 2) begin
          value.enable = 1'b0;
          sweep(value);
        end
      end
    end

    full_sweep();

    // resets with requests in flight, one cycle long and longer
    for (int r = 0; r < RESETS; r++) begin
      automatic int lead = $urandom % 6;
      value = random_cfg();
      for (int k = 0; k < lead; k++) step(1'b1, 1'b1, value, 1'b1, TAG_W'($urandom));
      reset_unit((r % 4 == 0) ? 1 : 1 + $urandom % 5, $urandom % 16, r % 2 == 0, 1'b1);
      idle($urandom % 6, value);
    end

    random_traffic(RANDOM_CYCLES);
    idle(CODE_LATENCY + 2, CODE_CFG_RESET);

    $display("checks %0d, errors %0d, transfers %0d, answers %0d, held off %0d", checks, errors,
             transfers, answers, refused);
    $display("sweeps %0d, resets %0d, requests lost to a reset %0d, first-ready requests answered %0d",
             sweeps, resets_done, killed, first_ready_answered);
    $display("transfers under a new CODE_CFG with answers in flight %0d", cfg_changes_in_flight);
    $display("full sweep answers %0d, epoch orders compared %0d", full_answers, orders_checked);
    if (errors == 0 && checks > 0 && answers > 0 && sweeps == SWEEP_SEEDS * 9 && killed > 0
        && full_answers == FULL_REQUESTS && orders_checked > 0
        && refused > 0 && first_ready_answered > RESETS / 4 && cfg_changes_in_flight > 0
        && pending.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // the properties of the formal proof, as concurrent assertions

  // reads the model's tables, which check_model has built before the first transfer
  function automatic bit [CODE_DELAY_W-1:0] delay_in_tables(code_cfg_t value, bit [TAG_W-1:0] tag);
    int n = int'(value.span);
    bit [7:0] mask = 8'((1 << n) - 1);
    bit [7:0] w;
    if (!value.enable || n == 0) return '0;
    w = code_perm_table[8][code_perm_table[8][tag >> n] ^ value.seed];
    return CODE_DELAY_W'(code_perm_table[n][code_perm_table[n][tag & mask] ^ (w & mask)] ^ (w >> (8 - n)));
  endfunction

  p_ready_follows_init :
  assert property (@(posedge clk) ##1 req_ready == $past(rst_n === 1'b1 && init_done === 1'b1));

  p_answer_of_transfer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_valid && req_ready |-> ##CODE_LATENCY rsp_valid && rsp_tag == $past(req_tag, CODE_LATENCY)
          && rsp_delay == delay_in_tables($past(cfg, CODE_LATENCY), $past(req_tag, CODE_LATENCY)));

  p_no_answer_without_transfer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rsp_valid |-> $past(req_valid && req_ready, CODE_LATENCY));

endmodule
