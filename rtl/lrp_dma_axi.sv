module lrp_dma_axi
  import lrp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_halted,
    input  logic                  i_halt_set,
    input  logic                  i_rd_req,
    input  logic [AXI_ADDR_W-1:0] i_rd_addr,
    input  logic [           7:0] i_rd_len,
    input  logic                  i_rd_table,
    output logic                  o_rd_free,
    output logic                  o_rd_busy,
    output logic                  o_rd_table,
    output logic [AXI_ADDR_W-1:0] o_rd_addr,
    input  logic                  i_tbl_room,
    output logic                  o_r_fire,
    output logic                  o_r_error,
    input  logic                  i_wbq_valid,
    input  logic [AXI_DATA_W-1:0] i_wbq_data,
    input  logic                  i_wbq_point,
    input  logic [     CTX_W-1:0] i_wbq_ctx,
    input  logic [AXI_ADDR_W-1:0] i_wb_addr,
    output logic                  o_wb_issue,
    output logic                  o_wb_busy,
    output logic                  o_wb_point,
    output logic [     CTX_W-1:0] o_wb_ctx,
    input  logic                  i_rec_valid,
    input  logic                  i_rec_discard,
    input  logic                  i_rec_point_end,
    input  logic                  i_rec_long,
    input  logic [     CTX_W-1:0] i_rec_ctx,
    input  logic [AXI_ADDR_W-1:0] i_rec_addr,
    input  logic [AXI_DATA_W-1:0] i_rec_data,
    output logic                  o_rec_half,
    output logic [           1:0] o_rec_beat,
    output logic                  o_rec_free,
    input  logic                  i_dump_valid,
    input  logic [AXI_ADDR_W-1:0] i_dump_addr,
    input  logic [           3:0] i_dump_len,
    input  logic [     CTX_W-1:0] i_dump_ctx,
    input  logic                  i_dump_end,
    output logic                  o_dump_issue,
    output logic                  o_dump_streaming,
    input  logic                  i_dump_beat_valid,
    input  logic [AXI_DATA_W-1:0] i_dump_beat_data,
    output logic                  o_dump_beat_pop,
    output logic                  o_b_fire,
    output logic                  o_b_error,
    output logic                  o_b_wb,
    output logic                  o_b_dump,
    output logic                  o_b_point_end,
    output logic [     CTX_W-1:0] o_b_ctx,
    output logic [AXI_ADDR_W-1:0] o_b_addr,
    output logic                  o_wr_idle,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [           7:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast
);

  localparam int unsigned WR_OUTSTANDING = 4;
  localparam int unsigned BT_W = 2;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MOD = 4'b0011;

  typedef enum logic [1:0] {
    SRC_WB,
    SRC_REC,
    SRC_DUMP
  } src_e;

  typedef struct packed {
    logic is_wb;
    logic is_dump;
    logic point_end;
    logic [CTX_W-1:0] ctx;
    logic [AXI_ADDR_W-1:0] addr;
  } btrack_t;

  // read channel
  logic rd_busy_r;
  logic rd_busy_nxt;
  logic rd_table_r;
  logic rd_table_nxt;
  logic [AXI_ADDR_W-1:0] rd_addr_r;
  logic [AXI_ADDR_W-1:0] rd_addr_nxt;
  logic ar_valid_nxt;
  logic [AXI_ADDR_W-1:0] ar_addr_nxt;
  logic [7:0] ar_len_nxt;

  // write-back in flight
  logic wb_busy_r;
  logic wb_busy_nxt;
  logic wb_point_r;
  logic wb_point_nxt;
  logic [CTX_W-1:0] wb_ctx_r;
  logic [CTX_W-1:0] wb_ctx_nxt;
  logic [AXI_DATA_W-1:0] wb_data_r;
  logic [AXI_DATA_W-1:0] wb_data_nxt;
  logic wb_ready;

  assign wb_ready = !wb_busy_r && i_wbq_valid;

  // write response tracking
  btrack_t [WR_OUTSTANDING-1:0] bt_r;
  btrack_t [WR_OUTSTANDING-1:0] bt_nxt;
  logic [BT_W-1:0] bt_head_r;
  logic [BT_W-1:0] bt_head_nxt;
  logic [BT_W-1:0] bt_tail_r;
  logic [BT_W-1:0] bt_tail_nxt;
  logic [BT_W:0] bt_count_r;
  logic [BT_W:0] bt_count_nxt;
  logic bt_full;
  btrack_t bt_head;

  assign bt_head = bt_r[bt_head_r];
  assign bt_full = bt_count_r == (BT_W + 1)'(WR_OUTSTANDING);

  // write channel
  logic ws_busy_r;
  logic ws_busy_nxt;
  src_e ws_src_r;
  src_e ws_src_nxt;
  logic [3:0] ws_beat_r;
  logic [3:0] ws_beat_nxt;
  logic [3:0] ws_len_r;
  logic [3:0] ws_len_nxt;
  logic rec_half_r;
  logic rec_half_nxt;
  logic rec_last_half;
  logic aw_free;
  logic w_free;
  logic aw_valid_nxt;
  logic [AXI_ADDR_W-1:0] aw_addr_nxt;
  logic [7:0] aw_len_nxt;
  logic w_valid_nxt;
  logic [AXI_DATA_W-1:0] w_data_nxt;
  logic w_last_nxt;
  logic bt_push;
  btrack_t bt_push_entry;

  // a long record goes out as two bursts, and only the second completes its point
  assign rec_last_half = !i_rec_long || rec_half_r;

  // the free tail slot is written every cycle, without AWREADY, and only a push moves the tail
  always_comb begin
    bt_push_entry = '0;
    if (wb_ready && !i_halted) begin
      bt_push_entry.is_wb = 1'b1;
      bt_push_entry.addr  = i_wb_addr;
    end else if (i_rec_valid) begin
      bt_push_entry.point_end = i_rec_point_end && rec_last_half;
      bt_push_entry.ctx = i_rec_ctx;
      bt_push_entry.addr = i_rec_addr;
    end else begin
      bt_push_entry.is_dump = 1'b1;
      bt_push_entry.point_end = i_dump_end;
      bt_push_entry.ctx = i_dump_ctx;
      bt_push_entry.addr = i_dump_addr;
    end
  end

  // handshakes
  assign aw_free = !o_awvalid || i_awready;
  assign w_free = !o_wvalid || i_wready;
  assign o_rd_free = !o_arvalid && !rd_busy_r;
  assign o_r_fire = i_rvalid && o_rready;
  assign o_r_error = o_r_fire && i_rresp[1];
  assign o_b_fire = i_bvalid && o_bready;
  assign o_b_error = o_b_fire && i_bresp[1];

  assign o_rready = rd_busy_r && (i_halted || !rd_table_r || i_tbl_room);

  always_comb begin
    rd_busy_nxt = rd_busy_r;
    rd_table_nxt = rd_table_r;
    rd_addr_nxt = rd_addr_r;
    ar_valid_nxt = o_arvalid && !i_arready;
    ar_addr_nxt = o_araddr;
    ar_len_nxt = o_arlen;
    wb_busy_nxt = wb_busy_r;
    wb_point_nxt = wb_point_r;
    wb_ctx_nxt = wb_ctx_r;
    wb_data_nxt = wb_data_r;
    bt_nxt = bt_r;
    bt_head_nxt = bt_head_r;
    bt_tail_nxt = bt_tail_r;
    bt_count_nxt = bt_count_r;
    ws_busy_nxt = ws_busy_r;
    ws_src_nxt = ws_src_r;
    ws_beat_nxt = ws_beat_r;
    ws_len_nxt = ws_len_r;
    rec_half_nxt = rec_half_r;
    aw_valid_nxt = o_awvalid && !i_awready;
    aw_addr_nxt = o_awaddr;
    aw_len_nxt = o_awlen;
    w_valid_nxt = o_wvalid && !i_wready;
    w_data_nxt = o_wdata;
    w_last_nxt = o_wlast;
    bt_push = 1'b0;
    o_rec_free = 1'b0;
    o_wb_issue = 1'b0;
    o_dump_issue = 1'b0;
    o_dump_beat_pop = 1'b0;

    // read address
    if (i_rd_req) begin
      ar_valid_nxt = 1'b1;
      ar_addr_nxt  = i_rd_addr;
      ar_len_nxt   = i_rd_len;
      rd_busy_nxt  = 1'b1;
      rd_table_nxt = i_rd_table;
      rd_addr_nxt  = i_rd_addr;
    end

    // read burst end
    if (o_r_fire && i_rlast) begin
      rd_busy_nxt = 1'b0;
    end

    // write responses
    if (o_b_fire) begin
      bt_head_nxt = bt_head_r + 1'b1;
      if (bt_head.is_wb) begin
        wb_busy_nxt = 1'b0;
      end
    end

    // write-back first, then records in order, then dump bursts
    if (!ws_busy_r) begin
      if (wb_ready && !i_halted && aw_free && !bt_full) begin
        aw_valid_nxt = 1'b1;
        aw_addr_nxt = i_wb_addr;
        aw_len_nxt = 8'd0;
        bt_push = 1'b1;
        wb_busy_nxt = 1'b1;
        wb_point_nxt = i_wbq_point;
        wb_ctx_nxt = i_wbq_ctx;
        wb_data_nxt = i_wbq_data;
        o_wb_issue = 1'b1;
        ws_busy_nxt = 1'b1;
        ws_src_nxt = SRC_WB;
        ws_beat_nxt = '0;
      end else if (i_rec_valid) begin
        if (i_rec_discard || i_halted) begin
          o_rec_free   = 1'b1;
          rec_half_nxt = 1'b0;
        end else if (aw_free && !bt_full) begin
          aw_valid_nxt = 1'b1;
          aw_addr_nxt = i_rec_addr;
          aw_len_nxt = 8'(RECORD_BEATS - 1);
          bt_push = 1'b1;
          ws_busy_nxt = 1'b1;
          ws_src_nxt = SRC_REC;
          ws_beat_nxt = '0;
        end
      end else if (i_dump_valid && aw_free && !bt_full) begin
        aw_valid_nxt = 1'b1;
        aw_addr_nxt = i_dump_addr;
        aw_len_nxt = {4'h0, i_dump_len};
        bt_push = 1'b1;
        o_dump_issue = 1'b1;
        ws_busy_nxt = 1'b1;
        ws_src_nxt = SRC_DUMP;
        ws_beat_nxt = '0;
        ws_len_nxt = i_dump_len;
      end
    end else if (w_free) begin
      case (ws_src_r)
        SRC_WB: begin
          w_valid_nxt = 1'b1;
          w_data_nxt  = wb_data_r;
          w_last_nxt  = 1'b1;
          ws_busy_nxt = 1'b0;
        end
        SRC_REC: begin
          w_valid_nxt = 1'b1;
          w_data_nxt  = i_rec_data;
          w_last_nxt  = ws_beat_r == 4'(RECORD_BEATS - 1);
          ws_beat_nxt = ws_beat_r + 1'b1;
          if (ws_beat_r == 4'(RECORD_BEATS - 1)) begin
            ws_busy_nxt  = 1'b0;
            o_rec_free   = rec_last_half;
            rec_half_nxt = !rec_last_half;
          end
        end
        default: begin
          if (i_dump_beat_valid) begin
            w_valid_nxt = 1'b1;
            w_data_nxt = i_dump_beat_data;
            w_last_nxt = ws_beat_r == ws_len_r;
            ws_beat_nxt = ws_beat_r + 1'b1;
            o_dump_beat_pop = 1'b1;
            if (ws_beat_r == ws_len_r) begin
              ws_busy_nxt = 1'b0;
            end
          end
        end
      endcase
    end

    if (!bt_full) begin
      bt_nxt[bt_tail_r] = bt_push_entry;
    end
    if (bt_push) begin
      bt_tail_nxt = bt_tail_r + 1'b1;
    end
    bt_count_nxt = bt_count_r + (BT_W + 1)'(bt_push) - (BT_W + 1)'(o_b_fire);

    // a halt keeps a record's response from completing its point
    if (i_halt_set) begin
      for (int entry = 0; entry < WR_OUTSTANDING; entry++) begin
        bt_nxt[entry].point_end = 1'b0;
      end
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_table_r <= 1'b0;
      o_arvalid  <= 1'b0;
      wb_busy_r  <= 1'b0;
      wb_point_r <= 1'b0;
      wb_ctx_r   <= '0;
      bt_head_r  <= '0;
      bt_tail_r  <= '0;
      bt_count_r <= '0;
      ws_busy_r  <= 1'b0;
      ws_src_r   <= SRC_WB;
      ws_beat_r  <= '0;
      ws_len_r   <= '0;
      rec_half_r <= 1'b0;
      o_awvalid  <= 1'b0;
      o_wvalid   <= 1'b0;
      o_bready   <= 1'b1;
    end else begin
      rd_busy_r  <= rd_busy_nxt;
      rd_table_r <= rd_table_nxt;
      o_arvalid  <= ar_valid_nxt;
      wb_busy_r  <= wb_busy_nxt;
      wb_point_r <= wb_point_nxt;
      wb_ctx_r   <= wb_ctx_nxt;
      bt_head_r  <= bt_head_nxt;
      bt_tail_r  <= bt_tail_nxt;
      bt_count_r <= bt_count_nxt;
      ws_busy_r  <= ws_busy_nxt;
      ws_src_r   <= ws_src_nxt;
      ws_beat_r  <= ws_beat_nxt;
      ws_len_r   <= ws_len_nxt;
      rec_half_r <= rec_half_nxt;
      o_awvalid  <= aw_valid_nxt;
      o_wvalid   <= w_valid_nxt;
      o_bready   <= 1'b1;
    end
  end

  // payload registers
  always_ff @(posedge i_clk) begin
    rd_addr_r <= rd_addr_nxt;
    o_araddr  <= ar_addr_nxt;
    o_arlen   <= ar_len_nxt;
    wb_data_r <= wb_data_nxt;
    bt_r      <= bt_nxt;
    o_awaddr  <= aw_addr_nxt;
    o_awlen   <= aw_len_nxt;
    o_wdata   <= w_data_nxt;
    o_wlast   <= w_last_nxt;
  end

  // fixed attributes
  assign o_awid = '0;
  assign o_awsize = AXI_SIZE_16B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = AXI_CACHE_MOD;
  assign o_awprot = '0;
  assign o_wstrb = '1;
  assign o_arid = '0;
  assign o_arsize = AXI_SIZE_16B;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = AXI_CACHE_MOD;
  assign o_arprot = '0;

  // towards the ring and the context owner
  assign o_rd_busy = rd_busy_r;
  assign o_rd_table = rd_table_r;
  assign o_rd_addr = rd_addr_r;
  assign o_wb_busy = wb_busy_r;
  assign o_wb_point = wb_point_r;
  assign o_wb_ctx = wb_ctx_r;
  assign o_rec_half = rec_half_r;
  assign o_rec_beat = ws_beat_r[1:0];
  assign o_dump_streaming = ws_busy_r && ws_src_r == SRC_DUMP;
  assign o_b_wb = bt_head.is_wb;
  assign o_b_dump = bt_head.is_dump;
  assign o_b_point_end = bt_head.point_end;
  assign o_b_ctx = bt_head.ctx;
  assign o_b_addr = bt_head.addr;
  assign o_wr_idle = bt_count_r == '0;

  // lint waiver: response ids and the OKAY/EXOKAY bit are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_bid, i_rid, i_bresp[0], i_rresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // A reset drops a waiting request. The disable condition reads the reset after the clock edge and
  // misses the cycle of a one-cycle reset, so the antecedents take the sampled reset.
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ));

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_bvalid |-> bt_count_r != '0);

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rvalid && o_rready |-> rd_busy_r);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      bt_count_r <= (BT_W + 1)'(WR_OUTSTANDING));

  // a burst keeps its tracking entry from its AW until its B response
  a_write_tracked :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_awvalid || o_wvalid || ws_busy_r |-> bt_count_r != '0);

  a_one_write_back :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_wb_issue |-> !wb_busy_r);

  a_read_request_free :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rd_req |-> o_rd_free);

  // the upper half of a long record follows its lower half before any other record
  a_upper_half_held :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      rec_half_r && !i_halted |-> i_rec_valid && i_rec_long);

  a_no_dump_between_halves :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      rec_half_r && ws_busy_r |-> ws_src_r != SRC_DUMP);
`endif

endmodule
