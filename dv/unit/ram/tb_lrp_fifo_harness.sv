module tb_lrp_fifo_harness #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   errors,
    output int   full_cycles
);

  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] pop_data;
  logic               empty;
  logic [LEVEL_W-1:0] level;

  logic [  WIDTH-1:0] model           [$];
  int                 check_count = 0;
  int                 error_count = 0;
  int                 full_count = 0;

  assign checked     = check_count;
  assign errors      = error_count;
  assign full_cycles = full_count;

  lrp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (pop_data),
      .o_empty(empty),
      .o_level(level)
  );

  function automatic logic [WIDTH-1:0] random_data();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // one cycle of traffic, decided on the falling edge from the settled status
  task automatic step(int push_percent, int pop_percent);
    @(negedge clk);
    push      = !full && $urandom_range(99) < push_percent;
    pop       = !empty && $urandom_range(99) < pop_percent;
    push_data = push ? random_data() : 'x;
  endtask

  task automatic run(int cycles, int push_percent, int pop_percent);
    repeat (cycles) step(push_percent, pop_percent);
  endtask

  initial begin
    done  = 1'b0;
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // balanced, filling, draining and full-rate phases
    run(CYCLES / 4, 50, 50);
    run(CYCLES / 8, 90, 20);
    run(CYCLES / 8, 20, 90);
    run(CYCLES / 4, 100, 100);
    run(CYCLES / 8, 100, 60);
    run(CYCLES / 8, 30, 100);

    // reset with the queue part full, then a push in the first cycle after it
    run(DEPTH, 90, 10);
    @(negedge clk);
    rst_n = 1'b0;
    push = 1'b1;
    pop = 1'b0;
    push_data = random_data();
    @(negedge clk);
    rst_n = 1'b1;
    push = 1'b1;
    pop = 1'b0;
    push_data = random_data();
    run(CYCLES / 8, 60, 60);

    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
    repeat (2) @(posedge clk);
    done = 1'b1;
  end

  // model and checks
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      model.delete();
    end else if (!done) begin
      check_count++;
      if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH) ||
          level !== LEVEL_W'(model.size())) begin
        error_count++;
        $error("fifo %0dx%0d: empty=%b full=%b level=%0d with %0d entries", DEPTH, WIDTH, empty,
               full, level, model.size());
      end
      if (model.size() != 0 && pop_data !== model[0]) begin
        error_count++;
        $error("fifo %0dx%0d: head %h, expected %h", DEPTH, WIDTH, pop_data, model[0]);
      end
      if (full === 1'b1) full_count++;
      if (pop === 1'b1) void'(model.pop_front());
      if (push === 1'b1) model.push_back(push_data);
    end
  end

endmodule
