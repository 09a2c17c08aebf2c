module tb_lrp_log;

  localparam int CONFIGS = 5;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int errors[CONFIGS];
  int saturated[CONFIGS];
  real worst_error[CONFIGS];
  int minimum[CONFIGS] = '{131_072, 2_097_152, 512, 131_072, 20_000};
  int minimum_saturated[CONFIGS] = '{0, 1_000, 0, 0, 0};

  // default format, every input
  tb_lrp_log_harness #(
      .IN_FRAC     (16),
      .OUT_FRAC    (12),
      .OUT_W       (20),
      .TAG_W       (4),
      .RANDOM_COUNT(20_000),
      .EXHAUSTIVE  (1'b1)
  ) u_default (
      .clk        (clk),
      .done       (done[0]),
      .checked    (checked[0]),
      .errors     (errors[0]),
      .saturated  (saturated[0]),
      .worst_error(worst_error[0])
  );

  // narrow output that saturates, every input
  tb_lrp_log_harness #(
      .IN_FRAC     (20),
      .OUT_FRAC    (14),
      .OUT_W       (16),
      .TAG_W       (2),
      .RANDOM_COUNT(20_000),
      .EXHAUSTIVE  (1'b1)
  ) u_saturating (
      .clk        (clk),
      .done       (done[1]),
      .checked    (checked[1]),
      .errors     (errors[1]),
      .saturated  (saturated[1]),
      .worst_error(worst_error[1])
  );

  // short input, every input
  tb_lrp_log_harness #(
      .IN_FRAC     (8),
      .OUT_FRAC    (8),
      .OUT_W       (12),
      .TAG_W       (1),
      .RANDOM_COUNT(2_000),
      .EXHAUSTIVE  (1'b1)
  ) u_short (
      .clk        (clk),
      .done       (done[2]),
      .checked    (checked[2]),
      .errors     (errors[2]),
      .saturated  (saturated[2]),
      .worst_error(worst_error[2])
  );

  // finest output, every input
  tb_lrp_log_harness #(
      .IN_FRAC     (16),
      .OUT_FRAC    (16),
      .OUT_W       (24),
      .TAG_W       (3),
      .RANDOM_COUNT(20_000),
      .EXHAUSTIVE  (1'b1)
  ) u_fine (
      .clk        (clk),
      .done       (done[3]),
      .checked    (checked[3]),
      .errors     (errors[3]),
      .saturated  (saturated[3]),
      .worst_error(worst_error[3])
  );

  // long input
  tb_lrp_log_harness #(
      .IN_FRAC     (24),
      .OUT_FRAC    (12),
      .OUT_W       (20),
      .TAG_W       (5),
      .RANDOM_COUNT(20_000)
  ) u_long (
      .clk        (clk),
      .done       (done[4]),
      .checked    (checked[4]),
      .errors     (errors[4]),
      .saturated  (saturated[4]),
      .worst_error(worst_error[4])
  );

  // watchdog and verdict
  initial begin
    int cycles;
    int failures;
    cycles   = 0;
    failures = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: %0d cycles without finishing", cycles);
        $finish;
      end
    end
    for (int i = 0; i < CONFIGS; i++) begin
      $display("tb_lrp_log: config %0d checked %0d results, %0d saturated, %0d errors", i,
               checked[i], saturated[i], errors[i]);
      if (errors[i] != 0 || checked[i] < minimum[i] || saturated[i] < minimum_saturated[i]) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_log: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
