module tb_lrp_ram_sp;

  localparam int CONFIGS = 8;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int errors[CONFIGS];

  // histogram sub-array on fakeram7_2048x39
  tb_lrp_ram_sp_harness #(
      .DEPTH  (2048),
      .WIDTH  (25),
      .MAPPING(2)
  ) u_hist (
      .clk    (clk),
      .done   (done[0]),
      .checked(checked[0]),
      .errors (errors[0])
  );

  // reference sub-array on fakeram7_256x32
  tb_lrp_ram_sp_harness #(
      .DEPTH  (256),
      .WIDTH  (25),
      .MAPPING(1)
  ) u_ref (
      .clk    (clk),
      .done   (done[1]),
      .checked(checked[1]),
      .errors (errors[1])
  );

  // full macro widths
  tb_lrp_ram_sp_harness #(
      .DEPTH  (2048),
      .WIDTH  (39),
      .MAPPING(2)
  ) u_full_2048x39 (
      .clk    (clk),
      .done   (done[2]),
      .checked(checked[2]),
      .errors (errors[2])
  );

  tb_lrp_ram_sp_harness #(
      .DEPTH  (256),
      .WIDTH  (32),
      .MAPPING(1)
  ) u_full_256x32 (
      .clk    (clk),
      .done   (done[3]),
      .checked(checked[3]),
      .errors (errors[3])
  );

  // depths that are not a power of two
  tb_lrp_ram_sp_harness #(
      .DEPTH  (1000),
      .WIDTH  (33),
      .MAPPING(2)
  ) u_odd_2048x39 (
      .clk    (clk),
      .done   (done[4]),
      .checked(checked[4]),
      .errors (errors[4])
  );

  tb_lrp_ram_sp_harness #(
      .DEPTH  (200),
      .WIDTH  (21),
      .MAPPING(1)
  ) u_odd_256x32 (
      .clk    (clk),
      .done   (done[5]),
      .checked(checked[5]),
      .errors (errors[5])
  );

  // flop arrays, the largest at exactly 4096 bits
  tb_lrp_ram_sp_harness #(
      .DEPTH  (128),
      .WIDTH  (32),
      .MAPPING(0)
  ) u_flop_limit (
      .clk    (clk),
      .done   (done[6]),
      .checked(checked[6]),
      .errors (errors[6])
  );

  tb_lrp_ram_sp_harness #(
      .DEPTH  (12),
      .WIDTH  (5),
      .MAPPING(0)
  ) u_flop_small (
      .clk    (clk),
      .done   (done[7]),
      .checked(checked[7]),
      .errors (errors[7])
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
      $display("tb_lrp_ram_sp: config %0d checked %0d reads, %0d errors", i, checked[i], errors[i]);
      if (errors[i] != 0 || checked[i] < 5_000) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_ram_sp: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
