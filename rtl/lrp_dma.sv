module lrp_dma
  import lrp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  ctx_t          [    CONTEXTS-1:0] i_ctx,
    input  logic                             i_running,
    input  logic          [  AXI_ADDR_W-1:0] i_ring_base,
    input  logic          [            15:0] i_ring_size,
    input  logic                             i_ring_write,
    input  logic          [            15:0] i_desc_head,
    output logic          [            15:0] o_desc_tail,
    input  logic                             i_flush_req,
    output logic                             o_flush_done,
    output logic                             o_flush_refused,
    input  logic                             i_err_clear,
    output logic                             o_halted,
    output logic                             o_busy,
    output logic          [  AXI_ADDR_W-1:0] o_err_addr,
    output logic                             o_drop_inc,
    output logic                             o_evt_desc_done,
    output logic                             o_evt_drop,
    output logic                             o_evt_axi_err,
    input  logic                             i_claim_req,
    input  logic          [       CTX_W-1:0] i_claim_ctx,
    output logic                             o_claim_ack,
    output logic                             o_claim_drop,
    output logic                             o_ctx_release,
    output logic          [       CTX_W-1:0] o_release_ctx,
    input  logic                             i_rec_valid,
    input  xyz_rec_t                         i_rec,
    output logic                             o_rec_pop,
    input  sweep_t                           i_sweep,
    input  bin_t          [    RX_BANKS-1:0] i_sweep_data,
    input  bin_t          [REF_CHANNELS-1:0] i_ref_data,
    input  logic          [    RX_BANKS-1:0] i_sweep_ecc,
    input  logic          [REF_CHANNELS-1:0] i_ref_ecc,
    output logic                             o_dump_ok,
    output logic                             o_mask_buf,
    output logic          [             2:0] o_mask_beat,
    input  logic          [  AXI_DATA_W-1:0] i_masks,
    output logic                             o_tbl_load_start,
    output logic                             o_tbl_wr_valid,
    output tbl_wr_t                          o_tbl_wr,
    output logic                             o_tbl_load_done,
    input  logic                             i_tbl_hold,
    input  logic                             i_factory_active,
    input  logic                             i_tbl_clear_done,
    output logic                             o_tbl_busy,
    output logic                             o_angle_load_start,
    output logic                             o_angle_wr_valid,
    output angle_wr_t                        o_angle_wr,
    output logic                             o_angle_load_done,
    input  ecc_inj_t                         i_ecc_inj,
    output ecc_ev_t                          o_ecc_ev,
    output ecc_inj_done_t                    o_ecc_inj_done,
    output logic                             o_awvalid,
    input  logic                             i_awready,
    output logic          [    AXI_ID_W-1:0] o_awid,
    output logic          [  AXI_ADDR_W-1:0] o_awaddr,
    output logic          [             7:0] o_awlen,
    output logic          [             2:0] o_awsize,
    output logic          [             1:0] o_awburst,
    output logic          [             3:0] o_awcache,
    output logic          [             2:0] o_awprot,
    output logic                             o_wvalid,
    input  logic                             i_wready,
    output logic          [  AXI_DATA_W-1:0] o_wdata,
    output logic          [  AXI_STRB_W-1:0] o_wstrb,
    output logic                             o_wlast,
    input  logic                             i_bvalid,
    output logic                             o_bready,
    input  logic          [    AXI_ID_W-1:0] i_bid,
    input  logic          [             1:0] i_bresp,
    output logic                             o_arvalid,
    input  logic                             i_arready,
    output logic          [    AXI_ID_W-1:0] o_arid,
    output logic          [  AXI_ADDR_W-1:0] o_araddr,
    output logic          [             7:0] o_arlen,
    output logic          [             2:0] o_arsize,
    output logic          [             1:0] o_arburst,
    output logic          [             3:0] o_arcache,
    output logic          [             2:0] o_arprot,
    input  logic                             i_rvalid,
    output logic                             o_rready,
    input  logic          [    AXI_ID_W-1:0] i_rid,
    input  logic          [  AXI_DATA_W-1:0] i_rdata,
    input  logic          [             1:0] i_rresp,
    input  logic                             i_rlast
);


  localparam logic [CH_W-1:0] LAST_CHAN = CH_W'(RX_CHANNELS - 1);

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_LIVE,
    CTX_WAIT,
    CTX_WBACK,
    CTX_DROP,
    CTX_ABORT
  } ctx_state_e;

  // ring side
  logic claim_take;
  logic claim_reject;
  logic [CTX_W-1:0] claim_sel;
  logic [AXI_ADDR_W-1:0] claim_buf;
  logic ring_idle;
  logic tbl_wait;
  logic rd_req;
  logic [AXI_ADDR_W-1:0] rd_req_addr;
  logic [7:0] rd_req_len;
  logic rd_req_table;
  logic tbl_room;
  logic wbq_valid;
  logic [AXI_DATA_W-1:0] wbq_data;
  logic wbq_point;
  logic [CTX_W-1:0] wbq_ctx;
  logic [AXI_ADDR_W-1:0] wb_addr;

  // channel side
  logic rd_free;
  logic rd_busy;
  logic rd_table;
  logic [AXI_ADDR_W-1:0] rd_addr;
  logic r_fire;
  logic r_error;
  logic wb_issue;
  logic wb_busy;
  logic wb_point;
  logic [CTX_W-1:0] wb_ctx;
  logic b_fire;
  logic b_error;
  logic b_wb;
  logic b_dump;
  logic b_point_end;
  logic [CTX_W-1:0] b_ctx;
  logic [AXI_ADDR_W-1:0] b_addr;
  logic wb_done;
  logic point_written;
  logic b_ok;
  logic rec_written;
  logic dump_written;

  // dump path
  logic dump_start;
  logic dump_idle;
  logic dump_valid;
  logic [AXI_ADDR_W-1:0] dump_addr;
  logic [3:0] dump_len;
  logic [CTX_W-1:0] dump_ctx;
  logic dump_end;
  logic dump_issue;
  logic dump_streaming;

  // record buffer
  logic item_discard;
  logic rec_head_valid;
  logic rec_head_discard;
  logic rec_head_point_end;
  logic rec_head_long;
  logic rec_half;
  logic [CTX_W-1:0] rec_head_ctx;
  logic [AXI_ADDR_W-1:0] rec_head_addr;
  logic [AXI_DATA_W-1:0] rec_beat_data;
  logic [1:0] rec_beat;
  logic rec_free;

  // contexts
  ctx_state_e [CONTEXTS-1:0] ctx_state_r;
  ctx_state_e [CONTEXTS-1:0] ctx_state_nxt;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_buf_r;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] ctx_buf_nxt;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] dump_buf_r;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] dump_buf_nxt;
  logic [CONTEXTS-1:0] rel_pend_r;
  logic [CONTEXTS-1:0] rel_pend_nxt;
  logic [CONTEXTS-1:0] dump_pend_r;
  logic [CONTEXTS-1:0] dump_pend_nxt;
  logic [CONTEXTS-1:0] rec_done_r;
  logic [CONTEXTS-1:0] rec_done_nxt;
  logic release_nxt;
  logic [CTX_W-1:0] release_ctx_nxt;
  logic ctx_all_free;
  logic ctx_claimed;

  always_comb begin
    ctx_all_free = 1'b1;
    ctx_claimed  = 1'b0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (ctx_state_r[ctx] != CTX_FREE) begin
        ctx_all_free = 1'b0;
      end
      if (ctx_state_r[ctx] == CTX_LIVE || ctx_state_r[ctx] == CTX_WAIT ||
          ctx_state_r[ctx] == CTX_WBACK) begin
        ctx_claimed = 1'b1;
      end
    end
  end

  // halt
  logic halted_r;
  logic halted_nxt;
  logic halt_set;
  logic [AXI_ADDR_W-1:0] err_addr_r;
  logic [AXI_ADDR_W-1:0] err_addr_nxt;
  logic clear_pend_r;
  logic clear_pend_nxt;
  logic restart;

  assign halt_set = !halted_r && (r_error || b_error);
  assign restart  = clear_pend_r && !wb_busy && !rd_busy;

  // flush
  logic wr_idle;
  logic flush_ok;
  logic flush_accept;

  assign flush_ok = !i_running && ring_idle && !rd_busy && !wb_busy && ctx_all_free && dump_idle &&
      wr_idle;
  assign flush_accept = i_flush_req && flush_ok;

  // write responses: a point is written at the later of its last record and its last dump burst
  assign wb_done = b_fire && b_wb;
  assign b_ok = b_fire && !b_wb && b_point_end && !b_error && !halted_r;
  assign rec_written = b_ok && !b_dump && ctx_state_r[b_ctx] == CTX_WAIT;
  assign dump_written = b_ok && b_dump;
  assign point_written = (rec_written && !dump_pend_r[b_ctx]) ||
      (dump_written && rec_done_r[b_ctx]);

  lrp_dma_ring u_ring (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (i_ctx),
      .i_ring_base        (i_ring_base),
      .i_ring_size        (i_ring_size),
      .i_ring_write       (i_ring_write),
      .i_desc_head        (i_desc_head),
      .o_desc_tail        (o_desc_tail),
      .i_claim_req        (i_claim_req),
      .i_claim_ctx        (i_claim_ctx),
      .o_claim_ack        (o_claim_ack),
      .o_claim_drop       (o_claim_drop),
      .o_claim_take       (claim_take),
      .o_claim_reject     (claim_reject),
      .o_claim_sel        (claim_sel),
      .o_claim_buf        (claim_buf),
      .i_halted           (halted_r),
      .i_halt_set         (halt_set),
      .i_clear_pend       (clear_pend_r),
      .i_restart          (restart),
      .i_flush_req        (i_flush_req),
      .i_flush_accept     (flush_accept),
      .o_idle             (ring_idle),
      .o_evt_desc_done    (o_evt_desc_done),
      .i_rd_free          (rd_free),
      .o_rd_req           (rd_req),
      .o_rd_addr          (rd_req_addr),
      .o_rd_len           (rd_req_len),
      .o_rd_table         (rd_req_table),
      .i_r_fire           (r_fire),
      .i_r_error          (r_error),
      .i_r_table          (rd_table),
      .i_rdata            (i_rdata),
      .o_tbl_room         (tbl_room),
      .o_tbl_load_start   (o_tbl_load_start),
      .o_tbl_wr_valid     (o_tbl_wr_valid),
      .o_tbl_wr           (o_tbl_wr),
      .o_tbl_load_done    (o_tbl_load_done),
      .i_tbl_hold         (i_tbl_hold),
      .i_factory_active   (i_factory_active),
      .i_tbl_clear_done   (i_tbl_clear_done),
      .o_tbl_busy         (o_tbl_busy),
      .o_tbl_wait         (tbl_wait),
      .o_angle_load_start (o_angle_load_start),
      .o_angle_wr_valid   (o_angle_wr_valid),
      .o_angle_wr         (o_angle_wr),
      .o_angle_load_done  (o_angle_load_done),
      .o_wbq_valid        (wbq_valid),
      .o_wbq_data         (wbq_data),
      .o_wbq_point        (wbq_point),
      .o_wbq_ctx          (wbq_ctx),
      .o_wb_addr          (wb_addr),
      .i_wb_issue         (wb_issue),
      .i_wb_done          (wb_done),
      .i_wb_error         (b_error),
      .i_point_written    (point_written),
      .i_point_written_ctx(b_ctx)
  );

  // dump beats, histogram words or the mask block
  logic dump_beat_valid;
  logic [AXI_DATA_W-1:0] dump_beat_data;
  logic dump_beat_pop;

  lrp_dma_axi u_axi (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_halted         (halted_r),
      .i_halt_set       (halt_set),
      .i_rd_req         (rd_req),
      .i_rd_addr        (rd_req_addr),
      .i_rd_len         (rd_req_len),
      .i_rd_table       (rd_req_table),
      .o_rd_free        (rd_free),
      .o_rd_busy        (rd_busy),
      .o_rd_table       (rd_table),
      .o_rd_addr        (rd_addr),
      .i_tbl_room       (tbl_room),
      .o_r_fire         (r_fire),
      .o_r_error        (r_error),
      .i_wbq_valid      (wbq_valid),
      .i_wbq_data       (wbq_data),
      .i_wbq_point      (wbq_point),
      .i_wbq_ctx        (wbq_ctx),
      .i_wb_addr        (wb_addr),
      .o_wb_issue       (wb_issue),
      .o_wb_busy        (wb_busy),
      .o_wb_point       (wb_point),
      .o_wb_ctx         (wb_ctx),
      .i_rec_valid      (rec_head_valid),
      .i_rec_discard    (rec_head_discard),
      .i_rec_point_end  (rec_head_point_end),
      .i_rec_long       (rec_head_long),
      .i_rec_ctx        (rec_head_ctx),
      .i_rec_addr       (rec_head_addr),
      .i_rec_data       (rec_beat_data),
      .o_rec_half       (rec_half),
      .o_rec_beat       (rec_beat),
      .o_rec_free       (rec_free),
      .i_dump_valid     (dump_valid),
      .i_dump_addr      (dump_addr),
      .i_dump_len       (dump_len),
      .i_dump_ctx       (dump_ctx),
      .i_dump_end       (dump_end),
      .o_dump_issue     (dump_issue),
      .o_dump_streaming (dump_streaming),
      .i_dump_beat_valid(dump_beat_valid),
      .i_dump_beat_data (dump_beat_data),
      .o_dump_beat_pop  (dump_beat_pop),
      .o_b_fire         (b_fire),
      .o_b_error        (b_error),
      .o_b_wb           (b_wb),
      .o_b_dump         (b_dump),
      .o_b_point_end    (b_point_end),
      .o_b_ctx          (b_ctx),
      .o_b_addr         (b_addr),
      .o_wr_idle        (wr_idle),
      .o_awvalid        (o_awvalid),
      .i_awready        (i_awready),
      .o_awid           (o_awid),
      .o_awaddr         (o_awaddr),
      .o_awlen          (o_awlen),
      .o_awsize         (o_awsize),
      .o_awburst        (o_awburst),
      .o_awcache        (o_awcache),
      .o_awprot         (o_awprot),
      .o_wvalid         (o_wvalid),
      .i_wready         (i_wready),
      .o_wdata          (o_wdata),
      .o_wstrb          (o_wstrb),
      .o_wlast          (o_wlast),
      .i_bvalid         (i_bvalid),
      .o_bready         (o_bready),
      .i_bid            (i_bid),
      .i_bresp          (i_bresp),
      .o_arvalid        (o_arvalid),
      .i_arready        (i_arready),
      .o_arid           (o_arid),
      .o_araddr         (o_araddr),
      .o_arlen          (o_arlen),
      .o_arsize         (o_arsize),
      .o_arburst        (o_arburst),
      .o_arcache        (o_arcache),
      .o_arprot         (o_arprot),
      .i_rvalid         (i_rvalid),
      .o_rready         (o_rready),
      .i_rid            (i_rid),
      .i_rresp          (i_rresp),
      .i_rlast          (i_rlast)
  );

  // items of points not claimed, or after a halt, go through the buffer marked for discard
  assign item_discard = halted_r || ctx_state_r[i_rec.item.rec.ctx] != CTX_LIVE;

  lrp_dma_rec u_rec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (i_ctx),
      .i_item_valid    (i_rec_valid),
      .i_item          (i_rec),
      .i_item_discard  (item_discard),
      .i_item_base     (ctx_buf_r[i_rec.item.rec.ctx]),
      .i_discard_all   (halt_set),
      .o_head_valid    (rec_head_valid),
      .o_head_discard  (rec_head_discard),
      .o_head_point_end(rec_head_point_end),
      .o_head_ctx      (rec_head_ctx),
      .o_head_long     (rec_head_long),
      .o_head_addr     (rec_head_addr),
      .i_half          (rec_half),
      .i_beat          (rec_beat),
      .o_beat_data     (rec_beat_data),
      .i_head_free     (rec_free)
  );

  // histogram dump
  assign dump_start = claim_take && i_ctx[claim_sel].cfg.dump;

  lrp_dma_dump u_dump (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_live_start  (dump_start),
      .i_live_ctx    (claim_sel),
      .i_ctx         (i_ctx),
      .i_ctx_buf     (dump_buf_r),
      .i_halted      (halted_r),
      .i_halt_set    (halt_set),
      .i_sweep       (i_sweep),
      .i_sweep_data  (i_sweep_data),
      .i_ref_data    (i_ref_data),
      .i_sweep_ecc   (i_sweep_ecc),
      .i_ref_ecc     (i_ref_ecc),
      .o_dump_ok     (o_dump_ok),
      .o_mask_buf    (o_mask_buf),
      .o_mask_beat   (o_mask_beat),
      .i_masks       (i_masks),
      .o_burst_valid (dump_valid),
      .o_burst_addr  (dump_addr),
      .o_burst_len   (dump_len),
      .o_burst_ctx   (dump_ctx),
      .o_burst_end   (dump_end),
      .i_burst_issue (dump_issue),
      .i_streaming   (dump_streaming),
      .o_beat_valid  (dump_beat_valid),
      .o_beat_data   (dump_beat_data),
      .i_beat_pop    (dump_beat_pop),
      .i_ecc_inj     (i_ecc_inj),
      .o_ecc_ev      (o_ecc_ev),
      .o_ecc_inj_done(o_ecc_inj_done),
      .o_idle        (dump_idle)
  );

  always_comb begin
    logic rel_found;

    ctx_state_nxt = ctx_state_r;
    ctx_buf_nxt = ctx_buf_r;
    dump_buf_nxt = dump_buf_r;
    rel_pend_nxt = rel_pend_r;
    dump_pend_nxt = dump_pend_r;
    rec_done_nxt = rec_done_r;
    release_nxt = 1'b0;
    release_ctx_nxt = o_release_ctx;
    halted_nxt = halted_r;
    err_addr_nxt = err_addr_r;
    clear_pend_nxt = clear_pend_r;

    // claim answered by the ring
    if (claim_reject) begin
      ctx_state_nxt[claim_sel] = CTX_DROP;
    end
    if (claim_take) begin
      ctx_state_nxt[claim_sel] = CTX_LIVE;
      ctx_buf_nxt[claim_sel] = claim_buf;
      // the histograms of a point with long records start 4 KB later
      dump_buf_nxt[claim_sel] = {
        claim_buf[AXI_ADDR_W-1:12] + (AXI_ADDR_W - 12)'(i_ctx[claim_sel].cfg.xyz), claim_buf[11:0]
      };
      dump_pend_nxt[claim_sel] = i_ctx[claim_sel].cfg.dump;
      rec_done_nxt[claim_sel] = 1'b0;
    end

    // last record and last dump burst written
    if (rec_written) begin
      rec_done_nxt[b_ctx] = 1'b1;
    end
    if (dump_written) begin
      dump_pend_nxt[b_ctx] = 1'b0;
    end

    // record items: channel 63 closes the point
    if (i_rec_valid && i_rec.item.rec.last && i_rec.item.rec.chan == LAST_CHAN) begin
      unique case (ctx_state_r[i_rec.item.rec.ctx])
        CTX_LIVE: begin
          ctx_state_nxt[i_rec.item.rec.ctx] = CTX_WAIT;
        end
        CTX_DROP, CTX_ABORT: begin
          ctx_state_nxt[i_rec.item.rec.ctx] = CTX_FREE;
          rel_pend_nxt[i_rec.item.rec.ctx]  = 1'b1;
        end
        CTX_FREE, CTX_WAIT, CTX_WBACK: begin
        end
      endcase
    end

    // write responses
    if (b_fire && b_error && !halted_r) begin
      err_addr_nxt = b_addr;
    end
    if (wb_done && wb_point) begin
      ctx_state_nxt[wb_ctx] = CTX_FREE;
      rel_pend_nxt[wb_ctx]  = 1'b1;
    end
    if (r_error && !halted_r) begin
      err_addr_nxt = rd_addr;
    end

    // write-back issued
    if (wb_issue && wbq_point) begin
      ctx_state_nxt[wbq_ctx] = CTX_WBACK;
    end

    // error clear waits for the bus to go quiet
    if (i_err_clear && halted_r) begin
      clear_pend_nxt = 1'b1;
    end
    if (restart) begin
      halted_nxt = 1'b0;
      clear_pend_nxt = 1'b0;
    end

    // halt, applied over everything above
    if (halt_set) begin
      halted_nxt = 1'b1;
      dump_pend_nxt = '0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (ctx_state_nxt[ctx] == CTX_LIVE) begin
          ctx_state_nxt[ctx] = CTX_ABORT;
        end else if (ctx_state_nxt[ctx] == CTX_WAIT) begin
          ctx_state_nxt[ctx] = CTX_FREE;
          rel_pend_nxt[ctx]  = 1'b1;
        end
      end
    end

    // one release per cycle, lowest context first
    rel_found = 1'b0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (rel_pend_r[ctx] && !rel_found) begin
        rel_found = 1'b1;
        release_nxt = 1'b1;
        release_ctx_nxt = CTX_W'(ctx);
        rel_pend_nxt[ctx] = 1'b0;
      end
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_state_r <= {CONTEXTS{CTX_FREE}};
      rel_pend_r <= '0;
      dump_pend_r <= '0;
      rec_done_r <= '0;
      o_ctx_release <= 1'b0;
      o_release_ctx <= '0;
      o_rec_pop <= 1'b0;
      halted_r <= 1'b0;
      err_addr_r <= '0;
      clear_pend_r <= 1'b0;
      o_evt_axi_err <= 1'b0;
      o_flush_done <= 1'b0;
      o_flush_refused <= 1'b0;
    end else begin
      ctx_state_r <= ctx_state_nxt;
      rel_pend_r <= rel_pend_nxt;
      dump_pend_r <= dump_pend_nxt;
      rec_done_r <= rec_done_nxt;
      o_ctx_release <= release_nxt;
      o_release_ctx <= release_ctx_nxt;
      o_rec_pop <= rec_free;
      halted_r <= halted_nxt;
      err_addr_r <= err_addr_nxt;
      clear_pend_r <= clear_pend_nxt;
      o_evt_axi_err <= halt_set;
      o_flush_done <= flush_accept;
      o_flush_refused <= i_flush_req && !flush_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_buf_r  <= ctx_buf_nxt;
    dump_buf_r <= dump_buf_nxt;
  end

  // status
  assign o_drop_inc = o_claim_drop;
  assign o_evt_drop = o_claim_drop;
  assign o_halted = halted_r;
  assign o_err_addr = err_addr_r;
  assign o_busy = !ring_idle || tbl_wait || rd_busy || wb_busy || ctx_claimed || !dump_idle ||
      !wr_idle;

`ifndef SYNTHESIS
  a_item_owner :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rec_valid |-> ctx_state_r[i_rec.item.rec.ctx] inside {CTX_LIVE, CTX_DROP, CTX_ABORT});

  // the transform and the record layout follow the same context bit
  a_item_long_of_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rec_valid |-> i_rec.xyz_on == i_ctx[i_rec.item.rec.ctx].cfg.xyz);

  a_flush_answer :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(o_flush_done && o_flush_refused));

  a_claim_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_claim_req, i_rec_valid, i_flush_req, i_err_clear}
  ));

  a_claim_on_free_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      claim_take || claim_reject |-> ctx_state_r[claim_sel] == CTX_FREE);

  a_dump_end_of_claimed_point :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      dump_written |-> dump_pend_r[b_ctx] && ctx_state_r[b_ctx] inside {CTX_LIVE, CTX_WAIT});

  a_write_back_of_waiting_point :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      wb_issue && wbq_point |-> ctx_state_r[wbq_ctx] == CTX_WAIT);

  // with every context free, the dump path can only hold data of a point aborted by a halt
  a_dump_busy_only_after_halt :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      ctx_all_free && !dump_idle |-> u_dump.abort_r);

  a_no_dump_burst_without_context :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ctx_all_free |-> !dump_valid);
`endif

endmodule
