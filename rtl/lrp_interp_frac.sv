module lrp_interp_frac #(
    parameter int WIDTH = 16,
    parameter int FRAC_BITS = 8
) (
    input  logic                 i_clk,
    input  logic [    WIDTH-1:0] i_num,
    input  logic [    WIDTH-1:0] i_den,
    output logic [FRAC_BITS-1:0] o_quo
);

  if (FRAC_BITS < 2 || WIDTH < 1) begin : g_bad_param
    $error("lrp_interp_frac: FRAC_BITS must be at least 2");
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

    assign shifted = {rem_in, 1'b0};
    assign fits    = shifted >= {1'b0, den_in};

    always_ff @(posedge i_clk) begin
      quo_r[k] <= (quo_in << 1) | FRAC_BITS'(fits);
    end

    if (k < FRAC_BITS - 1) begin : g_rem
      always_ff @(posedge i_clk) begin
        rem_r[k] <= fits ? WIDTH'(shifted - {1'b0, den_in}) : WIDTH'(shifted);
        den_r[k] <= den_in;
      end
    end
  end

  assign o_quo = quo_r[FRAC_BITS-1];

endmodule
