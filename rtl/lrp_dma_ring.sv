module lrp_dma_ring
  import lrp_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  ctx_t      [  CONTEXTS-1:0] i_ctx,
    input  logic      [AXI_ADDR_W-1:0] i_ring_base,
    input  logic      [          15:0] i_ring_size,
    input  logic                       i_ring_write,
    input  logic      [          15:0] i_desc_head,
    output logic      [          15:0] o_desc_tail,
    input  logic                       i_claim_req,
    input  logic      [     CTX_W-1:0] i_claim_ctx,
    output logic                       o_claim_ack,
    output logic                       o_claim_drop,
    output logic                       o_claim_take,
    output logic                       o_claim_reject,
    output logic      [     CTX_W-1:0] o_claim_sel,
    output logic      [AXI_ADDR_W-1:0] o_claim_buf,
    input  logic                       i_halted,
    input  logic                       i_halt_set,
    input  logic                       i_clear_pend,
    input  logic                       i_restart,
    input  logic                       i_flush_req,
    input  logic                       i_flush_accept,
    output logic                       o_idle,
    output logic                       o_evt_desc_done,
    input  logic                       i_rd_free,
    output logic                       o_rd_req,
    output logic      [AXI_ADDR_W-1:0] o_rd_addr,
    output logic      [           7:0] o_rd_len,
    output logic                       o_rd_table,
    input  logic                       i_r_fire,
    input  logic                       i_r_error,
    input  logic                       i_r_table,
    input  logic      [AXI_DATA_W-1:0] i_rdata,
    output logic                       o_tbl_room,
    output logic                       o_tbl_load_start,
    output logic                       o_tbl_wr_valid,
    output tbl_wr_t                    o_tbl_wr,
    output logic                       o_tbl_load_done,
    input  logic                       i_tbl_hold,
    input  logic                       i_factory_active,
    input  logic                       i_tbl_clear_done,
    output logic                       o_tbl_busy,
    output logic                       o_tbl_wait,
    output logic                       o_angle_load_start,
    output logic                       o_angle_wr_valid,
    output angle_wr_t                  o_angle_wr,
    output logic                       o_angle_load_done,
    output logic                       o_wbq_valid,
    output logic      [AXI_DATA_W-1:0] o_wbq_data,
    output logic                       o_wbq_point,
    output logic      [     CTX_W-1:0] o_wbq_ctx,
    output logic      [AXI_ADDR_W-1:0] o_wb_addr,
    input  logic                       i_wb_issue,
    input  logic                       i_wb_done,
    input  logic                       i_wb_error,
    input  logic                       i_point_written,
    input  logic      [     CTX_W-1:0] i_point_written_ctx
);

  localparam int unsigned WBQ_DEPTH = 4;
  localparam int unsigned WBQ_W = 2;
  localparam int unsigned TBL_BEATS = TBL_IMAGE_BYTES / AXI_STRB_W;
  localparam int unsigned TBL_BEATS_W = 9;
  localparam int unsigned ANGLE_BEATS = ANGLE_IMAGE_BYTES / AXI_STRB_W;
  localparam int unsigned MAX_BURST = 16;
  localparam logic [31:0] POINT_MIN_BYTES = POINT_REC_BYTES;
  localparam logic [31:0] DUMP_MIN_BYTES = POINT_REC_BYTES + DUMP_BYTES;
  localparam logic [31:0] ZOOM_DUMP_MIN_BYTES = DUMP_MIN_BYTES + MASK_BLOCK_BYTES;
  localparam logic [31:0] LONG_POINT_MIN_BYTES = LONG_POINT_REC_BYTES;
  localparam logic [31:0] LONG_DUMP_MIN_BYTES = LONG_POINT_REC_BYTES + DUMP_BYTES;
  localparam logic [31:0] LONG_ZOOM_DUMP_MIN_BYTES = LONG_DUMP_MIN_BYTES + MASK_BLOCK_BYTES;
  localparam logic [31:0] TABLE_MIN_BYTES = TBL_IMAGE_BYTES;
  localparam logic [31:0] ANGLE_MIN_BYTES = ANGLE_IMAGE_BYTES;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_FETCH,
    ENG_EVAL,
    ENG_TABLE
  } eng_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w2;
    logic [31:0] w3;
    logic is_point;
    logic [CTX_W-1:0] ctx;
  } wbq_t;

  // ring indices
  logic [15:0] tail_r;
  logic [15:0] tail_nxt;
  logic [15:0] next_r;
  logic [15:0] next_nxt;
  logic [15:0] next_inc;
  logic [15:0] tail_inc;
  logic ring_empty;

  assign next_inc   = (next_r + 16'd1 == i_ring_size) ? 16'd0 : next_r + 16'd1;
  assign tail_inc   = (tail_r + 16'd1 == i_ring_size) ? 16'd0 : tail_r + 16'd1;
  assign ring_empty = i_ring_size == 16'd0 || next_r == i_desc_head;

  // descriptor addresses
  logic [AXI_ADDR_W-1:0] fetch_addr;

  // an entry keeps its descriptor address, so the write-back needs no add
  assign fetch_addr = {i_ring_base[AXI_ADDR_W-1:4], 4'b0000} + {12'h000, next_r, 4'b0000};

  // held descriptor
  logic desc_valid_r;
  logic desc_valid_nxt;
  logic [31:0] desc_w0_r;
  logic [31:0] desc_w1_r;
  logic [31:0] desc_w2_r;
  logic [31:0] desc_w0_nxt;
  logic [31:0] desc_w1_nxt;
  logic [31:0] desc_w2_nxt;
  logic fetch_stale_r;
  logic fetch_stale_nxt;

  // a TABLE descriptor is not decided on before the table clear has ended, and stays at NEXT
  logic desc_table;
  logic tbl_held;

  assign desc_table = desc_w2_r[3:0] == DESC_TYPE_TABLE;
  assign tbl_held   = desc_valid_r && desc_table && !i_tbl_clear_done;

  // claim
  logic claim_pend_r;
  logic claim_pend_nxt;
  logic [CTX_W-1:0] claim_ctx_r;
  logic [CTX_W-1:0] claim_ctx_nxt;
  logic ack_nxt;
  logic drop_nxt;

  // descriptor engine
  eng_e eng_r;
  eng_e eng_nxt;
  logic tbl_start_nxt;
  logic tbl_done_nxt;
  logic tbl_angle_r;
  logic tbl_angle_nxt;
  logic angle_start_nxt;
  logic angle_last_nxt;
  logic [TBL_ADDR_W-1:0] tbl_words_end;
  logic [AXI_ADDR_W-1:0] tbl_addr_r;
  logic [AXI_ADDR_W-1:0] tbl_addr_nxt;
  logic [TBL_BEATS_W-1:0] tbl_beats_r;
  logic [TBL_BEATS_W-1:0] tbl_beats_nxt;
  logic [TBL_ADDR_W-1:0] tbl_words_r;
  logic [TBL_ADDR_W-1:0] tbl_words_nxt;
  logic [AXI_DATA_W-1:0] tbl_buf_r;
  logic [AXI_DATA_W-1:0] tbl_buf_nxt;
  logic tbl_buf_valid_r;
  logic tbl_buf_valid_nxt;
  logic [1:0] tbl_word_r;
  logic [1:0] tbl_word_nxt;
  logic tbl_wr_valid_nxt;
  tbl_wr_t tbl_wr_nxt;
  logic [TBL_BEATS_W-1:0] tbl_edge_beats;
  logic [TBL_BEATS_W-1:0] tbl_len;
  logic [TBL_BEATS_W-1:0] tbl_len_r;
  logic tbl_len_ok_r;
  logic tbl_moved;

  // write-back queue
  wbq_t [WBQ_DEPTH-1:0] wbq_r;
  wbq_t [WBQ_DEPTH-1:0] wbq_nxt;
  logic [WBQ_DEPTH-1:0] wbq_ready_r;
  logic [WBQ_DEPTH-1:0] wbq_ready_nxt;
  logic [WBQ_W-1:0] wbq_head_r;
  logic [WBQ_W-1:0] wbq_head_nxt;
  logic [WBQ_W-1:0] wbq_tail_r;
  logic [WBQ_W-1:0] wbq_tail_nxt;
  logic [WBQ_W:0] wbq_count_r;
  logic [WBQ_W:0] wbq_count_nxt;
  logic wbq_full;
  logic [CONTEXTS-1:0][WBQ_W-1:0] ctx_qidx_r;
  logic [CONTEXTS-1:0][WBQ_W-1:0] ctx_qidx_nxt;
  logic desc_done_nxt;
  wbq_t wbq_head;

  assign wbq_full = wbq_count_r == (WBQ_W + 1)'(WBQ_DEPTH);
  assign wbq_head = wbq_r[wbq_head_r];

  // a dump point also needs room for the 66 histograms, and a zoom point for its masks
  function automatic logic [31:0] min_bytes(input logic xyz, input logic dump, input logic zoom);
    logic [31:0] bytes;
    if (xyz) begin
      bytes = LONG_POINT_MIN_BYTES;
      if (dump) begin
        bytes = zoom ? LONG_ZOOM_DUMP_MIN_BYTES : LONG_DUMP_MIN_BYTES;
      end
    end else begin
      bytes = POINT_MIN_BYTES;
      if (dump) begin
        bytes = zoom ? ZOOM_DUMP_MIN_BYTES : DUMP_MIN_BYTES;
      end
    end
    return bytes;
  endfunction

  // The minimum is registered with the claim's context, which is set a cycle before the claim is
  // evaluated at the earliest, to keep the context fields out of the claim decision.
  logic [31:0] point_min_r;

  // an angle load has its own word count and never waits for a snapshot
  assign tbl_words_end = tbl_angle_r ? TBL_ADDR_W'(ANGLE_ROWS) : TBL_ADDR_W'(TBL_WORDS);

  // The angle load is done with the write of its last row, so the shadow is ready in the cycle
  // after that write. The write-back is queued a cycle later, as for a table.
  assign angle_last_nxt = tbl_wr_valid_nxt && tbl_angle_r &&
      tbl_words_r == TBL_ADDR_W'(ANGLE_ROWS - 1);

  // table burst length, never across 4 KB
  assign tbl_edge_beats = TBL_BEATS_W'(256) - TBL_BEATS_W'(tbl_addr_r[11:4]);

  always_comb begin
    tbl_len = TBL_BEATS_W'(MAX_BURST);
    if (tbl_beats_r < tbl_len) begin
      tbl_len = tbl_beats_r;
    end
    if (tbl_edge_beats < tbl_len) begin
      tbl_len = tbl_edge_beats;
    end
  end

  always_comb begin
    logic [2:0] code;
    logic enqueue;
    wbq_t enq_entry;
    logic enq_ready;

    tail_nxt = tail_r;
    next_nxt = next_r;
    desc_valid_nxt = desc_valid_r;
    desc_w0_nxt = desc_w0_r;
    desc_w1_nxt = desc_w1_r;
    desc_w2_nxt = desc_w2_r;
    claim_pend_nxt = claim_pend_r;
    claim_ctx_nxt = claim_ctx_r;
    ack_nxt = 1'b0;
    drop_nxt = 1'b0;
    o_claim_take = 1'b0;
    o_claim_reject = 1'b0;
    eng_nxt = eng_r;
    tbl_start_nxt = 1'b0;
    tbl_done_nxt = 1'b0;
    tbl_angle_nxt = tbl_angle_r;
    angle_start_nxt = 1'b0;
    tbl_addr_nxt = tbl_addr_r;
    tbl_beats_nxt = tbl_beats_r;
    tbl_words_nxt = tbl_words_r;
    tbl_buf_nxt = tbl_buf_r;
    tbl_buf_valid_nxt = tbl_buf_valid_r;
    tbl_word_nxt = tbl_word_r;
    tbl_wr_valid_nxt = 1'b0;
    tbl_wr_nxt = o_tbl_wr;
    o_rd_req = 1'b0;
    o_rd_addr = fetch_addr;
    o_rd_len = 8'd0;
    o_rd_table = 1'b0;
    wbq_nxt = wbq_r;
    wbq_ready_nxt = wbq_ready_r;
    wbq_head_nxt = wbq_head_r;
    wbq_tail_nxt = wbq_tail_r;
    wbq_count_nxt = wbq_count_r;
    ctx_qidx_nxt = ctx_qidx_r;
    desc_done_nxt = 1'b0;
    enqueue = 1'b0;
    enq_entry = '0;
    enq_ready = 1'b0;
    code = DESC_OK;

    // claim request
    if (i_claim_req && !claim_pend_r && !o_claim_ack) begin
      claim_pend_nxt = 1'b1;
      claim_ctx_nxt  = i_claim_ctx;
    end

    // descriptor engine
    case (eng_r)
      ENG_IDLE: begin
        // nothing starts in the cycle DMA_BASE or DMA_SIZE is written
        if (i_ring_write) begin
          eng_nxt = ENG_IDLE;
        end else if (claim_pend_r) begin
          if (i_halted || ring_empty) begin
            ack_nxt = 1'b1;
            drop_nxt = 1'b1;
            claim_pend_nxt = 1'b0;
            o_claim_reject = 1'b1;
          end else if (desc_valid_r) begin
            if (!tbl_held) begin
              eng_nxt = ENG_EVAL;
            end
          end else if (i_rd_free && !i_flush_req) begin
            o_rd_req = 1'b1;
            eng_nxt  = ENG_FETCH;
          end
        end else if (!i_halted && !ring_empty && !desc_valid_r && i_rd_free && !i_flush_req &&
                     !i_clear_pend) begin
          o_rd_req = 1'b1;
          eng_nxt  = ENG_FETCH;
        end else if (!i_halted && !ring_empty && desc_valid_r && desc_table && i_tbl_clear_done &&
                     !i_flush_req && !i_clear_pend) begin
          eng_nxt = ENG_EVAL;
        end
      end

      ENG_FETCH: begin
        // a read of the old ring finishes on the bus and is dropped, so the slot is read again from the new one
        if (i_r_fire && !i_r_error) begin
          if (fetch_stale_r || i_ring_write) begin
            eng_nxt = ENG_IDLE;
          end else begin
            desc_valid_nxt = 1'b1;
            desc_w0_nxt = i_rdata[31:0];
            desc_w1_nxt = i_rdata[63:32];
            desc_w2_nxt = i_rdata[95:64];
            eng_nxt = ENG_EVAL;
          end
        end
      end

      ENG_EVAL: begin
        if (i_ring_write) begin
          eng_nxt = ENG_IDLE;
        end else if (desc_table && !i_tbl_clear_done) begin
          eng_nxt = ENG_IDLE;
        end else if (desc_table) begin
          if (desc_w0_r[3:0] != 4'd0) begin
            code = DESC_MISALIGNED;
          end else if (desc_w1_r < TABLE_MIN_BYTES) begin
            code = DESC_SHORT;
          end else if (i_factory_active) begin
            code = DESC_CAL_BUSY;
          end
          if (!wbq_full) begin
            if (code != DESC_OK) begin
              enqueue = 1'b1;
              enq_ready = 1'b1;
              enq_entry.w3 = {16'h0000, 12'h000, code, 1'b1};
              next_nxt = next_inc;
              desc_valid_nxt = 1'b0;
              eng_nxt = ENG_IDLE;
            end else begin
              tbl_start_nxt = 1'b1;
              tbl_angle_nxt = 1'b0;
              tbl_addr_nxt = desc_w0_r;
              tbl_beats_nxt = TBL_BEATS_W'(TBL_BEATS);
              tbl_words_nxt = '0;
              tbl_buf_valid_nxt = 1'b0;
              tbl_word_nxt = 2'd0;
              eng_nxt = ENG_TABLE;
            end
          end
        end else if (desc_w2_r[3:0] == DESC_TYPE_ANGLE) begin
          if (desc_w0_r[3:0] != 4'd0) begin
            code = DESC_MISALIGNED;
          end else if (desc_w1_r < ANGLE_MIN_BYTES) begin
            code = DESC_SHORT;
          end
          // a failed check still starts the load, which cancels a pending swap
          if (!wbq_full) begin
            angle_start_nxt = 1'b1;
            if (code != DESC_OK) begin
              enqueue = 1'b1;
              enq_ready = 1'b1;
              enq_entry.w3 = {16'h0000, 12'h000, code, 1'b1};
              next_nxt = next_inc;
              desc_valid_nxt = 1'b0;
              eng_nxt = ENG_IDLE;
            end else begin
              tbl_angle_nxt = 1'b1;
              tbl_addr_nxt = desc_w0_r;
              tbl_beats_nxt = TBL_BEATS_W'(ANGLE_BEATS);
              tbl_words_nxt = '0;
              tbl_buf_valid_nxt = 1'b0;
              tbl_word_nxt = 2'd0;
              eng_nxt = ENG_TABLE;
            end
          end
        end else if (claim_pend_r) begin
          if (desc_w2_r[3:0] != DESC_TYPE_POINT) begin
            code = DESC_WRONG_TYPE;
          end else if (desc_w0_r[5:0] != 6'd0) begin
            code = DESC_MISALIGNED;
          end else if (desc_w1_r < point_min_r) begin
            code = DESC_SHORT;
          end
          if (!wbq_full) begin
            enqueue = 1'b1;
            enq_ready = code != DESC_OK;
            enq_entry.w3 = {i_ctx[claim_ctx_r].point[15:0], 12'h000, code, 1'b1};
            enq_entry.is_point = code == DESC_OK;
            enq_entry.ctx = claim_ctx_r;
            next_nxt = next_inc;
            desc_valid_nxt = 1'b0;
            ack_nxt = 1'b1;
            drop_nxt = code != DESC_OK;
            claim_pend_nxt = 1'b0;
            if (code == DESC_OK) begin
              o_claim_take = 1'b1;
              ctx_qidx_nxt[claim_ctx_r] = wbq_tail_r;
            end else begin
              o_claim_reject = 1'b1;
            end
            eng_nxt = ENG_IDLE;
          end
        end else begin
          eng_nxt = ENG_IDLE;
        end
      end

      ENG_TABLE: begin
        if (tbl_words_r == tbl_words_end) begin
          tbl_done_nxt = 1'b1;
          enqueue = 1'b1;
          enq_ready = 1'b1;
          enq_entry.w3 = {16'h0000, 12'h000, DESC_OK, 1'b1};
          next_nxt = next_inc;
          desc_valid_nxt = 1'b0;
          eng_nxt = ENG_IDLE;
        end else if (i_rd_free && tbl_beats_r != '0 && tbl_len_ok_r &&
                     (tbl_angle_r || !i_tbl_hold)) begin
          o_rd_req = 1'b1;
          o_rd_addr = tbl_addr_r;
          o_rd_len = 8'(tbl_len_r - 1'b1);
          o_rd_table = 1'b1;
          tbl_addr_nxt = tbl_addr_r + {19'h00000, tbl_len_r, 4'b0000};
          tbl_beats_nxt = tbl_beats_r - tbl_len_r;
        end
      end

      default: begin
        eng_nxt = ENG_IDLE;
      end
    endcase

    // table words, one per cycle
    if (eng_r == ENG_TABLE && tbl_buf_valid_r) begin
      tbl_wr_valid_nxt = 1'b1;
      tbl_wr_nxt.addr = tbl_words_r;
      tbl_wr_nxt.data = tbl_buf_r[32*tbl_word_r+:32];
      tbl_words_nxt = tbl_words_r + 1'b1;
      tbl_word_nxt = tbl_word_r + 1'b1;
      if (tbl_word_r == 2'd3) begin
        tbl_buf_valid_nxt = 1'b0;
      end
    end
    if (eng_r == ENG_TABLE && i_r_fire && i_r_table && !i_r_error && !i_halted) begin
      tbl_buf_nxt = i_rdata;
      tbl_buf_valid_nxt = 1'b1;
      tbl_word_nxt = 2'd0;
    end

    if (enqueue) begin
      enq_entry.addr = fetch_addr;
      enq_entry.w0 = desc_w0_r;
      enq_entry.w1 = desc_w1_r;
      enq_entry.w2 = desc_w2_r;
      wbq_nxt[wbq_tail_r] = enq_entry;
      wbq_ready_nxt[wbq_tail_r] = enq_ready;
      wbq_tail_nxt = wbq_tail_r + 1'b1;
    end

    // write-back completion
    if (i_wb_done && !i_wb_error) begin
      tail_nxt = tail_inc;
      desc_done_nxt = 1'b1;
    end
    if (i_point_written) begin
      wbq_ready_nxt[ctx_qidx_r[i_point_written_ctx]] = 1'b1;
    end

    if (i_wb_issue) begin
      wbq_head_nxt = wbq_head_r + 1'b1;
    end
    wbq_count_nxt = wbq_count_r + (WBQ_W + 1)'(enqueue) - (WBQ_W + 1)'(i_wb_issue);

    // restart after an error clear
    if (i_restart) begin
      next_nxt = tail_r;
      desc_valid_nxt = 1'b0;
    end

    // ring flush
    if (i_flush_accept) begin
      tail_nxt = i_desc_head;
      next_nxt = i_desc_head;
      desc_valid_nxt = 1'b0;
    end

    if (i_ring_write) begin
      desc_valid_nxt = 1'b0;
    end

    // halt, applied over everything above
    if (i_halt_set) begin
      eng_nxt = ENG_IDLE;
      tbl_buf_valid_nxt = 1'b0;
      tbl_done_nxt = 1'b0;
      desc_valid_nxt = 1'b0;
      wbq_head_nxt = '0;
      wbq_tail_nxt = '0;
      wbq_count_nxt = '0;
      wbq_ready_nxt = '0;
    end

    fetch_stale_nxt = (fetch_stale_r || i_ring_write) && eng_nxt == ENG_FETCH;
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      next_r <= '0;
      desc_valid_r <= 1'b0;
      fetch_stale_r <= 1'b0;
      claim_pend_r <= 1'b0;
      claim_ctx_r <= '0;
      o_claim_ack <= 1'b0;
      o_claim_drop <= 1'b0;
      eng_r <= ENG_IDLE;
      tbl_angle_r <= 1'b0;
      o_tbl_load_start <= 1'b0;
      o_tbl_load_done <= 1'b0;
      o_tbl_wr_valid <= 1'b0;
      o_angle_load_start <= 1'b0;
      o_angle_load_done <= 1'b0;
      o_angle_wr_valid <= 1'b0;
      tbl_beats_r <= '0;
      tbl_words_r <= '0;
      tbl_buf_valid_r <= 1'b0;
      tbl_word_r <= '0;
      wbq_ready_r <= '0;
      wbq_head_r <= '0;
      wbq_tail_r <= '0;
      wbq_count_r <= '0;
      o_evt_desc_done <= 1'b0;
    end else begin
      tail_r <= tail_nxt;
      next_r <= next_nxt;
      desc_valid_r <= desc_valid_nxt;
      fetch_stale_r <= fetch_stale_nxt;
      claim_pend_r <= claim_pend_nxt;
      claim_ctx_r <= claim_ctx_nxt;
      o_claim_ack <= ack_nxt;
      o_claim_drop <= drop_nxt;
      eng_r <= eng_nxt;
      tbl_angle_r <= tbl_angle_nxt;
      o_tbl_load_start <= tbl_start_nxt;
      o_tbl_load_done <= tbl_done_nxt && !tbl_angle_r;
      o_tbl_wr_valid <= tbl_wr_valid_nxt && !tbl_angle_r && !i_halt_set;
      o_angle_load_start <= angle_start_nxt;
      o_angle_load_done <= angle_last_nxt && !i_halt_set;
      o_angle_wr_valid <= tbl_wr_valid_nxt && tbl_angle_r && !i_halt_set;
      tbl_beats_r <= tbl_beats_nxt;
      tbl_words_r <= tbl_words_nxt;
      tbl_buf_valid_r <= tbl_buf_valid_nxt;
      tbl_word_r <= tbl_word_nxt;
      wbq_ready_r <= wbq_ready_nxt;
      wbq_head_r <= wbq_head_nxt;
      wbq_tail_r <= wbq_tail_nxt;
      wbq_count_r <= wbq_count_nxt;
      o_evt_desc_done <= desc_done_nxt;
    end
  end

  // the burst length is taken from a register, one cycle after the address and count settle
  assign tbl_moved = tbl_start_nxt || angle_start_nxt || (eng_r == ENG_TABLE && o_rd_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_len_ok_r <= 1'b0;
    end else begin
      tbl_len_ok_r <= !tbl_moved;
    end
  end

  // payload registers
  always_ff @(posedge i_clk) begin
    point_min_r <= min_bytes(
        i_ctx[claim_ctx_nxt].cfg.xyz, i_ctx[claim_ctx_nxt].cfg.dump, i_ctx[claim_ctx_nxt].cfg.zoom
    );
    tbl_len_r <= tbl_len;
    desc_w0_r <= desc_w0_nxt;
    desc_w1_r <= desc_w1_nxt;
    desc_w2_r <= desc_w2_nxt;
    tbl_addr_r <= tbl_addr_nxt;
    tbl_buf_r <= tbl_buf_nxt;
    o_tbl_wr <= tbl_wr_nxt;
    wbq_r <= wbq_nxt;
    ctx_qidx_r <= ctx_qidx_nxt;
  end

  // towards the claim owner and the write channel
  assign o_desc_tail = tail_r;
  assign o_claim_sel = claim_ctx_r;
  assign o_claim_buf = desc_w0_r;
  assign o_idle = !claim_pend_r && eng_r == ENG_IDLE && wbq_count_r == '0;
  assign o_tbl_wait = tbl_held;
  assign o_tbl_room = !tbl_buf_valid_r || tbl_word_r == 2'd3;
  // a load is in progress from its start through the cycle of its done pulse, after which its shadow is ready;
  // angle loads never meet the factory run, so they do not count
  assign o_tbl_busy = (eng_r == ENG_TABLE && !tbl_angle_r) || o_tbl_load_done;

  // angle rows share the table word register
  assign o_angle_wr.addr = o_tbl_wr.addr[ANGLE_ADDR_W-1:0];
  assign o_angle_wr.data = o_tbl_wr.data;
  assign o_wbq_valid = wbq_count_r != '0 && wbq_ready_r[wbq_head_r];
  assign o_wbq_data = {wbq_head.w3, wbq_head.w2, wbq_head.w1, wbq_head.w0};
  assign o_wbq_point = wbq_head.is_point;
  assign o_wbq_ctx = wbq_head.ctx;
  assign o_wb_addr = wbq_head.addr;

  // lint waiver: the base's low bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_ring_base[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_wbq_bound :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) wbq_count_r <= (WBQ_W + 1)'(WBQ_DEPTH));

  a_one_ack_per_claim :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_claim_ack |-> !claim_pend_r);

  a_issue_ready_entry :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wb_issue |-> o_wbq_valid);

  a_no_enqueue_when_full :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      wbq_full |-> wbq_tail_nxt == wbq_tail_r || i_halt_set);

  a_read_when_free :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_rd_req |-> i_rd_free);

  a_point_min_current :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      claim_pend_r |-> point_min_r == min_bytes(
      i_ctx[claim_ctx_r].cfg.xyz, i_ctx[claim_ctx_r].cfg.dump, i_ctx[claim_ctx_r].cfg.zoom
  ));

  a_one_table_port :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(o_tbl_wr_valid && o_angle_wr_valid));

  a_angle_rows :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_angle_wr_valid |-> o_tbl_wr.addr < TBL_ADDR_W'(ANGLE_ROWS));

  a_angle_done_with_last_row :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_angle_load_done |-> o_angle_wr_valid && o_tbl_wr.addr == TBL_ADDR_W'(ANGLE_ROWS - 1));

  a_table_not_taken_before_clear :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      eng_r == ENG_EVAL && desc_table && !i_tbl_clear_done |-> !tbl_start_nxt && next_nxt == next_r);

  a_ring_write_when_quiet :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_ring_write |-> eng_r != ENG_TABLE && wbq_count_r == '0 && !claim_pend_r);

  a_angle_load_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_angle_load_start |-> !o_angle_wr_valid && !o_angle_load_done);
`endif

endmodule
