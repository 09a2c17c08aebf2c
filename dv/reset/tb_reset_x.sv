`timescale 1ns / 1ps

module tb_reset_x;

  logic clk = 1'b0;
  always #0.938 clk = ~clk;

  // a long reset and a single cycle, each from unknown values
  logic long_done;
  int long_errors;
  int long_checks;
  logic single_done;
  int single_errors;
  int single_checks;

  lrp_reset_x_case #(
      .NAME        ("long reset"),
      .SINGLE_CYCLE(1'b0)
  ) u_long (
      .clk   (clk),
      .done  (long_done),
      .errors(long_errors),
      .checks(long_checks)
  );

  lrp_reset_x_case #(
      .NAME        ("single-cycle reset"),
      .SINGLE_CYCLE(1'b1)
  ) u_single (
      .clk   (clk),
      .done  (single_done),
      .errors(single_errors),
      .checks(single_checks)
  );

  initial begin
    wait (long_done === 1'b1 && single_done === 1'b1);
    $display("%0d checks, %0d errors", long_checks + single_checks, long_errors + single_errors);
    if (long_errors + single_errors == 0 && long_checks > 0 && single_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
