module tb_lrp_ram_sp_harness #(
    parameter int DEPTH   = 2048,
    parameter int WIDTH   = 25,
    parameter int MAPPING = 2,
    parameter int CYCLES  = 20000
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   errors
);

  // MAPPING: 0 flop array, 1 fakeram7_256x32, 2 fakeram7_2048x39
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_W = (MAPPING == 1) ? 32 : 39;

  typedef struct {
    int               address;
    logic [WIDTH-1:0] value;
    bit               known;
    longint           due;
  } read_t;

  logic                en;
  logic                we;
  logic   [ADDR_W-1:0] addr;
  logic   [ WIDTH-1:0] wdata;
  logic   [ WIDTH-1:0] rdata;

  logic   [ WIDTH-1:0] model              [DEPTH];
  bit                  written            [DEPTH];
  read_t               pending            [    $];
  read_t               current;
  bit                  holding = 1'b0;
  longint              cycle = 0;
  int                  check_count = 0;
  int                  error_count = 0;
  logic                sweep_start = 1'b0;
  logic                sweep_done;

  assign checked = check_count;
  assign errors  = error_count;

  lrp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // stimulus, one access or idle cycle per call
  int hot_base = 0;

  function automatic int random_address();
    if ($urandom_range(1) == 0) begin
      return (hot_base + $urandom_range(3)) % DEPTH;
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  task automatic access (bit enable, bit write, int address);
    en    <= enable;
    we    <= enable ? write : 1'bx;
    addr  <= enable ? ADDR_W'(address) : 'x;
    wdata <= (enable && write) ? WIDTH'({$urandom(), $urandom()}) : 'x;
    @(posedge clk);
  endtask

  task automatic random_traffic(int cycles, int read_percent, int write_percent);
    repeat (cycles) begin
      int roll = $urandom_range(99);
      if ($urandom_range(63) == 0) hot_base = $urandom_range(DEPTH - 1);
      if (roll < read_percent) access (1'b1, 1'b0, random_address());
      else if (roll < read_percent + write_percent) access (1'b1, 1'b1, random_address());
      else access (1'b0, 1'b0, 0);
    end
  endtask

  initial begin
    done = 1'b0;
    en   = 1'b0;
    repeat (3) @(posedge clk);

    // reads of the random start contents, before any write
    for (int a = 0; a < 8; a++) access (1'b1, 1'b0, a);

    // fill every word, then read every word back to back
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b0, a);

    // write then read of one address, and read then write
    repeat (CYCLES / 16) begin
      automatic int a = random_address();
      access (1'b1, 1'b1, a);
      access (1'b1, 1'b0, a);
      access (1'b1, 1'b1, a);
      if ($urandom_range(1) == 0) access (1'b0, 1'b0, 0);
      access (1'b1, 1'b0, a);
    end

    // random mixes, with idle cycles and holds between reads
    random_traffic(CYCLES / 2, 40, 40);
    random_traffic(CYCLES / 4, 90, 10);
    random_traffic(CYCLES / 4, 10, 60);

    access (1'b0, 1'b0, 0);
    repeat (4) @(posedge clk);

    // storage seen through the hierarchy, to check the mapping and the spare bits
    sweep_start = 1'b1;
    wait (sweep_done === 1'b1);
    done = 1'b1;
  end

  if (MAPPING == 0) begin : g_view_flop
    initial begin
      sweep_done = 1'b0;
      wait (sweep_start === 1'b1);
      for (int a = 0; a < DEPTH; a++) begin
        if (written[a] && u_dut.g_flop.mem_r[a] !== model[a]) begin
          error_count++;
          $error("ram %0dx%0d: flop word %0d holds %h, expected %h", DEPTH, WIDTH, a,
                 u_dut.g_flop.mem_r[a], model[a]);
        end
      end
      sweep_done = 1'b1;
    end
  end else if (MAPPING == 1) begin : g_view_256x32
    initial begin
      sweep_done = 1'b0;
      wait (sweep_start === 1'b1);
      for (int a = 0; a < DEPTH; a++) begin
        if (written[a] && u_dut.g_macro_256x32.u_macro.mem[a] !== MACRO_W'(model[a])) begin
          error_count++;
          $error("ram %0dx%0d: macro word %0d holds %h, expected %h", DEPTH, WIDTH, a,
                 u_dut.g_macro_256x32.u_macro.mem[a], model[a]);
        end
      end
      sweep_done = 1'b1;
    end
  end else begin : g_view_2048x39
    initial begin
      sweep_done = 1'b0;
      wait (sweep_start === 1'b1);
      for (int a = 0; a < DEPTH; a++) begin
        if (written[a] && u_dut.g_macro_2048x39.u_macro.mem[a] !== MACRO_W'(model[a])) begin
          error_count++;
          $error("ram %0dx%0d: macro word %0d holds %h, expected %h", DEPTH, WIDTH, a,
                 u_dut.g_macro_2048x39.u_macro.mem[a], model[a]);
        end
      end
      sweep_done = 1'b1;
    end
  end

  // model and read checks; the read data of an access at edge n is seen at edge n + 2
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (pending.size() > 0 && pending[0].due == cycle) begin
      current = pending.pop_front();
      holding = 1'b1;
      if (!current.known) begin
        current.value = rdata;
        current.known = 1'b1;
      end else begin
        check_count++;
      end
    end

    if (holding && rdata !== current.value) begin
      error_count++;
      $error("ram %0dx%0d: read of word %0d gives %h, expected %h at cycle %0d", DEPTH, WIDTH,
             current.address, rdata, current.value, cycle);
    end

    if (en === 1'b1 && we === 1'b1) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end else if (en === 1'b1) begin
      automatic read_t r;
      r.address = int'(addr);
      r.value   = model[addr];
      r.known   = written[addr];
      r.due     = cycle + 2;
      pending.push_back(r);
    end
  end

endmodule
