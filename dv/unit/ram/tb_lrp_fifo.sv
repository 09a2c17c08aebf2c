module tb_lrp_fifo;

  localparam int CONFIGS = 3;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int errors[CONFIGS];
  int full_cycles[CONFIGS];

  tb_lrp_fifo_harness #(
      .WIDTH (1),
      .DEPTH (2),
      .CYCLES(20_000)
  ) u_two (
      .clk        (clk),
      .done       (done[0]),
      .checked    (checked[0]),
      .errors     (errors[0]),
      .full_cycles(full_cycles[0])
  );

  tb_lrp_fifo_harness #(
      .WIDTH (8),
      .DEPTH (4),
      .CYCLES(20_000)
  ) u_four (
      .clk        (clk),
      .done       (done[1]),
      .checked    (checked[1]),
      .errors     (errors[1]),
      .full_cycles(full_cycles[1])
  );

  tb_lrp_fifo_harness #(
      .WIDTH (40),
      .DEPTH (32),
      .CYCLES(40_000)
  ) u_bank (
      .clk        (clk),
      .done       (done[2]),
      .checked    (checked[2]),
      .errors     (errors[2]),
      .full_cycles(full_cycles[2])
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
      $display("tb_lrp_fifo: config %0d checked %0d cycles, %0d full, %0d errors", i, checked[i],
               full_cycles[i], errors[i]);
      if (errors[i] != 0 || checked[i] < 20_000 || full_cycles[i] < 100) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_fifo: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
