module lrp_coinc_store
  import lrp_pkg::*;
#(
    localparam int ROW_W = $clog2(RX_CHANNELS)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_write,
    input  logic        [ROW_W-1:0] i_write_row,
    input  coinc_list_t             i_write_list,
    input  logic                    i_write_mark,
    input  logic                    i_read,
    input  logic        [ROW_W-1:0] i_read_row,
    output coinc_list_t             o_read_list,
    output logic                    o_read_mark,
    output logic                    o_read_written
);

  localparam int ENTRY_W = COINC_RANGE_W + 1;

  // one array per rank, 64 x 23 bits each
  logic [CANDIDATES-1:0][ENTRY_W-1:0] read_entry;

  for (genvar rank = 0; rank < CANDIDATES; rank++) begin : g_rank
    logic [ENTRY_W-1:0] row_r[RX_CHANNELS];

    always_ff @(posedge i_clk) begin
      if (i_write) begin
        row_r[i_write_row] <= {i_write_list.valid[rank], i_write_list.rs[rank]};
      end
    end

    assign read_entry[rank] = row_r[i_read_row];
  end

  // channel marks, 64 x 1 bit
  logic mark_r[RX_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      mark_r[i_write_row] <= i_write_mark;
    end
  end

  // rows written since reset
  logic [RX_CHANNELS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_write) begin
      written_r[i_write_row] <= 1'b1;
    end
  end

  // read register; a row never written reads as empty
  logic [CANDIDATES-1:0]                    read_valid_r;
  logic [CANDIDATES-1:0][COINC_RANGE_W-1:0] read_rs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_written <= 1'b0;
      o_read_mark    <= 1'b0;
      read_valid_r   <= '0;
    end else if (i_read) begin
      o_read_written <= written_r[i_read_row];
      o_read_mark    <= written_r[i_read_row] && mark_r[i_read_row];
      for (int rank = 0; rank < CANDIDATES; rank++) begin
        read_valid_r[rank] <= written_r[i_read_row] && read_entry[rank][COINC_RANGE_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      for (int rank = 0; rank < CANDIDATES; rank++) begin
        read_rs_r[rank] <= read_entry[rank][COINC_RANGE_W-1:0];
      end
    end
  end

  assign o_read_list = '{read_valid_r, read_rs_r};

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_write, i_read}));

  a_rows_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_write || i_read |-> !$isunknown(
      {i_write_row, i_read_row}
  ));

  a_read_apart_from_write :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_write && i_read |-> i_write_row != i_read_row);
`endif

endmodule
