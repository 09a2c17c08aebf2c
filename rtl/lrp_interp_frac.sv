module lrp_interp_frac #(
    parameter int WIDTH = 16,
    parameter int FRAC_BITS = 8
) (
    input  logic                 i_clk,
    input  logic [    WIDTH-1:0] i_num,
    input  logic [    WIDTH-1:0] i_den,
    output logic [FRAC_BITS-1:0] o_quo
);

  localparam int LOW_W = (WIDTH + 1) / 2;
  localparam int HIGH_W = WIDTH + 1 - LOW_W;

  if (FRAC_BITS < 2 || WIDTH < 2) begin : g_bad_param
    $error("lrp_interp_frac: FRAC_BITS and WIDTH must be at least 2");
  end

  // restoring steps of floor(num * 2^FRAC_BITS / den), valid for num < den
  logic [FRAC_BITS-2:0][    WIDTH-1:0] rem_r;
  logic [FRAC_BITS-2:0][    WIDTH-1:0] den_r;
  logic [FRAC_BITS-1:0][FRAC_BITS-1:0] quo_r;

  for (genvar k = 0; k < FRAC_BITS; k++) begin : g_step
    logic [    WIDTH-1:0] rem_in;
    logic [    WIDTH-1:0] den_in;
    logic [FRAC_BITS-1:0] quo_in;
    logic [      WIDTH:0] shifted;
    logic [      LOW_W:0] low;
    logic [     HIGH_W:0] high_keep;
    logic [     HIGH_W:0] high_borrow;
    logic                 fits;

    if (k == 0) begin : g_first
      assign rem_in = i_num;
      assign den_in = i_den;
      assign quo_in = '0;
    end else begin : g_next
      assign rem_in = rem_r[k-1];
      assign den_in = den_r[k-1];
      assign quo_in = quo_r[k-1];
    end

    // the upper half of the trial subtraction is taken for both borrows of the lower half
    assign shifted = {rem_in, 1'b0};
    assign low = {1'b0, shifted[LOW_W-1:0]} - {1'b0, den_in[LOW_W-1:0]};
    assign high_keep = {1'b0, shifted[WIDTH:LOW_W]} - {2'b00, den_in[WIDTH-1:LOW_W]};
    assign high_borrow = {1'b0, shifted[WIDTH:LOW_W]} - {2'b00, den_in[WIDTH-1:LOW_W]}
        - (HIGH_W + 1)'(1);
    assign fits = low[LOW_W] ? !high_borrow[HIGH_W] : !high_keep[HIGH_W];

    always_ff @(posedge i_clk) begin
      quo_r[k] <= (quo_in << 1) | FRAC_BITS'(fits);
    end

    if (k < FRAC_BITS - 1) begin : g_rem
      logic [HIGH_W-1:0] high;

      assign high = low[LOW_W] ? high_borrow[HIGH_W-1:0] : high_keep[HIGH_W-1:0];

      always_ff @(posedge i_clk) begin
        rem_r[k] <= fits ? WIDTH'({high, low[LOW_W-1:0]}) : WIDTH'(shifted);
        den_r[k] <= den_in;
      end
    end
  end

  assign o_quo = quo_r[FRAC_BITS-1];

endmodule
