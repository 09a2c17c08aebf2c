module tb_lrp_ram_ecc;

  localparam int CONFIGS = 4;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int errors[CONFIGS];

  // histogram sub-array of a receive bank
  tb_lrp_ram_ecc_harness #(
      .DEPTH  (2048),
      .WIDTH  (25),
      .MAPPING(2)
  ) u_hist (
      .clk    (clk),
      .done   (done[0]),
      .checked(checked[0]),
      .errors (errors[0])
  );

  // reference sub-array and dump buffer
  tb_lrp_ram_ecc_harness #(
      .DEPTH  (256),
      .WIDTH  (25),
      .MAPPING(1)
  ) u_ref (
      .clk    (clk),
      .done   (done[1]),
      .checked(checked[1]),
      .errors (errors[1])
  );

  // coefficient set
  tb_lrp_ram_ecc_harness #(
      .DEPTH  (256),
      .WIDTH  (21),
      .MAPPING(1)
  ) u_coef (
      .clk    (clk),
      .done   (done[2]),
      .checked(checked[2]),
      .errors (errors[2])
  );

  // calibration table copy
  tb_lrp_ram_ecc_harness #(
      .DEPTH  (2048),
      .WIDTH  (32),
      .MAPPING(2)
  ) u_table (
      .clk    (clk),
      .done   (done[3]),
      .checked(checked[3]),
      .errors (errors[3])
  );

  // watchdog and verdict
  initial begin
    int cycles;
    int failures;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_lrp_ram_ecc: seed %0d", seed);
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
      $display("tb_lrp_ram_ecc: config %0d checked %0d reads, %0d errors", i, checked[i],
               errors[i]);
      if (errors[i] != 0 || checked[i] < 5_000) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_ram_ecc: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
