module tb_lrp_sqrt_harness #(
    parameter int IN_W         = 32,
    parameter int TAG_W        = 4,
    parameter int RANDOM_COUNT = 20000,
    parameter bit EXHAUSTIVE   = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   errors
);

  localparam int OUT_W = IN_W / 2;
  localparam int LATENCY = OUT_W;
  localparam longint unsigned IN_MAX = (64'd1 << IN_W) - 1;
  localparam longint unsigned ROOT_MAX = (64'd1 << OUT_W) - 1;

  typedef struct {
    longint unsigned  x;
    logic [TAG_W-1:0] tag;
    longint unsigned  root;
    longint           due;
  } result_t;

  logic                rst_n;
  logic                valid;
  logic    [ IN_W-1:0] x;
  logic    [TAG_W-1:0] tag;
  logic                out_valid;
  logic    [OUT_W-1:0] out_root;
  logic    [TAG_W-1:0] out_tag;

  result_t             expected        [$];
  longint              cycle = 0;
  int                  check_count = 0;
  int                  error_count = 0;

  assign checked = check_count;
  assign errors  = error_count;

  lrp_sqrt #(
      .IN_W (IN_W),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_x    (x),
      .i_tag  (tag),
      .o_valid(out_valid),
      .o_root (out_root),
      .o_tag  (out_tag)
  );

  // reference model, a floating-point estimate corrected to the exact integer root
  function automatic longint unsigned model_root(longint unsigned value);
    longint unsigned r = longint'($floor($sqrt(real'(value))));
    while (r * r > value) r--;
    while ((r + 1) * (r + 1) <= value) r++;
    return r;
  endfunction

  // stimulus
  function automatic longint unsigned random_bits(int width);
    longint unsigned value = {$urandom(), $urandom()};
    return value & ((64'd1 << width) - 1);
  endfunction

  function automatic longint unsigned random_square_near();
    longint unsigned r = random_bits($urandom_range(OUT_W, 1));
    longint unsigned s = r * r;
    case ($urandom_range(
        2
    ))
      0: return s;
      1: return (s == 0) ? 0 : s - 1;
      default: return (s == IN_MAX) ? s : s + 1;
    endcase
  endfunction

  function automatic longint unsigned random_operand();
    case ($urandom_range(
        5
    ))
      0: return random_square_near();
      1: return random_bits($urandom_range(IN_W, 1));
      2: return IN_MAX - random_bits($urandom_range(8, 1));
      default: return random_bits(IN_W);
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
    edges = '{0, 1, 2, 3, 4, 5, IN_MAX, IN_MAX - 1, ROOT_MAX * ROOT_MAX, ROOT_MAX * ROOT_MAX - 1};
    for (int b = 0; b < IN_W; b++) begin
      edges.push_back(64'd1 << b);
      edges.push_back((64'd1 << b) - 1);
    end
    foreach (edges[i]) drive(edges[i], 0);

    // every input of a narrow root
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
    drive_random(2 * LATENCY, 10);

    valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) begin
      error_count++;
      $error("sqrt: %0d results missing at the end", expected.size());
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
        $error("sqrt %0d: no result at cycle %0d", e.x, cycle);
      end else if (out_root !== OUT_W'(e.root) || out_tag !== e.tag) begin
        error_count++;
        $error("sqrt %0d: got %0d tag %0h, expected %0d tag %0h", e.x, out_root, out_tag, e.root,
               e.tag);
      end
    end else if (out_valid !== 1'b0 && cycle > 0) begin
      error_count++;
      $error("sqrt: unexpected o_valid=%b at cycle %0d", out_valid, cycle);
    end

    if (rst_n !== 1'b1) begin
      expected.delete();
    end else if (valid) begin
      automatic result_t r;
      r.x    = 64'(x);
      r.tag  = tag;
      r.root = model_root(64'(x));
      r.due  = cycle + 64'(LATENCY);
      expected.push_back(r);
    end
  end

endmodule
