module tb_lrp_ram_2p_harness #(
    parameter int DEPTH     = 64,
    parameter int WIDTH     = 181,
    parameter bit USE_MACRO = 1'b1,
    parameter int CYCLES    = 20000
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   same_address,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_W = 64;
  localparam int MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;

  if (USE_MACRO != (DEPTH * WIDTH > 4096)) begin : g_bad_mapping
    $error("tb_lrp_ram_2p_harness: %0d x %0d does not map as the test expects", DEPTH, WIDTH);
  end

  typedef struct {
    int               address;
    logic [WIDTH-1:0] value;
    bit               known;
    bit               collided;
    longint           due;
  } read_t;

  logic                we;
  logic   [ADDR_W-1:0] waddr;
  logic   [ WIDTH-1:0] wdata;
  logic                re;
  logic   [ADDR_W-1:0] raddr;
  logic   [ WIDTH-1:0] rdata;

  logic   [ WIDTH-1:0] model              [DEPTH];
  bit                  written            [DEPTH];
  read_t               pending            [    $];
  longint              cycle = 0;
  int                  check_count = 0;
  int                  same_count = 0;
  int                  error_count = 0;
  logic                sweep_start = 1'b0;
  logic                sweep_done;

  assign checked      = check_count;
  assign same_address = same_count;
  assign errors       = error_count;

  lrp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // stimulus, one cycle per call
  int hot_base = 0;

  function automatic int random_address();
    if ($urandom_range(1) == 0) begin
      return (hot_base + $urandom_range(3)) % DEPTH;
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic access (bit write, int write_address, bit read, int read_address);
    we    <= write;
    waddr <= write ? ADDR_W'(write_address) : 'x;
    wdata <= write ? random_word() : 'x;
    re    <= read;
    raddr <= read ? ADDR_W'(read_address) : 'x;
    @(posedge clk);
  endtask

  task automatic random_traffic(int cycles, int read_percent, int write_percent, int same_percent);
    repeat (cycles) begin
      automatic bit write = $urandom_range(99) < write_percent;
      automatic bit read = $urandom_range(99) < read_percent;
      automatic int write_address = random_address();
      automatic int read_address = random_address();
      if ($urandom_range(63) == 0) hot_base = $urandom_range(DEPTH - 1);
      if ($urandom_range(99) < same_percent) read_address = write_address;
      access (write, write_address, read, read_address);
    end
  endtask

  // a delay line as lrp_xyz uses it: a write a cycle at the pointer, a read at the pointer less the distance
  task automatic delay_line(int cycles, int distance, int busy_percent);
    automatic int pointer = $urandom_range(DEPTH - 1);
    automatic bit busy[$];
    repeat (cycles) begin
      automatic bit write = $urandom_range(99) < busy_percent;
      automatic bit read = 1'b0;
      if (busy.size() == distance) read = busy.pop_front();
      access (write, pointer, read, (pointer + DEPTH - distance) % DEPTH);
      busy.push_back(write);
      pointer = (pointer + 1) % DEPTH;
    end
  endtask

  initial begin
    done = 1'b0;
    we   = 1'b0;
    re   = 1'b0;
    repeat (3) @(posedge clk);

    // reads of the random start contents, before any write
    for (int a = 0; a < 8; a++) access (1'b0, 0, 1'b1, a);

    // fill every word back to back, then read every word back to back while each is written again
    for (int a = 0; a < DEPTH; a++) access (1'b1, a, 1'b0, 0);
    for (int a = 0; a < DEPTH; a++) access (1'b0, 0, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) access (1'b1, a, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) access (1'b1, a, 1'b1, (a + 1) % DEPTH);

    // a write and a read of one address in one cycle, again and again, and the word read back after
    repeat (CYCLES / 16) begin
      automatic int a = random_address();
      access (1'b1, a, 1'b1, a);
      access (1'b1, a, 1'b1, a);
      if ($urandom_range(1) == 0) access (1'b0, 0, 1'b0, 0);
      access (1'b0, 0, 1'b1, a);
    end

    // delay lines of the queue's distance and of the shortest and longest ones
    delay_line(CYCLES / 8, DEPTH > 57 ? 57 : DEPTH - 1, 100);
    delay_line(CYCLES / 8, DEPTH > 57 ? 57 : DEPTH - 1, 60);
    delay_line(CYCLES / 16, 1, 70);
    delay_line(CYCLES / 16, DEPTH - 1, 70);

    // random mixes, with idle cycles between
    random_traffic(CYCLES / 4, 50, 50, 10);
    random_traffic(CYCLES / 8, 90, 90, 30);
    random_traffic(CYCLES / 8, 20, 70, 5);

    access (1'b0, 0, 1'b0, 0);
    repeat (4) @(posedge clk);

    // storage seen through the hierarchy, to check the mapping and the spare bits
    sweep_start = 1'b1;
    wait (sweep_done === 1'b1);
    done = 1'b1;
  end

  if (!USE_MACRO) begin : g_view_flop
    initial begin
      sweep_done = 1'b0;
      wait (sweep_start === 1'b1);
      for (int a = 0; a < DEPTH; a++) begin
        if (written[a] && u_dut.g_flop.mem_r[a] !== model[a]) begin
          error_count++;
          $error("ram %0dx%0d: flop word %0d holds %h, expected %h", DEPTH, WIDTH, a, u_dut.g_flop.mem_r[a], model[a]);
        end
      end
      sweep_done = 1'b1;
    end
  end else begin : g_view_macro
    logic [MACROS-1:0] slice_done = '0;

    assign sweep_done = &slice_done;

    for (genvar slice = 0; slice < MACROS; slice++) begin : g_slice
      initial begin
        wait (sweep_start === 1'b1);
        for (int a = 0; a < DEPTH; a++) begin
          automatic logic [MACRO_W-1:0] expected = MACRO_W'((MACROS * MACRO_W)'(model[a]) >> (slice * MACRO_W));
          automatic logic [MACRO_W-1:0] stored = u_dut.g_macro_64x64.g_slice[slice].u_macro.mem[a];
          if (written[a] && stored !== expected) begin
            error_count++;
            $error("ram %0dx%0d: macro %0d word %0d holds %h, expected %h", DEPTH, WIDTH, slice, a, stored, expected);
          end
        end
        slice_done[slice] = 1'b1;
      end
    end
  end

  // model and read checks; the read data of an access at edge n is seen at edge n + 1
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (pending.size() > 0 && pending[0].due == cycle) begin
      automatic read_t current = pending.pop_front();
      if (current.known) begin
        check_count++;
        if (current.collided) same_count++;
        if (rdata !== current.value) begin
          error_count++;
          $error("ram %0dx%0d: read of word %0d gives %h, expected %h%s at cycle %0d", DEPTH, WIDTH, current.address,
                 rdata, current.value, current.collided ? " (the old word)" : "", cycle);
        end
      end
    end

    if (re === 1'b1) begin
      automatic read_t r;
      r.address  = int'(raddr);
      r.value    = model[raddr];
      r.known    = written[raddr];
      r.collided = we === 1'b1 && waddr == raddr;
      r.due      = cycle + 1;
      pending.push_back(r);
    end

    if (we === 1'b1) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
  end

endmodule
