module lrp_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_full,
    input  logic                   i_pop,
    output logic [      WIDTH-1:0] o_data,
    output logic                   o_empty,
    output logic [$clog2(DEPTH):0] o_level
);

  localparam int ADDR_W = $clog2(DEPTH);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0 || WIDTH < 1) begin : g_bad_param
    $error("lrp_fifo: DEPTH must be a power of two of at least 2");
  end

  logic [ADDR_W:0] write_ptr_r;
  logic [ADDR_W:0] read_ptr_r;
  logic            push;
  logic            pop;

  // a push into a full or a pop from an empty queue is dropped, and the assertions flag it
  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
    end else begin
      if (push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
    end
  end

  // storage
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[write_ptr_r[ADDR_W-1:0]] <= i_data;
    end
  end

  // status
  assign o_level = write_ptr_r - read_ptr_r;
  assign o_empty = write_ptr_r == read_ptr_r;
  assign o_full  = o_level[ADDR_W];
  assign o_data  = mem_r[read_ptr_r[ADDR_W-1:0]];

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_push, i_pop}));

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_push |-> !o_full);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pop |-> !o_empty);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_level <= (ADDR_W + 1)'(DEPTH));
`endif

endmodule
