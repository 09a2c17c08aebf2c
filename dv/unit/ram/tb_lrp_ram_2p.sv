module tb_lrp_ram_2p;

  localparam int CONFIGS = 6;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int MIN_CHECKED = 10_000;
  localparam int MIN_SAME_ADDRESS = 1_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [CONFIGS-1:0] done;
  int checked[CONFIGS];
  int same_address[CONFIGS];
  int errors[CONFIGS];

  // side queue of lrp_xyz, three macros
  tb_lrp_ram_2p_harness #(
      .DEPTH    (64),
      .WIDTH    (181),
      .USE_MACRO(1'b1)
  ) u_xyz_side (
      .clk         (clk),
      .done        (done[0]),
      .checked     (checked[0]),
      .same_address(same_address[0]),
      .errors      (errors[0])
  );

  // two whole macros, and two with 63 spare bits
  tb_lrp_ram_2p_harness #(
      .DEPTH    (64),
      .WIDTH    (128),
      .USE_MACRO(1'b1)
  ) u_macro_full (
      .clk         (clk),
      .done        (done[1]),
      .checked     (checked[1]),
      .same_address(same_address[1]),
      .errors      (errors[1])
  );

  tb_lrp_ram_2p_harness #(
      .DEPTH    (64),
      .WIDTH    (65),
      .USE_MACRO(1'b1)
  ) u_macro_spare (
      .clk         (clk),
      .done        (done[2]),
      .checked     (checked[2]),
      .same_address(same_address[2]),
      .errors      (errors[2])
  );

  // macros at a depth that is not a power of two
  tb_lrp_ram_2p_harness #(
      .DEPTH    (40),
      .WIDTH    (120),
      .USE_MACRO(1'b1)
  ) u_macro_odd (
      .clk         (clk),
      .done        (done[3]),
      .checked     (checked[3]),
      .same_address(same_address[3]),
      .errors      (errors[3])
  );

  // flop arrays, the larger at exactly 4,096 bits
  tb_lrp_ram_2p_harness #(
      .DEPTH    (64),
      .WIDTH    (64),
      .USE_MACRO(1'b0)
  ) u_flop_limit (
      .clk         (clk),
      .done        (done[4]),
      .checked     (checked[4]),
      .same_address(same_address[4]),
      .errors      (errors[4])
  );

  tb_lrp_ram_2p_harness #(
      .DEPTH    (12),
      .WIDTH    (5),
      .USE_MACRO(1'b0)
  ) u_flop_small (
      .clk         (clk),
      .done        (done[5]),
      .checked     (checked[5]),
      .same_address(same_address[5]),
      .errors      (errors[5])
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
      $display(
          "tb_lrp_ram_2p: config %0d checked %0d reads, %0d of them of an address written in the same cycle, %0d errors",
          i, checked[i], same_address[i], errors[i]);
      if (errors[i] != 0 || checked[i] < MIN_CHECKED || same_address[i] < MIN_SAME_ADDRESS) begin
        failures++;
      end
    end
    if (failures != 0) begin
      $error("tb_lrp_ram_2p: FAIL");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
