module tb_lrp_div_harness #(
    parameter int NUM_W        = 32,
    parameter int DEN_W        = 16,
    parameter int TAG_W        = 4,
    parameter int RANDOM_COUNT = 20000,
    parameter bit EXHAUSTIVE   = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   errors
);

  localparam int LATENCY = NUM_W;
  localparam longint unsigned NUM_MAX = (64'd1 << NUM_W) - 1;
  localparam longint unsigned DEN_MAX = (64'd1 << DEN_W) - 1;

  typedef struct {
    longint unsigned  num;
    longint unsigned  den;
    logic [TAG_W-1:0] tag;
    longint unsigned  quo;
    longint unsigned  rem;
    bit               div0;
    longint           due;
  } result_t;

  logic                rst_n;
  logic                valid;
  logic    [NUM_W-1:0] num;
  logic    [DEN_W-1:0] den;
  logic    [TAG_W-1:0] tag;
  logic                out_valid;
  logic    [NUM_W-1:0] out_quo;
  logic    [DEN_W-1:0] out_rem;
  logic    [TAG_W-1:0] out_tag;
  logic                out_div0;

  result_t             expected        [$];
  longint              cycle = 0;
  int                  check_count = 0;
  int                  error_count = 0;

  assign checked = check_count;
  assign errors  = error_count;

  lrp_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_num  (num),
      .i_den  (den),
      .i_tag  (tag),
      .o_valid(out_valid),
      .o_quo  (out_quo),
      .o_rem  (out_rem),
      .o_tag  (out_tag),
      .o_div0 (out_div0)
  );

  // reference model
  function automatic result_t model(longint unsigned n, longint unsigned d, logic [TAG_W-1:0] t);
    result_t r;
    r.num = n;
    r.den = d;
    r.tag = t;
    if (d == 0) begin
      r.quo  = NUM_MAX;
      r.rem  = n & DEN_MAX;
      r.div0 = 1'b1;
    end else begin
      r.quo  = n / d;
      r.rem  = n % d;
      r.div0 = 1'b0;
    end
    r.due = 0;
    return r;
  endfunction

  // stimulus
  function automatic longint unsigned random_bits(int width);
    longint unsigned value = {$urandom(), $urandom()};
    return value & ((64'd1 << width) - 1);
  endfunction

  function automatic longint unsigned random_operand(int width);
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return (64'd1 << width) - 1;
      2: return 64'd1 << $urandom_range(width - 1);
      3: return random_bits($urandom_range(width, 1));
      4: return (64'd1 << width) - 1 - random_bits($urandom_range(4, 1));
      default: return random_bits(width);
    endcase
  endfunction

  task automatic drive(longint unsigned n, longint unsigned d, int gap_percent);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      valid <= 1'b0;
      num   <= 'x;
      den   <= 'x;
      @(posedge clk);
    end
    valid <= 1'b1;
    num   <= NUM_W'(n);
    den   <= DEN_W'(d);
    tag   <= TAG_W'($urandom());
    @(posedge clk);
  endtask

  task automatic drive_random(int count, int gap_percent);
    repeat (count) drive(random_operand(NUM_W), random_operand(DEN_W), gap_percent);
  endtask

  longint unsigned edges_num[$];
  longint unsigned edges_den[$];

  initial begin
    done  = 1'b0;
    rst_n = 1'b0;
    valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // edge values back to back
    edges_num = '{0, 1, 2, 3, NUM_MAX, NUM_MAX - 1, NUM_MAX >> 1};
    edges_den = '{0, 1, 2, 3, DEN_MAX, DEN_MAX - 1, DEN_MAX >> 1};
    for (int b = 2; b < NUM_W; b++) edges_num.push_back(64'd1 << b);
    for (int b = 2; b < DEN_W; b++) edges_den.push_back(64'd1 << b);
    foreach (edges_num[i]) begin
      foreach (edges_den[j]) begin
        drive(edges_num[i], edges_den[j], 0);
      end
    end

    // every operand pair of a small divider
    if (EXHAUSTIVE) begin
      for (longint unsigned n = 0; n <= NUM_MAX; n++) begin
        for (longint unsigned d = 0; d <= DEN_MAX; d++) begin
          drive(n, d, 0);
        end
      end
    end

    // random operands with random gaps, then at full rate
    drive_random(RANDOM_COUNT / 2, 30);
    drive_random(RANDOM_COUNT / 2, 0);

    // reset in mid traffic, inputs during reset, and an input in the first cycle after it
    drive_random(LATENCY / 2, 0);
    rst_n <= 1'b0;
    drive_random(2, 0);
    rst_n <= 1'b1;
    drive_random(2 * LATENCY, 10);

    valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) begin
      error_count++;
      $error("div: %0d results missing at the end", expected.size());
    end
    done = 1'b1;
  end

  // scoreboard, outputs are checked before the inputs of the same edge are taken
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (expected.size() > 0 && expected[0].due == cycle) begin
      automatic result_t e = expected.pop_front();
      check_count++;
      if (out_valid !== 1'b1) begin
        error_count++;
        $error("div %0d/%0d: no result at cycle %0d", e.num, e.den, cycle);
      end else if (out_quo !== NUM_W'(e.quo) || out_rem !== DEN_W'(e.rem) ||
                   out_div0 !== e.div0 || out_tag !== e.tag) begin
        error_count++;
        $error(
            "div %0d/%0d: got q=%0d r=%0d div0=%0b tag=%0h, expected q=%0d r=%0d div0=%0b tag=%0h",
            e.num, e.den, out_quo, out_rem, out_div0, out_tag, e.quo, e.rem, e.div0, e.tag);
      end
    end else if (out_valid !== 1'b0 && cycle > 0) begin
      error_count++;
      $error("div: unexpected o_valid=%b at cycle %0d", out_valid, cycle);
    end

    if (rst_n !== 1'b1) begin
      expected.delete();
    end else if (valid) begin
      automatic result_t r = model(64'(num), 64'(den), tag);
      r.due = cycle + 64'(LATENCY);
      expected.push_back(r);
    end
  end

endmodule
