module lrp_upset_mon #(
    parameter int WORDS = 2048,
    parameter int BITS = 39,
    parameter int ADDR_W = 11
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [ADDR_W-1:0] addr_in,
    input longint cycle
);
  import lrp_upset_pkg::*;

  int id;
  bit write_seen;
  int write_word;

  initial id = upset.attach($sformatf("%m"), WORDS, BITS);

  // accesses as the macro takes them at the edge
  function automatic void take_edge(logic [38:0] value);
    write_seen = 0;
    if (ce_in === 1'b1 && we_in === 1'b0) upset.on_read(id, int'(addr_in), value, cycle);
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      upset.on_write(id, int'(addr_in), cycle);
      write_seen = 1;
      write_word = int'(addr_in);
    end
  endfunction

  // The stored word of a write is taken after the falling edge. Flips are applied half a quarter period later,
  // after the hook has settled the writes, and so away from every edge of the macro. The memory is reached by the
  // instance name of the macro in lrp_ram_sp, because Verilator resolves upward names by instance only.
  always @(posedge clk) take_edge(39'(u_macro.mem[addr_in]));

  always @(negedge clk) begin
    int word;
    logic [38:0] mask;
    if (write_seen) upset.on_stored(id, 39'(u_macro.mem[write_word]));
    #0.4;
    while (upset.next_flip(id, word, mask)) u_macro.mem[word] = u_macro.mem[word] ^ mask[BITS-1:0];
  end
endmodule

bind fakeram7_2048x39 lrp_upset_mon #(
    .WORDS(2048),
    .BITS(39),
    .ADDR_W(11)
) u_upset_mon (
    .clk(clk),
    .ce_in(ce_in),
    .we_in(we_in),
    .addr_in(addr_in),
    .cycle(tb_top.vif.cycle)
);

bind fakeram7_256x32 lrp_upset_mon #(
    .WORDS(256),
    .BITS(32),
    .ADDR_W(8)
) u_upset_mon (
    .clk(clk),
    .ce_in(ce_in),
    .we_in(we_in),
    .addr_in(addr_in),
    .cycle(tb_top.vif.cycle)
);
