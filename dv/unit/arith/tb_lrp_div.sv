module tb_lrp_div;

  localparam int CONFIGS = 4;
  localparam int WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int errors[CONFIGS];
  int minimum[CONFIGS] = '{20_000, 65_536, 10_000, 10_000};

  // default widths
  tb_lrp_div_harness #(
      .NUM_W       (32),
      .DEN_W       (16),
      .TAG_W       (4),
      .RANDOM_COUNT(40_000)
  ) u_default (
      .clk    (clk),
      .done   (done[0]),
      .checked(checked[0]),
      .errors (errors[0])
  );

  // every operand pair
  tb_lrp_div_harness #(
      .NUM_W       (8),
      .DEN_W       (8),
      .TAG_W       (1),
      .RANDOM_COUNT(2_000),
      .EXHAUSTIVE  (1'b1)
  ) u_small (
      .clk    (clk),
      .done   (done[1]),
      .checked(checked[1]),
      .errors (errors[1])
  );

  // divisor wider than the numerator
  tb_lrp_div_harness #(
      .NUM_W       (12),
      .DEN_W       (20),
      .TAG_W       (2),
      .RANDOM_COUNT(20_000)
  ) u_wide_den (
      .clk    (clk),
      .done   (done[2]),
      .checked(checked[2]),
      .errors (errors[2])
  );

  // widest divisor
  tb_lrp_div_harness #(
      .NUM_W       (40),
      .DEN_W       (31),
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
      $display("tb_lrp_div: config %0d checked %0d results, %0d errors", i, checked[i], errors[i]);
      if (errors[i] != 0 || checked[i] < minimum[i]) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_div: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
