module tb_lrp_sqrt;

  localparam int CONFIGS = 4;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int errors[CONFIGS];
  int minimum[CONFIGS] = '{40_000, 65_536, 2_000, 20_000};

  // default width
  tb_lrp_sqrt_harness #(
      .IN_W        (32),
      .TAG_W       (4),
      .RANDOM_COUNT(40_000)
  ) u_default (
      .clk    (clk),
      .done   (done[0]),
      .checked(checked[0]),
      .errors (errors[0])
  );

  // every input
  tb_lrp_sqrt_harness #(
      .IN_W        (16),
      .TAG_W       (1),
      .RANDOM_COUNT(2_000),
      .EXHAUSTIVE  (1'b1)
  ) u_exhaustive (
      .clk    (clk),
      .done   (done[1]),
      .checked(checked[1]),
      .errors (errors[1])
  );

  // narrowest
  tb_lrp_sqrt_harness #(
      .IN_W        (4),
      .TAG_W       (2),
      .RANDOM_COUNT(2_000),
      .EXHAUSTIVE  (1'b1)
  ) u_narrow (
      .clk    (clk),
      .done   (done[2]),
      .checked(checked[2]),
      .errors (errors[2])
  );

  // widest
  tb_lrp_sqrt_harness #(
      .IN_W        (56),
      .TAG_W       (8),
      .RANDOM_COUNT(20_000)
  ) u_wide (
      .clk    (clk),
      .done   (done[3]),
      .checked(checked[3]),
      .errors (errors[3])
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
      $display("tb_lrp_sqrt: config %0d checked %0d results, %0d errors", i, checked[i], errors[i]);
      if (errors[i] != 0 || checked[i] < minimum[i]) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_sqrt: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
