module tb_lrp_log_harness #(
    parameter int IN_FRAC      = 16,
    parameter int OUT_FRAC     = 12,
    parameter int OUT_W        = 20,
    parameter int TAG_W        = 4,
    parameter int RANDOM_COUNT = 20000,
    parameter bit EXHAUSTIVE   = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   errors,
    output int   saturated,
    output real  worst_error
);

  localparam int IN_W = IN_FRAC + 1;
  localparam int LATENCY = 6;
  localparam longint unsigned ONE = 64'd1 << IN_FRAC;
  localparam longint unsigned IN_MAX = (64'd1 << IN_W) - 1;
  localparam longint unsigned Y_MAX = (64'd1 << OUT_W) - 1;
  localparam real OUT_LSB = 1.0 / real'(64'd1 << OUT_FRAC);
  localparam real TOLERANCE = OUT_LSB / 2.0 + 4.0 / 65536.0;

  typedef struct {
    longint unsigned  x;
    logic [TAG_W-1:0] tag;
    longint unsigned  y;
    bit               zero;
    longint           due;
  } result_t;

  logic                        rst_n;
  logic                        valid;
  logic            [ IN_W-1:0] x;
  logic            [TAG_W-1:0] tag;
  logic                        out_valid;
  logic            [OUT_W-1:0] out_y;
  logic                        out_zero;
  logic            [TAG_W-1:0] out_tag;

  result_t                     expected            [$];
  longint                      cycle = 0;
  int                          check_count = 0;
  int                          error_count = 0;
  int                          saturated_count = 0;
  real                         worst = 0.0;
  longint unsigned             worst_x = 0;

  assign checked     = check_count;
  assign errors      = error_count;
  assign saturated   = saturated_count;
  assign worst_error = worst;

  lrp_log #(
      .IN_FRAC (IN_FRAC),
      .OUT_FRAC(OUT_FRAC),
      .OUT_W   (OUT_W),
      .TAG_W   (TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_x    (x),
      .i_tag  (tag),
      .o_valid(out_valid),
      .o_y    (out_y),
      .o_zero (out_zero),
      .o_tag  (out_tag)
  );

  // bit-exact model of the documented algorithm
  longint unsigned base     [65];
  longint unsigned ln2_mant;
  longint unsigned ln2_exp;

  initial begin
    for (int i = 0; i <= 64; i++) begin
      base[i] = longint'($floor($ln(1.0 + real'(i) / 64.0) / $ln(2.0) * 65536.0 + 0.5));
    end
    ln2_mant = longint'($floor($ln(2.0) * 65536.0 + 0.5));
    ln2_exp  = longint'($floor($ln(2.0) * 1048576.0 + 0.5));
  end

  function automatic result_t model(longint unsigned value);
    result_t r;
    longint unsigned exponent, fraction, mantissa, index, step, mant_log, scaled, sum;
    r.x    = value;
    r.zero = (value == 0);
    r.due  = 0;
    if (value == 0) begin
      r.y = Y_MAX;
      return r;
    end

    if (value >= ONE) begin
      exponent = 0;
      mantissa = 0;
    end else begin
      int lead = 0;
      while ((value >> (lead + 1)) != 0) lead++;
      exponent = 64'(IN_FRAC - lead);
      fraction = (value << exponent) - ONE;
      mantissa = (IN_FRAC >= 16) ? fraction >> (IN_FRAC - 16) : fraction << (16 - IN_FRAC);
    end

    index = mantissa >> 10;
    step = mantissa & 64'd1023;
    mant_log = base[index] + (((base[index+1] - base[index]) * step + 512) >> 10);
    scaled = (mant_log * ln2_mant) >> 12;
    sum = exponent * ln2_exp + (64'd1 << (19 - OUT_FRAC)) - scaled;
    r.y = sum >> (20 - OUT_FRAC);
    if (r.y > Y_MAX) r.y = Y_MAX;
    return r;
  endfunction

  // stimulus
  function automatic longint unsigned random_bits(int width);
    longint unsigned value = {$urandom(), $urandom()};
    return value & ((64'd1 << width) - 1);
  endfunction

  function automatic longint unsigned random_operand();
    case ($urandom_range(
        7
    ))
      0: return random_bits($urandom_range(IN_W, 1));
      1: return random_bits($urandom_range(IN_FRAC, 1));
      2: return ONE - random_bits($urandom_range(IN_FRAC / 2, 1));
      3: return ONE + random_bits($urandom_range(IN_FRAC, 1));
      4: return random_bits($urandom_range(4, 1));
      default: return random_bits(IN_FRAC) + 1;
    endcase
  endfunction

  task automatic drive(longint unsigned value, int gap_percent);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      valid <= 1'b0;
      x     <= 'x;
      @(posedge clk);
    end
    valid <= 1'b1;
    x     <= IN_W'(value);
    tag   <= TAG_W'($urandom());
    @(posedge clk);
  endtask

  task automatic drive_random(int count, int gap_percent);
    repeat (count) drive(random_operand(), gap_percent);
  endtask

  longint unsigned edges[$];

  initial begin
    done  = 1'b0;
    rst_n = 1'b0;
    valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // edge values back to back
    edges = '{0, 1, 2, 3, ONE, ONE - 1, ONE + 1, IN_MAX};
    for (int b = 1; b < IN_FRAC; b++) begin
      edges.push_back(64'd1 << b);
      edges.push_back((64'd1 << b) - 1);
      edges.push_back((64'd1 << b) + 1);
    end
    foreach (edges[i]) drive(edges[i], 0);

    // every input
    if (EXHAUSTIVE) begin
      for (longint unsigned value = 0; value <= IN_MAX; value++) begin
        drive(value, 0);
      end
    end

    // random inputs with random gaps, then at full rate
    drive_random(RANDOM_COUNT / 2, 30);
    drive_random(RANDOM_COUNT / 2, 0);

    // reset in mid traffic, inputs during reset, and an input in the first cycle after it
    drive_random(LATENCY / 2, 0);
    rst_n <= 1'b0;
    drive_random(2, 0);
    rst_n <= 1'b1;
    drive_random(4 * LATENCY, 10);

    valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) begin
      error_count++;
      $error("log: %0d results missing at the end", expected.size());
    end
    $display("lrp_log IN_FRAC=%0d OUT_FRAC=%0d OUT_W=%0d: worst error %.4f LSB (%.3e) at x=%0d",
             IN_FRAC, OUT_FRAC, OUT_W, worst / OUT_LSB, worst, worst_x);
    done = 1'b1;
  end

  // accuracy against the real logarithm
  task automatic check_accuracy(longint unsigned value, longint unsigned y);
    real exact, error;
    if (value == 0 || value > ONE) return;
    exact = -$ln(real'(value) / real'(ONE));
    if (y == Y_MAX) begin
      saturated_count++;
      if (exact < real'(Y_MAX) * OUT_LSB - TOLERANCE) begin
        error_count++;
        $error("log %0d: saturated although -ln(x) = %f", value, exact);
      end
      return;
    end
    error = real'(y) * OUT_LSB - exact;
    if (error < 0.0) error = -error;
    if (error > worst) begin
      worst   = error;
      worst_x = value;
    end
    if (error > TOLERANCE) begin
      error_count++;
      $error("log %0d: y=%0d is %e away from -ln(x) = %f", value, y, error, exact);
    end
  endtask

  // scoreboard, outputs are checked before the inputs of the same edge are taken
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (expected.size() > 0 && expected[0].due == cycle) begin
      automatic result_t e = expected.pop_front();
      check_count++;
      if (out_valid !== 1'b1) begin
        error_count++;
        $error("log %0d: no result at cycle %0d", e.x, cycle);
      end else if (out_y !== OUT_W'(e.y) || out_zero !== e.zero || out_tag !== e.tag) begin
        error_count++;
        $error("log %0d: got y=%0d zero=%0b tag=%0h, expected y=%0d zero=%0b tag=%0h", e.x, out_y,
               out_zero, out_tag, e.y, e.zero, e.tag);
      end else begin
        check_accuracy(e.x, 64'(out_y));
      end
    end else if (out_valid !== 1'b0 && cycle > 0) begin
      error_count++;
      $error("log: unexpected o_valid=%b at cycle %0d", out_valid, cycle);
    end

    if (rst_n !== 1'b1) begin
      expected.delete();
    end else if (valid) begin
      automatic result_t r = model(64'(x));
      r.tag = tag;
      r.due = cycle + 64'(LATENCY);
      expected.push_back(r);
    end
  end

endmodule
