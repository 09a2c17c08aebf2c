module tb_lrp_ram_ecc_harness
  import lrp_ecc_pkg::*;
#(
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

  // MAPPING: 1 fakeram7_256x32, 2 fakeram7_2048x39
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CHECK_W = WIDTH > 26 ? 7 : 6;
  localparam int CODE_W = WIDTH + CHECK_W;
  localparam int READ_LAT = 3;

  typedef logic [CODE_W-1:0] code_t;
  typedef logic [WIDTH-1:0] data_t;

  typedef struct {
    int     address;
    data_t  data;
    bit     ce;
    bit     ue;
    longint due;
  } read_t;

  logic                rst_n;
  logic                en;
  logic                we;
  logic   [ADDR_W-1:0] addr;
  data_t               wdata;
  code_t               flip;
  data_t               rdata;
  logic                ce;
  logic                ue;
  logic                rvalid;

  code_t               stored          [DEPTH];
  bit                  written         [DEPTH];
  read_t               pending         [    $];
  read_t               current;
  bit                  holding = 1'b0;
  longint              cycle = 0;
  int                  check_count = 0;
  int                  error_count = 0;

  assign checked = check_count;
  assign errors  = error_count;

  lrp_ram_ecc #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_en    (en),
      .i_we    (we),
      .i_addr  (addr),
      .i_wdata (wdata),
      .i_flip  (flip),
      .o_rdata (rdata),
      .o_ce    (ce),
      .o_ue    (ue),
      .o_rvalid(rvalid)
  );

  // reference code, built column by column from the generated masks
  code_t columns[CODE_W];

  function automatic data_t table_row(int i);
    logic [31:0] row;
    row = '0;
    if (WIDTH == 25) row[24:0] = ECC_ROWS_25[i];
    else if (WIDTH == 21) row[20:0] = ECC_ROWS_21[i];
    else row = ECC_ROWS_32[i];
    return row[WIDTH-1:0];
  endfunction

  function automatic logic [CHECK_W-1:0] table_inv();
    logic [6:0] inv;
    inv = '0;
    if (WIDTH == 25) inv[5:0] = ECC_INV_25;
    else if (WIDTH == 21) inv[5:0] = ECC_INV_21;
    else inv = ECC_INV_32;
    return inv[CHECK_W-1:0];
  endfunction

  initial begin
    for (int j = 0; j < CODE_W; j++) begin
      columns[j] = '0;
      for (int i = 0; i < CHECK_W; i++) begin
        if (j < WIDTH) columns[j][i] = table_row(i) [j];
        else columns[j][i] = (j - WIDTH == i);
      end
    end
  end

  function automatic logic [CHECK_W-1:0] syndrome_of(code_t word);
    logic [CHECK_W-1:0] s;
    s = table_inv();
    for (int j = 0; j < CODE_W; j++) begin
      if (word[j]) s ^= columns[j][CHECK_W-1:0];
    end
    return s;
  endfunction

  function automatic code_t encode(data_t data);
    code_t word;
    word = CODE_W'(data);
    word[CODE_W-1:WIDTH] = syndrome_of(word);
    return word;
  endfunction

  function automatic void decode(code_t word, output data_t data, output bit corrected,
                                 output bit uncorrectable);
    logic [CHECK_W-1:0] s;
    int position;
    s = syndrome_of(word);
    position = -1;
    for (int j = 0; j < CODE_W; j++) begin
      if (s == columns[j][CHECK_W-1:0]) position = j;
    end
    if (position >= 0) word[position] = ~word[position];
    data = word[WIDTH-1:0];
    corrected = s != 0 && position >= 0;
    uncorrectable = s != 0 && position < 0;
  endfunction

  // stimulus, one access or idle cycle per call
  task automatic access (bit enable, bit write, int address, data_t data = '0, code_t mask = '0);
    en    <= enable;
    we    <= enable ? write : 1'bx;
    addr  <= enable ? ADDR_W'(address) : 'x;
    wdata <= (enable && write) ? data : 'x;
    flip  <= (enable && write) ? mask : '0;
    @(posedge clk);
  endtask

  function automatic data_t random_data();
    return data_t'({$urandom(), $urandom()});
  endfunction

  function automatic code_t random_flip(int errors_wanted);
    code_t mask;
    mask = '0;
    while ($countones(mask) < errors_wanted) mask[$urandom_range(CODE_W-1)] = 1'b1;
    return mask;
  endfunction

  // a written word and a read of it, with what the specification gives for the error
  task automatic flip_case(int address, code_t mask, bit through_array);
    data_t data;
    data_t expect_data;
    code_t word;
    data = random_data();
    if (through_array) begin
      access (1'b1, 1'b1, address, data);
      access (1'b0, 1'b0, 0);
      flip_stored(address, mask);
    end else begin
      access (1'b1, 1'b1, address, data, mask);
    end
    access (1'b1, 1'b0, address);
    word = encode(data) ^ mask;
    expect_data = $countones(mask) == 2 ? word[WIDTH-1:0] : data;
    expect_read(address, expect_data, $countones(mask) == 1, $countones(mask) == 2);
  endtask

  // the macro's array is changed and checked by the view of the mapping in use
  event  array_flip;
  int    flip_address;
  code_t flip_mask;
  event  array_sweep;
  bit    sweep_done = 1'b0;

  task automatic flip_stored(int address, code_t mask);
    stored[address] ^= mask;
    flip_address = address;
    flip_mask = mask;
    ->array_flip;
  endtask

  // the read queued by the checker is compared with the stated result too
  read_t spec_reads[$];

  task automatic expect_read(int address, data_t data, bit corrected, bit uncorrectable);
    read_t r;
    r.address = address;
    r.data = data;
    r.ce = corrected;
    r.ue = uncorrectable;
    r.due = 0;
    spec_reads.push_back(r);
  endtask

  task automatic random_traffic(int cycles, int read_percent, int write_percent);
    repeat (cycles) begin
      int roll = $urandom_range(99);
      int address = $urandom_range(DEPTH - 1);
      if (roll < read_percent) begin
        access (1'b1, 1'b0, address);
      end else if (roll < read_percent + write_percent) begin
        access (1'b1, 1'b1, address, random_data(), random_flip(
                $urandom_range(3) == 0 ? $urandom_range(2) : 0));
      end else begin
        access (1'b0, 1'b0, 0);
      end
    end
  endtask

  initial begin
    int case_count;
    data_t data;
    done  = 1'b0;
    rst_n = 1'b0;
    en    = 1'b0;
    flip  = '0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // every single and double error, through the write and through the array
    for (int pass = 0; pass < 2; pass++) begin
      case_count = 0;
      for (int a = 0; a < CODE_W; a++) begin
        flip_case(case_count++ % DEPTH, code_t'(1) << a, pass == 1);
        for (int b = a + 1; b < CODE_W; b++) begin
          flip_case(case_count++ % DEPTH, (code_t'(1) << a) | (code_t'(1) << b), pass == 1);
        end
      end
      flip_case(case_count % DEPTH, '0, pass == 1);
    end

    // stored words of all zeros and all ones
    data = random_data();
    access (1'b1, 1'b1, 1, data, encode(data));
    access (1'b1, 1'b0, 1);
    expect_read(1, '0, 1'b0, 1'b1);
    data = random_data();
    access (1'b1, 1'b1, 2, data, ~encode(data));
    access (1'b1, 1'b0, 2);
    // with 25 data bits no mask makes the all-one word uncorrectable, and it decodes as a check bit error
    if (WIDTH == 25) expect_read(2, '1, 1'b1, 1'b0);
    else expect_read(2, '1, 1'b0, 1'b1);

    // fill, then random mixes with idle cycles, holds and stored errors
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b1, a, random_data());
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b0, a);
    random_traffic(CYCLES / 2, 40, 40);
    random_traffic(CYCLES / 4, 90, 10);
    random_traffic(CYCLES / 4, 10, 60);

    access (1'b0, 1'b0, 0);
    repeat (READ_LAT + 2) @(posedge clk);
    if (spec_reads.size() != 0) begin
      error_count++;
      $error("ram ecc %0dx%0d: %0d stated reads never checked", DEPTH, WIDTH, spec_reads.size());
    end
    ->array_sweep;
    wait (sweep_done);
    done = 1'b1;
  end

  // stored code words and zero spare bits, seen through the hierarchy
  function automatic void check_stored(int address, logic [38:0] word);
    if (written[address] && word !== 39'(stored[address])) begin
      error_count++;
      $error("ram ecc %0dx%0d: macro word %0d holds %h, expected %h", DEPTH, WIDTH, address, word,
             stored[address]);
    end
  endfunction

  if (MAPPING == 1) begin : g_view_256x32
    always @(array_flip) begin
      u_dut.u_ram.g_macro_256x32.u_macro.mem[flip_address] ^= 32'(flip_mask);
    end

    always @(array_sweep) begin
      for (int a = 0; a < DEPTH; a++) begin
        check_stored(a, 39'(u_dut.u_ram.g_macro_256x32.u_macro.mem[a]));
      end
      sweep_done = 1'b1;
    end
  end else begin : g_view_2048x39
    always @(array_flip) begin
      u_dut.u_ram.g_macro_2048x39.u_macro.mem[flip_address] ^= 39'(flip_mask);
    end

    always @(array_sweep) begin
      for (int a = 0; a < DEPTH; a++) begin
        check_stored(a, u_dut.u_ram.g_macro_2048x39.u_macro.mem[a]);
      end
      sweep_done = 1'b1;
    end
  end

  // reference model and checks; the read data of an access at edge n is seen at edge n + 3
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (pending.size() > 0 && pending[0].due == cycle) begin
      current = pending.pop_front();
      holding = 1'b1;
      check_count++;
      if (rvalid !== 1'b1) begin
        error_count++;
        $error("ram ecc %0dx%0d: o_rvalid low for the read of word %0d at cycle %0d", DEPTH, WIDTH,
               current.address, cycle);
      end
      if (spec_reads.size() > 0 && spec_reads[0].address == current.address) begin
        automatic read_t s = spec_reads.pop_front();
        if (s.data !== current.data || s.ce !== current.ce || s.ue !== current.ue) begin
          error_count++;
          $error(
              "ram ecc %0dx%0d: reference decode of word %0d gives %h ce %0b ue %0b, stated %h ce %0b ue %0b",
              DEPTH, WIDTH, current.address, current.data, current.ce, current.ue, s.data, s.ce,
              s.ue);
        end
      end
    end else if (rvalid !== 1'b0 && cycle > READ_LAT) begin
      error_count++;
      $error("ram ecc %0dx%0d: o_rvalid %b without a read due at cycle %0d", DEPTH, WIDTH, rvalid,
             cycle);
    end

    if (holding && (rdata !== current.data || ce !== current.ce || ue !== current.ue)) begin
      error_count++;
      $error(
          "ram ecc %0dx%0d: read of word %0d gives %h ce %b ue %b, expected %h ce %0b ue %0b at cycle %0d",
          DEPTH, WIDTH, current.address, rdata, ce, ue, current.data, current.ce, current.ue,
          cycle);
    end

    if (en === 1'b1 && we === 1'b1) begin
      stored[addr]  = encode(wdata) ^ flip;
      written[addr] = 1'b1;
    end else if (en === 1'b1) begin
      automatic read_t r;
      r.address = int'(addr);
      if (written[addr]) begin
        decode(stored[addr], r.data, r.ce, r.ue);
      end else begin
        r.data = 'x;
      end
      r.due = cycle + READ_LAT;
      pending.push_back(r);
    end
  end

endmodule
