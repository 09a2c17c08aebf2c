`timescale 1ns / 1ps

module tb_lrp_xyz;
  import lrp_pkg::*;
  import lrp_xyz_model_pkg::*;

  localparam int RANDOM_CHUNKS = 200;
  localparam int WRAP_SWAPS = 260;
  localparam int SELFTEST_CASES = 50000;
  localparam int CORNER_ANGLES = 24;
  localparam int CORNER_RANGES = 19;

  localparam bit [15:0] ANGLE_CORNER[CORNER_ANGLES] = '{
      16'h0000,
      16'h0001,
      16'hFFFF,
      16'h2000,
      16'h1FFF,
      16'h2001,
      16'hE000,
      16'hDFFF,
      16'hE001,
      16'h4000,
      16'h3FFF,
      16'h4001,
      16'hC000,
      16'hBFFF,
      16'hC001,
      16'h8000,
      16'h7FFF,
      16'h8001,
      16'h6000,
      16'h5FFF,
      16'h6001,
      16'hA000,
      16'h9FFF,
      16'hA001
  };

  localparam longint RANGE_CORNER[CORNER_RANGES] = '{
      0,
      1,
      -1,
      16,
      -16,
      1048575,
      1048576,
      1048577,
      -1048576,
      -1048577,
      2097150,
      2097151,
      2097152,
      2097153,
      -2097151,
      -2097152,
      -2097153,
      2147483647,
      -64'sd2147483648
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ctx_t [CONTEXTS-1:0] ctx;
  logic in_valid;
  coinc_rec_t in_item;
  logic out_valid;
  xyz_rec_t out_item;
  logic load_start;
  logic wr_valid;
  angle_wr_t wr;
  logic load_done;
  logic active_valid;
  logic shadow_ready;
  logic [SWAPS_W-1:0] swaps;

  lrp_xyz u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_valid       (in_valid),
      .i_item        (in_item),
      .o_valid       (out_valid),
      .o_item        (out_item),
      .i_load_start  (load_start),
      .i_wr_valid    (wr_valid),
      .i_wr          (wr),
      .i_load_done   (load_done),
      .o_active_valid(active_valid),
      .o_shadow_ready(shadow_ready),
      .o_swaps       (swaps)
  );

  int errors;
  int checks;
  int cycle;

  task automatic check(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endtask

  function automatic int rand_int(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic coinc_rec_t random_item();
    logic [$bits(coinc_rec_t)+31:0] bits;
    for (int i = 0; i < $bits(coinc_rec_t); i += 32) bits[i+:32] = $urandom;
    return coinc_rec_t'(bits[$bits(coinc_rec_t)-1:0]);
  endfunction

  function automatic ctx_t random_ctx();
    logic [$bits(ctx_t)+31:0] bits;
    for (int i = 0; i < $bits(ctx_t); i += 32) bits[i+:32] = $urandom;
    return ctx_t'(bits[$bits(ctx_t)-1:0]);
  endfunction

  // reference of the unit, fed from the sampled inputs

  typedef struct {
    int due;
    xyz_rec_t item;
    bit swaps_defined;
  } expect_t;

  expect_t expect_q[$];
  lrp_angle_table copy[2];
  int active;
  bit model_active_valid;
  bit model_shadow_ready;
  int model_swaps;
  bit prev_last;
  bit started;

  // state of the load in progress, for the cover points
  bit load_open;
  int load_words;
  bit load_cancelled;

  // cover points
  int cov_swaps;
  int cov_swap_wrap;
  int cov_swap_with_start;
  int cov_done_at_first;
  int cov_cancel_ready;
  int cov_cancel_empty;
  int cov_cut_load;
  int cov_reset_mid_load;
  int cov_reset_mid_traffic;
  int cov_item_after_reset;
  int cov_no_angle;
  int cov_no_angle_after_reset;
  int cov_xyz_off;
  int cov_no_echo;
  int cov_transformed;
  int cov_eps_corner[CORNER_ANGLES];
  int cov_az_corner[CORNER_ANGLES];
  int cov_range_corner[CORNER_RANGES];
  int cov_first_back_to_back;
  int cov_gap;
  int run_length;
  int longest_run;
  int items_in;
  int items_out;
  bit prev_valid;
  bit reset_seen_since_swap;
  int cov_resets_done;
  bit after_reset;

  function automatic void model_reset();
    if (load_open && load_words > 0) cov_reset_mid_load++;
    if (load_open && load_cancelled && load_words == 0) cov_cancel_empty++;
    if (expect_q.size() > 0) cov_reset_mid_traffic++;
    expect_q.delete();
    active = 0;
    model_active_valid = 0;
    model_shadow_ready = 0;
    model_swaps = 0;
    prev_last = 1;
    load_open = 0;
    load_words = 0;
    load_cancelled = 0;
    reset_seen_since_swap = 1;
  endfunction

  function automatic void cover_item(coinc_rec_t item, bit [15:0] alpha, int row);
    bit [15:0] eps;
    bit [15:0] az;
    longint range16;
    eps = copy[active].eps[row];
    az = alpha + copy[active].delta[row];
    range16 = longint'(item.rec.range16);
    cov_transformed++;
    for (int k = 0; k < CORNER_ANGLES; k++) begin
      if (eps == ANGLE_CORNER[k]) cov_eps_corner[k]++;
      if (az == ANGLE_CORNER[k]) cov_az_corner[k]++;
    end
    for (int k = 0; k < CORNER_RANGES; k++) begin
      if (range16 == RANGE_CORNER[k]) cov_range_corner[k]++;
    end
  endfunction

  function automatic void model_step();
    bit first;
    bit swap;

    first = in_valid && in_item.rec.chan == '0 && prev_last;
    swap  = first && model_shadow_ready;
    if (first && load_done && !model_shadow_ready) cov_done_at_first++;
    if (first && prev_valid) cov_first_back_to_back++;

    // swap before the item
    if (swap) begin
      active = 1 - active;
      model_active_valid = 1;
      model_shadow_ready = 0;
      if (model_swaps == 255) cov_swap_wrap++;
      model_swaps = (model_swaps + 1) % 256;
      cov_swaps++;
      if (load_start) cov_swap_with_start++;
      reset_seen_since_swap = 0;
    end

    if (in_valid) begin
      expect_t exp;
      ctx_t point_ctx;
      int x;
      int y;
      int z;
      int row;

      point_ctx = ctx[in_item.rec.ctx];
      row = int'(in_item.rec.chan) % RX_CHANNELS;
      exp.due = cycle + XYZ_LATENCY;
      exp.item = '0;
      exp.item.item = in_item;
      exp.item.xyz_on = point_ctx.cfg.xyz;
      exp.item.alpha = point_ctx.alpha;
      exp.swaps_defined = point_ctx.cfg.xyz;
      if (point_ctx.cfg.xyz) begin
        if (!model_active_valid) begin
          exp.item.item.rec.flags.no_angle = 1'b1;
          cov_no_angle++;
          if (reset_seen_since_swap && cov_resets_done > 1) cov_no_angle_after_reset++;
        end else begin
          exp.item.swaps = SWAPS_W'(model_swaps);
          if (in_item.rec.has_echo) begin
            xyz_transform(longint'(in_item.rec.range16), copy[active].eps[row], copy[active].delta[row],
                          point_ctx.alpha, x, y, z);
            exp.item.x = XYZ_W'(x);
            exp.item.y = XYZ_W'(y);
            exp.item.z = XYZ_W'(z);
            cover_item(in_item, point_ctx.alpha, row);
          end
        end
      end else begin
        cov_xyz_off++;
      end
      if (!in_item.rec.has_echo) cov_no_echo++;
      expect_q.push_back(exp);
      prev_last = in_item.rec.last;
      items_in++;
      run_length++;
      if (run_length > longest_run) longest_run = run_length;
    end else begin
      if (run_length > 0) cov_gap++;
      run_length = 0;
    end
    prev_valid = in_valid;

    // the load port, after the swap decision
    if (load_start) begin
      if (load_open && load_cancelled && load_words == 0) cov_cancel_empty++;
      if (load_open && load_words > 0) cov_cut_load++;
      if (model_shadow_ready && !swap) cov_cancel_ready++;
      load_cancelled = model_shadow_ready && !swap;
      load_open = 1;
      load_words = 0;
      model_shadow_ready = 0;
    end
    if (wr_valid) begin
      copy[1-active].set_word(int'(wr.addr), wr.data);
      load_words++;
    end
    if (load_done) begin
      model_shadow_ready = 1;
      load_open = 0;
    end
  endfunction

  // outputs of the previous edge against the reference
  function automatic void check_outputs();
    if (expect_q.size() > 0 && expect_q[0].due < cycle) begin
      errors++;
      $error("item due in cycle %0d never came out", expect_q[0].due);
      void'(expect_q.pop_front());
    end
    if (expect_q.size() > 0 && expect_q[0].due == cycle) begin
      expect_t exp;
      xyz_rec_t got;
      exp = expect_q.pop_front();
      checks++;
      if (out_valid !== 1'b1) begin
        errors++;
        $error("channel %0d point ctx %0d: no output %0d cycles after the input (o_valid %b)",
               exp.item.item.rec.chan, exp.item.item.rec.ctx, XYZ_LATENCY, out_valid);
      end else begin
        got = out_item;
        if (!exp.swaps_defined) got.swaps = '0;
        items_out++;
        if (got !== exp.item) begin
          errors++;
          $error("channel %0d: got %p, expected %p", exp.item.item.rec.chan, got, exp.item);
        end
      end
    end else if (out_valid !== 1'b0) begin
      errors++;
      $error("o_valid %b with no item due", out_valid);
    end

    checks++;
    if (active_valid !== model_active_valid || shadow_ready !== model_shadow_ready ||
        swaps !== SWAPS_W'(model_swaps)) begin
      errors++;
      $error("status: ACTIVE_VALID %b SHADOW_READY %b SWAPS %0d, expected %b %b %0d", active_valid, shadow_ready,
             swaps, model_active_valid, model_shadow_ready, model_swaps);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (started) check_outputs();
    if (!rst_n) begin
      model_reset();
      started = 1;
      after_reset = 1;
    end else if (started) begin
      if (after_reset) begin
        cov_resets_done++;
        if (in_valid) cov_item_after_reset++;
      end
      after_reset = 0;
      model_step();
    end
  end

  // stimulus: a plan of cycles, built ahead and then driven one slot per cycle

  typedef struct {
    bit reset;
    bit valid;
    coinc_rec_t item;
    bit load_start;
    bit wr_valid;
    angle_wr_t wr;
    bit load_done;
    bit ctx_set;
    int ctx_index;
    ctx_t ctx_value;
  } slot_t;

  typedef struct {
    bit xyz;
    bit [15:0] alpha;
    int ranges;
    bit burst;
    int echo_max;
  } point_opt_t;

  localparam int RANGES_RANDOM = 0;
  localparam int RANGES_CORNER = 1;

  slot_t plan[$];
  int load_free;
  int point_count;

  function automatic slot_t idle_slot();
    slot_t slot;
    slot.reset = 0;
    slot.valid = 0;
    slot.item = random_item();
    slot.load_start = 0;
    slot.wr_valid = 0;
    slot.wr = angle_wr_t'({$urandom, $urandom});
    slot.load_done = 0;
    slot.ctx_set = 0;
    slot.ctx_index = 0;
    slot.ctx_value = '0;
    return slot;
  endfunction

  function automatic void reserve(int index);
    while (plan.size() <= index) plan.push_back(idle_slot());
  endfunction

  function automatic longint pick_range(int mode, int c, int e);
    if (mode == RANGES_CORNER) return RANGE_CORNER[(4*c+e)%CORNER_RANGES];
    case ($urandom_range(0, 9))
      0, 1: return RANGE_CORNER[$urandom_range(0, CORNER_RANGES-1)];
      2: return longint'($signed($urandom));
      3: return longint'(rand_int(-100, 100));
      default: return longint'(rand_int(-(2 ** 21), 2 ** 21));
    endcase
  endfunction

  // places a point from slot at on and returns the slot after its last item
  function automatic int add_point(int at, point_opt_t opt);
    int index;
    int ctx_index;
    ctx_t value;

    index = at;
    ctx_index = point_count % CONTEXTS;
    point_count++;
    value = random_ctx();
    value.cfg.xyz = opt.xyz;
    value.alpha = opt.alpha;
    reserve(index);
    plan[index].ctx_set = 1;
    plan[index].ctx_index = ctx_index;
    plan[index].ctx_value = value;

    for (int c = 0; c < RX_CHANNELS; c++) begin
      int echoes;
      int items;
      echoes = $urandom_range(0, opt.echo_max);
      items = echoes == 0 ? 1 : echoes;
      for (int e = 0; e < items; e++) begin
        coinc_rec_t item;
        item = random_item();
        item.rec.ctx = CTX_W'(ctx_index);
        item.rec.chan = CH_W'(c);
        item.rec.last = e == items - 1;
        item.rec.has_echo = echoes > 0;
        item.rec.flags.no_angle = 1'b0;
        if (echoes > 0) item.rec.range16 = RANGE_W'(pick_range(opt.ranges, c, e));
        reserve(index);
        plan[index].valid = 1;
        plan[index].item = item;
        index++;
        if (!opt.burst && $urandom_range(0, 5) == 0) index += $urandom_range(1, 4);
      end
    end
    return index;
  endfunction

  function automatic point_opt_t random_opt();
    point_opt_t opt;
    opt.xyz = $urandom_range(0, 4) != 0;
    case ($urandom_range(0, 3))
      0: opt.alpha = ANGLE_CORNER[$urandom_range(0, CORNER_ANGLES-1)];
      default: opt.alpha = 16'($urandom);
    endcase
    opt.ranges = RANGES_RANDOM;
    opt.burst = 1'($urandom_range(0, 1));
    opt.echo_max = $urandom_range(0, 4);
    return opt;
  endfunction

  // places a load from slot at on (its start, rows 0 to words - 1 and, for a whole table, the done
  // pulse) and returns the last slot it uses
  function automatic int add_load(int at, lrp_angle_table image, int words, bit dense, int done_delay);
    int index;
    if (at < load_free) $fatal(1, "load placed at slot %0d over the load before it (free from %0d)", at, load_free);
    reserve(at);
    plan[at].load_start = 1;
    index = at;
    for (int c = 0; c < words; c++) begin
      index += 1 + (dense ? 0 : ($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0));
      reserve(index);
      plan[index].wr_valid = 1;
      plan[index].wr.addr = ANGLE_ADDR_W'(c);
      plan[index].wr.data = image.word(c);
    end
    if (words == ANGLE_ROWS) begin
      index += done_delay;
      reserve(index);
      plan[index].load_done = 1;
    end
    load_free = index + 1;
    return index;
  endfunction

  // a whole dense load whose done pulse falls in slot done_at, with the last word done_delay before it
  function automatic int add_load_done_at(int done_at, lrp_angle_table image, int done_delay);
    return add_load(done_at - done_delay - ANGLE_ROWS, image, ANGLE_ROWS, 1, done_delay);
  endfunction

  // reset from slot at on for cycles slots, dropping what the plan held from there
  function automatic int add_reset(int at, int cycles);
    while (plan.size() > at) void'(plan.pop_back());
    for (int i = 0; i < cycles; i++) begin
      reserve(at + i);
      plan[at+i].reset = 1;
    end
    load_free = at + cycles;
    return at + cycles;
  endfunction

  task automatic drive_idle();
    slot_t slot;
    slot = idle_slot();
    in_valid = 1'b0;
    in_item = slot.item;
    load_start = 1'b0;
    wr_valid = 1'b0;
    wr = slot.wr;
    load_done = 1'b0;
  endtask

  task automatic run_plan();
    foreach (plan[i]) begin
      rst_n = !plan[i].reset;
      in_valid = plan[i].valid;
      in_item = plan[i].item;
      load_start = plan[i].load_start;
      wr_valid = plan[i].wr_valid;
      wr = plan[i].wr;
      load_done = plan[i].load_done;
      if (plan[i].ctx_set) ctx[plan[i].ctx_index] = plan[i].ctx_value;
      @(negedge clk);
    end
    plan.delete();
    load_free = 0;
    rst_n = 1'b1;
    drive_idle();
  endtask

  task automatic wait_drain();
    int waited;
    waited = 0;
    while (expect_q.size() > 0 && waited < 4 * XYZ_LATENCY) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // scenarios

  lrp_angle_table table_eps;
  lrp_angle_table table_az;
  lrp_angle_table table_random;

  function automatic void fill_corners();
    table_eps = new();
    table_az = new();
    for (int c = 0; c < ANGLE_ROWS; c++) begin
      table_eps.set_row(c, ANGLE_CORNER[c%CORNER_ANGLES], c < CORNER_ANGLES ? 16'h0000 : 16'($urandom));
      table_az.set_row(c, c < CORNER_ANGLES ? 16'h0000 : ANGLE_CORNER[c%CORNER_ANGLES], ANGLE_CORNER[c%CORNER_ANGLES]);
    end
  endfunction

  // points before any table, with an item in the first cycle after the reset
  task automatic scenario_no_table();
    int index;
    point_opt_t opt;
    index = add_reset(0, 4);
    for (int p = 0; p < 4; p++) begin
      opt = random_opt();
      opt.xyz = p != 1;
      opt.echo_max = 4;
      index = add_point(index, opt);
    end
    run_plan();
    wait_drain();
  endtask

  // corner angles and ranges, each table loaded and then swapped in by the next point
  task automatic scenario_corners();
    int index;
    point_opt_t opt;
    fill_corners();

    index = add_load(0, table_eps, ANGLE_ROWS, 0, 1);
    for (int p = 0; p < 3; p++) begin
      opt.xyz = 1;
      opt.alpha = p == 0 ? 16'h0000 : ANGLE_CORNER[$urandom_range(0, CORNER_ANGLES-1)];
      opt.ranges = RANGES_CORNER;
      opt.burst = 1;
      opt.echo_max = 4;
      index = add_point(index + 1, opt);
    end
    run_plan();

    index = add_load(0, table_az, ANGLE_ROWS, 1, 0);
    for (int p = 0; p < CORNER_ANGLES + 2; p++) begin
      opt.xyz = 1;
      opt.alpha = p < CORNER_ANGLES ? ANGLE_CORNER[p] : 16'($urandom);
      opt.ranges = p % 2 == 0 ? RANGES_CORNER : RANGES_RANDOM;
      opt.burst = p % 3 == 0;
      opt.echo_max = 4;
      index = add_point(index + (p == 0 ? 1 : 0), opt);
    end
    run_plan();
  endtask

  // points back to back or with gaps, with loads among them: whole, cut by an error, without
  // words, a done pulse in the cycle of a first item, a start in the cycle of a swap
  task automatic scenario_random_chunk();
    int index;
    int points;
    int firsts[$];
    int kind;
    point_opt_t opt;

    table_random = new();
    points = $urandom_range(3, 5);
    index = 0;
    for (int p = 0; p < points; p++) begin
      opt = random_opt();
      index += $urandom_range(0, 2) == 0 ? $urandom_range(0, 40) : 0;
      firsts.push_back(index);
      index = add_point(index, opt);
    end

    kind = $urandom_range(0, 5);
    case (kind)
      // done in the cycle of the third point's first item, swapped in by the next point
      0: begin
        if ($urandom_range(0, 1) == 0) table_random.fill_random();
        else table_random.fill_fan(rand_int(1, 500), rand_int(0, 300));
        void'(add_load_done_at(firsts[2], table_random, $urandom_range(0, 2)));
      end
      // a ready shadow, then a start in the cycle of the swap with a whole load after it
      1: begin
        table_random.fill_random();
        void'(add_load_done_at(firsts[2] - $urandom_range(1, 3), table_random, $urandom_range(0, 2)));
        table_random.fill_random();
        void'(add_load(firsts[2], table_random, ANGLE_ROWS, 1'($urandom_range(0, 1)), $urandom_range(0, 2)));
      end
      // a ready shadow cancelled by a second load, whole or without words
      2: begin
        int done_slot;
        table_random.fill_random();
        done_slot = add_load(0, table_random, ANGLE_ROWS, 1, 0);
        table_random.fill_random();
        void'(add_load(done_slot + $urandom_range(1, 4), table_random, $urandom_range(0, 1) == 0 ? 0 : ANGLE_ROWS, 1, 0));
      end
      // a load cut by an AXI error, then a load without words
      3: begin
        int last_slot;
        table_random.fill_random();
        last_slot = add_load($urandom_range(0, 80), table_random, $urandom_range(1, ANGLE_ROWS - 1), 0, 0);
        last_slot = add_load(last_slot + $urandom_range(1, 20), table_random, 0, 1, 0);
      end
      // loads at random slots
      default: begin
        int slot;
        slot = $urandom_range(0, 100);
        while (slot < index) begin
          int words;
          table_random.fill_random();
          words = $urandom_range(0, 7) == 0 ? $urandom_range(0, ANGLE_ROWS - 1) : ANGLE_ROWS;
          slot = add_load(slot, table_random, words, 1'($urandom_range(0, 1)), $urandom_range(0, 3));
          slot += $urandom_range(1, 120);
        end
      end
    endcase
    run_plan();
  endtask

  // resets in a load and in a point, each followed by a point in the first cycle after it
  task automatic scenario_reset(bit mid_load);
    int index;
    int first;
    point_opt_t opt;

    table_random = new();
    table_random.fill_random();
    index = add_load(0, table_random, ANGLE_ROWS, 1, 0);
    opt = random_opt();
    opt.xyz = 1;
    index = add_point(index + 1, opt);
    first = index;
    opt = random_opt();
    index = add_point(index, opt);
    table_random.fill_random();
    if (mid_load) begin
      int start;
      start = first + $urandom_range(0, 20);
      void'(add_load(start, table_random, ANGLE_ROWS, 0, 0));
      index = add_reset(start + $urandom_range(2, 40), $urandom_range(1, 4));
    end else begin
      void'(add_load(first + 5, table_random, ANGLE_ROWS, 1, 0));
      index = add_reset(first + $urandom_range(80, 140), $urandom_range(1, 4));
    end
    for (int p = 0; p < 2; p++) begin
      opt = random_opt();
      opt.xyz = 1;
      index = add_point(index, opt);
    end
    table_random.fill_random();
    void'(add_load_done_at(index - 1, table_random, 0));
    opt = random_opt();
    opt.xyz = 1;
    void'(add_point(index, opt));
    run_plan();
  endtask

  // enough swaps for SWAPS to wrap, each point with a load in its items
  task automatic scenario_wrap();
    point_opt_t opt;
    table_random = new();
    for (int n = 0; n < WRAP_SWAPS; n++) begin
      table_random.fill_random();
      void'(add_load(0, table_random, ANGLE_ROWS, 1, 0));
      opt = random_opt();
      opt.burst = 1;
      opt.echo_max = 1;
      void'(add_point(ANGLE_ROWS + 1, opt));
      run_plan();
    end
  endtask

  initial begin
    real worst;
    int failures;

    errors = 0;
    checks = 0;
    cycle = 0;
    started = 0;
    point_count = 0;
    load_free = 0;
    copy[0] = new();
    copy[1] = new();
    for (int i = 0; i < CONTEXTS; i++) ctx[i] = random_ctx();
    rst_n = 1'b0;
    drive_idle();

    failures = xyz_selftest(SELFTEST_CASES, worst);
    check("model self-test failures", longint'(failures), 0);
    $display("model against double precision: worst error %f of 1/16 LSB", worst);

    repeat (3) @(negedge clk);
    scenario_no_table();
    scenario_corners();
    for (int n = 0; n < RANDOM_CHUNKS; n++) begin
      scenario_random_chunk();
      if (n % 20 == 10) begin
        scenario_reset(n % 40 == 10);
      end
    end
    scenario_reset(1);
    scenario_reset(0);
    scenario_wrap();
    repeat (2 * XYZ_LATENCY) @(negedge clk);
    if (expect_q.size() > 0) begin
      errors++;
      $error("%0d expected items never came out", expect_q.size());
    end

    $display("items in %0d, out %0d, transformed %0d, NO_ANGLE %0d (after a reset %0d), off %0d, no echo %0d",
             items_in, items_out, cov_transformed, cov_no_angle, cov_no_angle_after_reset, cov_xyz_off, cov_no_echo);
    $display("swaps %0d (wraps %0d), with a start %0d, done at a first item %0d, cancels %0d (without words %0d)",
             cov_swaps, cov_swap_wrap, cov_swap_with_start, cov_done_at_first, cov_cancel_ready, cov_cancel_empty);
    $display("loads cut by an error %0d", cov_cut_load);
    $display("resets %0d: in a load %0d, in traffic %0d, item in the first cycle %0d", cov_resets_done,
             cov_reset_mid_load, cov_reset_mid_traffic, cov_item_after_reset);
    $display("first items right after an item %0d, gaps %0d, longest run %0d", cov_first_back_to_back, cov_gap,
             longest_run);
    $display("checks %0d, errors %0d", checks, errors);

    // the stimulus must have reached every case it is meant to cover
    for (int k = 0; k < CORNER_ANGLES; k++) begin
      if (cov_eps_corner[k] == 0 || cov_az_corner[k] == 0) begin
        $error("corner angle %h not reached as elevation (%0d) or azimuth (%0d)", ANGLE_CORNER[k],
               cov_eps_corner[k], cov_az_corner[k]);
        errors++;
      end
    end
    for (int k = 0; k < CORNER_RANGES; k++) begin
      if (cov_range_corner[k] == 0) begin
        $error("corner range %0d not reached", RANGE_CORNER[k]);
        errors++;
      end
    end
    if (cov_swap_wrap == 0 || cov_swap_with_start == 0 || cov_done_at_first == 0 || cov_cancel_ready == 0 ||
        cov_cancel_empty == 0 || cov_cut_load == 0 || cov_reset_mid_load == 0 || cov_reset_mid_traffic == 0 ||
        cov_item_after_reset == 0 || cov_no_angle == 0 || cov_no_angle_after_reset == 0 || cov_xyz_off == 0 ||
        cov_no_echo == 0 || cov_first_back_to_back == 0 || cov_gap == 0 || longest_run < 2 * RX_CHANNELS) begin
      $error("stimulus missed a case it must cover");
      errors++;
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
