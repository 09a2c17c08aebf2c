module lrp_hist_fifo #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 32,
    parameter int PUSHES = 4
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [     PUSHES-1:0]            i_push,
    input  logic [     PUSHES-1:0][WIDTH-1:0] i_data,
    input  logic                              i_pop,
    output logic [      WIDTH-1:0]            o_data,
    output logic                              o_empty,
    output logic [$clog2(DEPTH):0]            o_level
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LEVEL_W = ADDR_W + 1;
  localparam int COUNT_W = $clog2(PUSHES + 1);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0 || PUSHES < 1 || PUSHES > DEPTH) begin : g_bad_param
    $error("lrp_hist_fifo: DEPTH must be a power of two of at least 2 and at least PUSHES");
  end

  logic [ ADDR_W-1:0]             tail_r;
  logic [ ADDR_W-1:0]             read_ptr_r;
  logic [LEVEL_W-1:0]             level_r;
  logic [LEVEL_W-1:0]             stored_r;
  logic [LEVEL_W-1:0]             room;
  logic                           pop;

  // slots are handed out in lane order at the push; a push beyond the room is dropped and flagged below
  logic [ PUSHES-1:0]             accept;
  logic [ PUSHES-1:0][ADDR_W-1:0] slot;
  logic [COUNT_W-1:0]             push_count;

  assign room = LEVEL_W'(DEPTH) - level_r;
  assign pop  = i_pop && level_r != '0;

  always_comb begin
    logic [LEVEL_W-1:0] seen;
    seen = '0;
    push_count = '0;
    for (int lane = 0; lane < PUSHES; lane++) begin
      accept[lane] = i_push[lane] && seen < room;
      slot[lane]   = tail_r + ADDR_W'(seen);
      if (i_push[lane]) begin
        seen = seen + 1'b1;
      end
      if (accept[lane]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  // staging: the pushes of a cycle are written into the storage one cycle later, so that the
  // port timing does not reach the storage write enables
  logic [ PUSHES-1:0]             stage_valid_r;
  logic [ PUSHES-1:0][ADDR_W-1:0] stage_slot_r;
  logic [ PUSHES-1:0][ WIDTH-1:0] stage_data_r;
  logic [COUNT_W-1:0]             stage_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_count_r <= '0;
    end else begin
      stage_valid_r <= accept;
      stage_count_r <= push_count;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_slot_r <= slot;
    stage_data_r <= i_data;
  end

  // pointers; level counts the staged entries, stored only those in the storage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r     <= '0;
      read_ptr_r <= '0;
      level_r    <= '0;
      stored_r   <= '0;
    end else begin
      tail_r <= tail_r + ADDR_W'(push_count);
      if (pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      level_r  <= level_r + LEVEL_W'(push_count) - LEVEL_W'(pop);
      stored_r <= stored_r + LEVEL_W'(stage_count_r) - LEVEL_W'(pop);
    end
  end

  // storage
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < PUSHES; lane++) begin
      if (stage_valid_r[lane]) begin
        mem_r[stage_slot_r[lane]] <= stage_data_r[lane];
      end
    end
  end

  // head, taken from the staging when the storage holds nothing older
  logic [WIDTH-1:0] stage_first;

  always_comb begin
    stage_first = stage_data_r[PUSHES-1];
    for (int lane = PUSHES - 2; lane >= 0; lane--) begin
      if (stage_valid_r[lane]) begin
        stage_first = stage_data_r[lane];
      end
    end
  end

  assign o_data  = stored_r != '0 ? mem_r[read_ptr_r] : stage_first;
  assign o_empty = level_r == '0;
  assign o_level = level_r;

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] requested;

  always_comb begin
    requested = '0;
    for (int lane = 0; lane < PUSHES; lane++) begin
      requested = requested + COUNT_W'(i_push[lane]);
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_push, i_pop}));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) LEVEL_W'(requested) <= room);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pop |-> level_r != '0);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) level_r <= LEVEL_W'(DEPTH));

  a_level_covers_stage :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      level_r == stored_r + LEVEL_W'(stage_count_r));

  logic [ADDR_W-1:0] level_end;

  assign level_end = read_ptr_r + ADDR_W'(level_r);

  a_level_matches_pointers :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) level_end == tail_r);

  a_stage_first_at_read :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      stored_r == '0 && stage_valid_r != '0 |-> stage_slot_r[0] == read_ptr_r ||
      !stage_valid_r[0]);
`endif

endmodule
