module lrp_ram_ecc
  import lrp_pkg::*;
  import lrp_ecc_pkg::*;
#(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 25
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_en,
    input  logic                                   i_we,
    input  logic [              $clog2(DEPTH)-1:0] i_addr,
    input  logic [                      WIDTH-1:0] i_wdata,
    input  logic [WIDTH+ecc_check_bits(WIDTH)-1:0] i_flip,
    output logic [                      WIDTH-1:0] o_rdata,
    output logic                                   o_ce,
    output logic                                   o_ue,
    output logic                                   o_rvalid
);

  localparam int CHECK_W = ecc_check_bits(WIDTH);
  localparam int CODE_W = WIDTH + CHECK_W;

  if (WIDTH != 25 && WIDTH != 21 && WIDTH != 32) begin : g_bad_param
    $error("lrp_ram_ecc: no code for %0d data bits", WIDTH);
  end

  typedef logic [CHECK_W-1:0][WIDTH-1:0] rows_t;

  // lint waiver: the tables are padded to the widest code, whose upper bits a narrower width leaves unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rows_t code_rows();
    rows_t rows;
    logic [ECC_CODE_MAX-1:0] mask;
    for (int i = 0; i < CHECK_W; i++) begin
      mask = '0;
      case (WIDTH)
        25: mask[24:0] = ECC_ROWS_25[i];
        21: mask[20:0] = ECC_ROWS_21[i];
        default: mask[31:0] = ECC_ROWS_32[i];
      endcase
      rows[i] = mask[WIDTH-1:0];
    end
    return rows;
  endfunction

  function automatic logic [CHECK_W-1:0] code_inv();
    logic [ECC_CODE_MAX-1:0] mask;
    mask = '0;
    case (WIDTH)
      25: mask[5:0] = ECC_INV_25;
      21: mask[5:0] = ECC_INV_21;
      default: mask[6:0] = ECC_INV_32;
    endcase
    return mask[CHECK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam rows_t ROWS = code_rows();
  localparam logic [CHECK_W-1:0] INV = code_inv();

  // bit s set when syndrome s is a column of the check matrix
  function automatic logic [2**CHECK_W-1:0] code_columns();
    logic [2**CHECK_W-1:0] columns;
    logic [CHECK_W-1:0] column;
    columns = '0;
    for (int i = 0; i < CHECK_W; i++) begin
      columns[2**i] = 1'b1;
    end
    for (int j = 0; j < WIDTH; j++) begin
      for (int i = 0; i < CHECK_W; i++) begin
        column[i] = ROWS[i][j];
      end
      columns[column] = 1'b1;
    end
    return columns;
  endfunction

  localparam logic [2**CHECK_W-1:0] COLUMNS = code_columns();
  localparam logic [2**CHECK_W-1:0] UNCORRECTABLE = ~COLUMNS & ~(2 ** CHECK_W)'(1);

  function automatic logic [CHECK_W-1:0] check_of(input logic [WIDTH-1:0] data);
    logic [CHECK_W-1:0] check;
    for (int i = 0; i < CHECK_W; i++) begin
      check[i] = ^(data & ROWS[i]) ^ INV[i];
    end
    return check;
  endfunction

  // encode
  logic [CODE_W-1:0] code_wdata;
  logic [CODE_W-1:0] code_rdata;

  assign code_wdata = {check_of(i_wdata), i_wdata} ^ i_flip;

  lrp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(code_wdata),
      .o_rdata(code_rdata)
  );

  // read pipeline: macro output register in t + 2, decode register in t + 3
  logic read_1_r;
  logic read_2_r;

  // The read pipeline is reset, so that no read valid of the power-up state or of a read cut off by a reset
  // reaches a counter after the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_1_r <= 1'b0;
      read_2_r <= 1'b0;
      o_rvalid <= 1'b0;
    end else begin
      read_1_r <= i_en && !i_we;
      read_2_r <= read_1_r;
      o_rvalid <= read_2_r;
    end
  end

  // decode
  logic [  WIDTH-1:0] read_data;
  logic [CHECK_W-1:0] syndrome;
  logic [  WIDTH-1:0] data_hit;
  logic               corrected;
  logic               uncorrectable;

  assign read_data = code_rdata[WIDTH-1:0];
  assign syndrome  = check_of(read_data) ^ code_rdata[CODE_W-1:WIDTH];

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      data_hit[j] = 1'b1;
      for (int i = 0; i < CHECK_W; i++) begin
        data_hit[j] &= syndrome[i] == ROWS[i][j];
      end
    end
  end

  // the flags come from tables of all syndromes rather than from data_hit, which saves the wide OR
  assign corrected     = COLUMNS[syndrome];
  assign uncorrectable = UNCORRECTABLE[syndrome];

  // held until the next read's data
  always_ff @(posedge i_clk) begin
    if (read_2_r) begin
      o_rdata <= read_data ^ data_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ce <= 1'b0;
      o_ue <= 1'b0;
    end else if (read_2_r) begin
      o_ce <= corrected;
      o_ue <= uncorrectable;
    end
  end

`ifndef SYNTHESIS
  a_flags_known :
  assert property (@(posedge i_clk) o_rvalid |-> !$isunknown({o_ce, o_ue}));

  a_flags_exclusive :
  assert property (@(posedge i_clk) o_rvalid |-> !(o_ce && o_ue));

  a_flip_known :
  assert property (@(posedge i_clk) i_en && i_we |-> !$isunknown({i_wdata, i_flip}));

  a_one_correction :
  assert property (@(posedge i_clk) read_2_r |-> $onehot0(
      data_hit
  ) && (data_hit == '0 || corrected));
`endif

endmodule
