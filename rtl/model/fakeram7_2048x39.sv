module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int WORDS = 2048;
  localparam int BITS = 39;

  logic [BITS-1:0] mem[WORDS];

  function automatic logic [BITS-1:0] noise();
    return BITS'({$urandom(), $urandom()});
  endfunction

  // random start contents, so that no reader can rely on them
  initial begin
    for (int i = 0; i < WORDS; i++) begin
      mem[i] = noise();
    end
    rd_out = noise();
  end

  // read data is defined only in the cycle after a read, so rd_out carries noise otherwise
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= noise();
    end
  end

  a_access_known :
  assert property (@(posedge clk) ce_in === 1'b1 |-> !$isunknown({we_in, addr_in}));

endmodule
