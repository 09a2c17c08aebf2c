module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 64;
  localparam int BITS = 64;

  logic [BITS-1:0] mem[WORDS];

  function automatic logic [BITS-1:0] noise();
    return {$urandom(), $urandom()};
  endfunction

  // random start contents, so that no reader can rely on them
  initial begin
    for (int i = 0; i < WORDS; i++) begin
      mem[i] = noise();
    end
    rdata_out = noise();
  end

  // masked write on the rising edge of wclk
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The read samples the array at the rising edge of rclk, before a write of the same edge lands, so a read
  // of the address being written returns the old word. rdata_out is defined only in the cycle after a read.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= noise();
    end
  end

  a_read_known :
  assert property (@(posedge rclk) ren_in === 1'b1 |-> !$isunknown(raddr_in));

  a_write_known :
  assert property (@(posedge wclk) wen_in === 1'b1 |-> !$isunknown({waddr_in, wmask_in}));

endmodule
