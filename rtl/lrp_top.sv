module lrp_top
  import lrp_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // event lanes
    input  logic [    EV_LANES-1:0]       i_tdc_valid,
    input  logic [    EV_LANES-1:0][31:0] i_tdc_data,
    output logic [    EV_LANES-1:0]       o_tdc_ready,
    // shot markers
    input  logic                          i_mrk_valid,
    input  logic [       TAG_W-1:0]       i_mrk_tag,
    output logic                          o_mrk_ready,
    // temperature sensor
    input  logic [      TEMP_W-1:0]       i_temp_code,
    // scan encoder
    input  logic [     ANGLE_W-1:0]       i_scan_angle,
    // apb
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic [  APB_ADDR_W-1:0]       i_paddr,
    input  logic [            31:0]       i_pwdata,
    input  logic [             3:0]       i_pstrb,
    input  logic [             2:0]       i_pprot,
    output logic [            31:0]       o_prdata,
    output logic                          o_pready,
    output logic                          o_pslverr,
    output logic                          o_irq,
    // shot code
    input  logic                          i_code_req_valid,
    input  logic [       TAG_W-1:0]       i_code_req_tag,
    output logic                          o_code_req_ready,
    output logic                          o_code_rsp_valid,
    output logic [       TAG_W-1:0]       o_code_rsp_tag,
    output logic [CODE_DELAY_W-1:0]       o_code_rsp_delay,
    // axi write address
    output logic                          o_awvalid,
    input  logic                          i_awready,
    output logic [    AXI_ID_W-1:0]       o_awid,
    output logic [  AXI_ADDR_W-1:0]       o_awaddr,
    output logic [             7:0]       o_awlen,
    output logic [             2:0]       o_awsize,
    output logic [             1:0]       o_awburst,
    output logic [             3:0]       o_awcache,
    output logic [             2:0]       o_awprot,
    // axi write data
    output logic                          o_wvalid,
    input  logic                          i_wready,
    output logic [  AXI_DATA_W-1:0]       o_wdata,
    output logic [  AXI_STRB_W-1:0]       o_wstrb,
    output logic                          o_wlast,
    // axi write response
    input  logic                          i_bvalid,
    output logic                          o_bready,
    input  logic [    AXI_ID_W-1:0]       i_bid,
    input  logic [             1:0]       i_bresp,
    // axi read address
    output logic                          o_arvalid,
    input  logic                          i_arready,
    output logic [    AXI_ID_W-1:0]       o_arid,
    output logic [  AXI_ADDR_W-1:0]       o_araddr,
    output logic [             7:0]       o_arlen,
    output logic [             2:0]       o_arsize,
    output logic [             1:0]       o_arburst,
    output logic [             3:0]       o_arcache,
    output logic [             2:0]       o_arprot,
    // axi read data
    input  logic                          i_rvalid,
    output logic                          o_rready,
    input  logic [    AXI_ID_W-1:0]       i_rid,
    input  logic [  AXI_DATA_W-1:0]       i_rdata,
    input  logic [             1:0]       i_rresp,
    input  logic                          i_rlast
);

  // reset tree
  logic [ RST_LEAVES-1:0] rst_n;
  logic [PORT_GROUPS-1:0] port_en;

  lrp_reset u_reset (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_rst_n  (rst_n),
      .o_port_en(port_en)
  );

  // handshakes held off in reset
  // A registered valid or ready still shows its last value in the first cycle of
  // its unit's reset, so each group is gated by the enable register of its unit.
  logic [EV_LANES-1:0] tdc_ready;
  logic                mrk_ready;
  logic                awvalid;
  logic                wvalid;
  logic                bready;
  logic                arvalid;
  logic                rready;
  logic                pready;
  logic                code_req_ready;
  logic                code_rsp_valid;

  assign o_tdc_ready = tdc_ready & {EV_LANES{port_en[PORT_EVENTS]}};
  assign o_mrk_ready = mrk_ready & port_en[PORT_EVENTS];
  assign o_awvalid   = awvalid & port_en[PORT_AXI];
  assign o_wvalid    = wvalid & port_en[PORT_AXI];
  assign o_bready    = bready & port_en[PORT_AXI];
  assign o_arvalid   = arvalid & port_en[PORT_AXI];
  assign o_rready    = rready & port_en[PORT_AXI];
  assign o_pready    = pready & port_en[PORT_APB];
  assign o_code_req_ready = code_req_ready & port_en[PORT_CODE];
  assign o_code_rsp_valid = code_rsp_valid & port_en[PORT_CODE];

  // configuration and contexts
  logic                                                      arm;
  cfg_t                                                      cfg;
  code_cfg_t                                                 code_cfg;
  ctx_t       [        CONTEXTS-1:0]                         ctx;
  logic                                                      ctx_free;
  logic       [           CTX_W-1:0]                         ctx_next;

  // point sequencing
  logic                                                      point_start;
  logic       [           CTX_W-1:0]                         point_ctx;
  logic                                                      point_buf;
  logic                                                      point_close;
  logic       [           CTX_W-1:0]                         close_ctx;
  pt_flags_t                                                 close_flags;
  logic                                                      synced;
  logic                                                      running;
  cnt_inc_t                                                  cnt_inc;

  // ingress to histogram
  logic       [           BANKS-1:0][          EV_LANES-1:0] upd_valid;
  upd_t       [           BANKS-1:0][          EV_LANES-1:0] upd;
  logic       [           BANKS-1:0][           LEVEL_W-1:0] fifo_level;
  logic                                                      init_done;
  logic       [         BUFFERS-1:0]                         buf_free;
  logic                                                      fence_done;
  logic                                                      fence_buf;
  logic       [           BANKS-1:0][            HITS_W-1:0] sat_events;

  // accepted events for the monitors
  logic       [        EV_LANES-1:0]                         acc_valid;
  logic       [        EV_LANES-1:0][              CH_W-1:0] acc_chan;
  logic       [        EV_LANES-1:0]                         ref_evt_valid;
  logic       [        EV_LANES-1:0]                         ref_evt_chan;
  logic       [        EV_LANES-1:0][              TS_W-1:0] ref_evt_ts;
  logic                                                      shot_close;
  logic       [           CTX_W-1:0]                         shot_ctx;

  // zoom points
  logic                                                      coarse_valid;
  logic       [           CTX_W-1:0]                         coarse_ctx;
  logic                                                      coarse_buf;
  logic                                                      pick_done;
  pick_pos_t                                                 pick_pos;
  bin_t       [        RX_BANKS-1:0]                         pick_data;
  logic       [        EV_LANES-1:0]                         mask_buf;
  logic       [        EV_LANES-1:0][                   5:0] mask_chan;
  logic       [        EV_LANES-1:0][             PAGES-1:0] ing_mask;
  logic       [         SHOTS_W-1:0]                         close_n_fine;
  logic                                                      close_short;
  logic                                                      guard;
  logic       [           CTX_W-1:0]                         guard_ctx;
  zinfo_t     [      PROC_LANES-1:0]                         sweep_info;
  logic       [      PROC_LANES-1:0]                         lane_coarse_sat;
  logic                                                      dma_mask_buf;
  logic       [                 2:0]                         dma_mask_beat;
  logic       [      AXI_DATA_W-1:0]                         dma_masks;

  // sweep
  logic                                                      sweep_start;
  logic                                                      sweep_buf;
  logic       [           CTX_W-1:0]                         sweep_ctx;
  logic                                                      sweep_busy;
  logic                                                      chan_credit;
  logic                                                      slot_issue;
  logic                                                      dump_ok;
  sweep_t                                                    sweep;
  bin_t       [        RX_BANKS-1:0]                         sweep_data;
  bin_t       [    REF_CHANNELS-1:0]                         ref_data;
  logic       [        RX_BANKS-1:0]                         hist_sweep_ecc;
  logic       [    REF_CHANNELS-1:0]                         hist_ref_ecc;
  logic                                                      ctx_busy;

  // processing lanes
  lane_bin_t  [      PROC_LANES-1:0]                         lane_bin;
  logic       [      PROC_LANES-1:0]                         lane_ecc;
  bg_res_t    [      PROC_LANES-1:0]                         lane_bg;
  root_req_t  [      PROC_LANES-1:0]                         lane_root_req;
  root_res_t  [      PROC_LANES-1:0]                         lane_root_res;
  logic       [      PROC_LANES-1:0][LOCAL_REJECT_INC_W-1:0] lane_reject_inc;
  logic       [      PROC_LANES-1:0]                         cand_valid;
  echo_item_t [      PROC_LANES-1:0]                         cand;
  logic       [      PROC_LANES-1:0]                         win_read;
  win_ptr_t   [      PROC_LANES-1:0]                         win_read_ptr;
  echo_win_t  [      PROC_LANES-1:0]                         win_data;

  // shared back end
  logic                                                      merged_valid;
  echo_cand_t                                                merged;
  logic                                                      meas_valid;
  echo_meas_t                                                meas;
  logic                                                      cal_valid;
  cand_rec_t                                                 cal_item;
  logic                                                      rec_valid;
  coinc_rec_t                                                rec;
  logic                                                      xyz_valid;
  xyz_rec_t                                                  xyz_rec;
  logic       [COINC_DROP_INC_W-1:0]                         coinc_drop_inc;
  logic                                                      rec_pop;
  logic                                                      ref_valid;
  ref_res_t                                                  ref_res;
  logic                                                      ref_ecc;
  logic                                                      ref_missing_inc;
  logic                                                      ref_double_inc;

  // dma control
  logic       [      AXI_ADDR_W-1:0]                         ring_base;
  logic       [                15:0]                         ring_size;
  logic                                                      ring_write;
  logic       [                15:0]                         desc_head;
  logic       [                15:0]                         desc_tail;
  logic                                                      flush_req;
  logic                                                      flush_done;
  logic                                                      flush_refused;
  logic                                                      err_clear;
  logic                                                      dma_halted;
  logic                                                      dma_busy;
  logic       [      AXI_ADDR_W-1:0]                         dma_err_addr;
  logic                                                      drop_inc;
  logic                                                      evt_desc_done;
  logic                                                      evt_drop;
  logic                                                      evt_axi_err;
  logic                                                      claim_req;
  logic       [           CTX_W-1:0]                         claim_ctx;
  logic                                                      claim_ack;
  logic                                                      claim_drop;
  logic                                                      ctx_release;
  logic       [           CTX_W-1:0]                         release_ctx;

  // calibration table and control
  logic                                                      tbl_load_start;
  logic                                                      tbl_wr_valid;
  tbl_wr_t                                                   tbl_wr;
  logic                                                      tbl_load_done;
  logic                                                      tbl_rd_req;
  logic       [      TBL_ADDR_W-1:0]                         tbl_rd_addr;
  logic                                                      tbl_rd_shadow;
  logic                                                      tbl_rd_valid;
  logic       [                31:0]                         tbl_rd_data;
  logic                                                      factory_start;
  logic       [                15:0]                         target_t;
  logic                                                      shadow_ready;
  logic                                                      factory_busy;
  logic                                                      evt_cal_done;
  logic                                                      evt_cal_err;
  logic       [        CHANNELS-1:0]                         cal_fail;
  logic                                                      evt_drift;
  logic                                                      factory_active;
  logic                                                      tbl_hold;
  logic                                                      tbl_busy;

  // angle table
  logic                                                      angle_load_start;
  logic                                                      angle_wr_valid;
  angle_wr_t                                                 angle_wr;
  logic                                                      angle_load_done;
  logic                                                      angle_active_valid;
  logic                                                      angle_shadow_ready;
  logic       [         SWAPS_W-1:0]                         angle_swaps;

  // health
  logic       [                15:0]                         rate_hi;
  logic       [                15:0]                         rate_lo;
  logic       [                15:0]                         sat_thr;
  logic       [         STUCK_W-1:0]                         stuck_thr;
  logic       [           CNT_W-1:0]                         stuck_min;
  logic       [        HEALTH_W-1:0]                         health_status;
  logic       [        HEALTH_W-1:0]                         health_clear;
  logic       [            CH_W-1:0]                         health_chan;
  logic       [            CH_W-1:0]                         stuck_chan;
  logic       [     RX_CHANNELS-1:0]                         stuck_map;
  logic                                                      evt_health;

  // memory protection
  ecc_cfg_t                                                  ecc_cfg;
  ecc_inj_t                                                  ecc_inj;
  ecc_ev_t        [     ECC_CLASSES-1:0]                     ecc_ev;
  ecc_inj_done_t  [     ECC_CLASSES-1:0]                     ecc_inj_done;
  logic                                                      tbl_clear_done;

  // ingress
  lrp_ingress u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n[RST_INGRESS]),
      .i_tdc_valid    (i_tdc_valid),
      .i_tdc_data     (i_tdc_data),
      .o_tdc_ready    (tdc_ready),
      .i_mrk_valid    (i_mrk_valid),
      .i_mrk_tag      (i_mrk_tag),
      .o_mrk_ready    (mrk_ready),
      .i_arm          (arm),
      .i_cfg          (cfg),
      .i_init_done    (init_done),
      .i_buf_free     (buf_free),
      .i_ctx_free     (ctx_free),
      .i_ctx_next     (ctx_next),
      .o_point_start  (point_start),
      .o_point_ctx    (point_ctx),
      .o_point_buf    (point_buf),
      .o_point_close  (point_close),
      .o_close_ctx    (close_ctx),
      .o_close_flags  (close_flags),
      .o_synced       (synced),
      .o_running      (running),
      .o_upd_valid    (upd_valid),
      .o_upd          (upd),
      .i_fifo_level   (fifo_level),
      .o_cnt          (cnt_inc),
      .o_acc_valid    (acc_valid),
      .o_acc_chan     (acc_chan),
      .o_ref_evt_valid(ref_evt_valid),
      .o_ref_evt_chan (ref_evt_chan),
      .o_ref_evt_ts   (ref_evt_ts),
      .o_shot_close   (shot_close),
      .o_shot_ctx     (shot_ctx),
      .o_coarse_valid (coarse_valid),
      .o_coarse_ctx   (coarse_ctx),
      .o_coarse_buf   (coarse_buf),
      .i_pick_done    (pick_done),
      .o_mask_buf     (mask_buf),
      .o_mask_chan    (mask_chan),
      .i_mask         (ing_mask),
      .o_close_n_fine (close_n_fine),
      .o_close_short  (close_short),
      .o_guard        (guard),
      .o_guard_ctx    (guard_ctx)
  );

  // histogram banks
  lrp_hist u_hist (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n[RST_HIST]),
      .i_upd_valid   (upd_valid),
      .i_upd         (upd),
      .o_fifo_level  (fifo_level),
      .o_init_done   (init_done),
      .o_fence_done  (fence_done),
      .o_fence_buf   (fence_buf),
      .o_sat_events  (sat_events),
      .i_sweep_start (sweep_start),
      .i_sweep_buf   (sweep_buf),
      .i_sweep_ctx   (sweep_ctx),
      .i_sweep_dump  (ctx[sweep_ctx].cfg.dump),
      .o_sweep_busy  (sweep_busy),
      .o_buf_free    (buf_free),
      .i_chan_credit (chan_credit),
      .o_slot_issue  (slot_issue),
      .i_dump_ok     (dump_ok),
      .o_sweep       (sweep),
      .o_sweep_data  (sweep_data),
      .o_ref_data    (ref_data),
      .i_coarse_valid(coarse_valid),
      .i_coarse_ctx  (coarse_ctx),
      .i_coarse_buf  (coarse_buf),
      .i_pick_done   (pick_done),
      .o_pick_pos    (pick_pos),
      .o_pick_data   (pick_data),
      .o_sweep_ecc   (hist_sweep_ecc),
      .o_ref_ecc     (hist_ref_ecc),
      .i_arm         (arm),
      .i_running     (running),
      .i_ctx_busy    (ctx_busy),
      .i_ecc_cfg     (ecc_cfg),
      .i_ecc_inj     (ecc_inj),
      .o_ecc_ev      (ecc_ev[ECC_HIST]),
      .o_ecc_inj_done(ecc_inj_done[ECC_HIST])
  );

  // page masks and pickers
  lrp_zoom u_zoom (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n[RST_ZOOM]),
      .i_ctx       (ctx),
      .i_stuck_min (stuck_min),
      .i_pick_pos  (pick_pos),
      .i_pick_data (pick_data),
      .o_pick_done (pick_done),
      .i_ing_buf   (mask_buf),
      .i_ing_chan  (mask_chan),
      .o_ing_mask  (ing_mask),
      .i_sweep_buf (ctx[sweep.ctx].buf_sel),
      .i_sweep_slot(sweep.slot),
      .o_sweep_info(sweep_info),
      .i_dma_buf   (dma_mask_buf),
      .i_dma_beat  (dma_mask_beat),
      .o_dma_masks (dma_masks)
  );

  // processing lanes
  for (genvar lane = 0; lane < PROC_LANES; lane++) begin : g_lane
    lrp_pileup u_pileup (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n[RST_LANE+RST_PER_LANE*lane]),
        .i_ctx       (ctx),
        .i_sweep     (sweep),
        .i_bin       (sweep_data[lane]),
        .i_zinfo     (sweep_info[lane]),
        .i_ecc       (hist_sweep_ecc[lane]),
        .o_bin       (lane_bin[lane]),
        .o_coarse_sat(lane_coarse_sat[lane]),
        .o_ecc       (lane_ecc[lane])
    );

    lrp_bg u_bg (
        .i_clk     (i_clk),
        .i_rst_n   (rst_n[RST_LANE+RST_PER_LANE*lane+1]),
        .i_ctx     (ctx),
        .i_bin     (lane_bin[lane]),
        .o_bg      (lane_bg[lane]),
        .i_root_req(lane_root_req[lane]),
        .o_root_res(lane_root_res[lane])
    );

    lrp_peak #(
        .LANE(lane)
    ) u_peak (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n[RST_LANE+RST_PER_LANE*lane+2]),
        .i_ctx         (ctx),
        .i_bin         (lane_bin[lane]),
        .i_bg          (lane_bg[lane]),
        .o_root_req    (lane_root_req[lane]),
        .i_root_res    (lane_root_res[lane]),
        .o_reject_inc  (lane_reject_inc[lane]),
        .i_coarse_sat  (lane_coarse_sat[lane]),
        .i_ecc         (lane_ecc[lane]),
        .o_cand_valid  (cand_valid[lane]),
        .o_cand        (cand[lane]),
        .i_win_read    (win_read[lane]),
        .i_win_read_ptr(win_read_ptr[lane]),
        .o_win_data    (win_data[lane])
    );
  end

  // in-order merge of lane results
  lrp_merge u_merge (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n[RST_MERGE]),
      .i_cand_valid  (cand_valid),
      .i_cand        (cand),
      .o_win_read    (win_read),
      .o_win_read_ptr(win_read_ptr),
      .i_win_data    (win_data),
      .i_slot_issue  (slot_issue),
      .o_chan_credit (chan_credit),
      .i_ref_valid   (ref_valid),
      .i_ref_ctx     (ref_res.ctx),
      .i_rec_pop     (rec_pop),
      .o_valid       (merged_valid),
      .o_cand        (merged)
  );

  lrp_interp u_interp (
      .i_clk  (i_clk),
      .i_rst_n(rst_n[RST_INTERP]),
      .i_ctx  (ctx),
      .i_valid(merged_valid),
      .i_cand (merged),
      .o_valid(meas_valid),
      .o_meas (meas)
  );

  // reference path
  lrp_ref u_ref (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[RST_REF]),
      .i_ctx        (ctx),
      .i_sweep      (sweep),
      .i_ref_data   (ref_data),
      .i_ref_ecc    (hist_ref_ecc),
      .i_evt_valid  (ref_evt_valid),
      .i_evt_chan   (ref_evt_chan),
      .i_evt_ts     (ref_evt_ts),
      .i_shot_close (shot_close),
      .i_shot_ctx   (shot_ctx),
      .o_ref_valid  (ref_valid),
      .o_ref        (ref_res),
      .o_ref_ecc    (ref_ecc),
      .o_missing_inc(ref_missing_inc),
      .o_double_inc (ref_double_inc)
  );

  // calibration
  lrp_cal u_cal (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n[RST_CAL]),
      .i_ctx           (ctx),
      .i_point_start   (point_start),
      .i_point_ctx     (point_ctx),
      .i_running       (running),
      .i_ref_valid     (ref_valid),
      .i_ref           (ref_res),
      .i_ref_ecc       (ref_ecc),
      .i_meas_valid    (meas_valid),
      .i_meas          (meas),
      .o_rec_valid     (cal_valid),
      .o_rec           (cal_item),
      .i_tbl_load_start(tbl_load_start),
      .i_tbl_wr_valid  (tbl_wr_valid),
      .i_tbl_wr        (tbl_wr),
      .i_tbl_load_done (tbl_load_done),
      .o_tbl_hold      (tbl_hold),
      .i_tbl_rd_req    (tbl_rd_req),
      .i_tbl_rd_addr   (tbl_rd_addr),
      .i_tbl_rd_shadow (tbl_rd_shadow),
      .o_tbl_rd_valid  (tbl_rd_valid),
      .o_tbl_rd_data   (tbl_rd_data),
      .i_factory_start (factory_start),
      .i_target_t      (target_t),
      .o_shadow_ready  (shadow_ready),
      .o_factory_busy  (factory_busy),
      .o_cal_done      (evt_cal_done),
      .o_cal_err       (evt_cal_err),
      .o_cal_fail      (cal_fail),
      .o_drift         (evt_drift),
      .i_ecc_cfg       (ecc_cfg),
      .i_ecc_inj       (ecc_inj),
      .o_tbl_ecc_ev    (ecc_ev[ECC_TABLE]),
      .o_tbl_inj_done  (ecc_inj_done[ECC_TABLE]),
      .o_coef_ecc_ev   (ecc_ev[ECC_COEF]),
      .o_coef_inj_done (ecc_inj_done[ECC_COEF]),
      .o_tbl_clear_done(tbl_clear_done)
  );

  // coincidence filter and echo cut
  lrp_coinc u_coinc (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n[RST_COINC]),
      .i_ctx      (ctx),
      .i_valid    (cal_valid),
      .i_item     (cal_item),
      .i_ref_valid(ref_valid),
      .i_ref_ctx  (ref_res.ctx),
      .i_ref_ecc  (ref_ecc),
      .o_valid    (rec_valid),
      .o_item     (rec),
      .o_drop_inc (coinc_drop_inc)
  );

  // cartesian transform
  lrp_xyz u_xyz (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n[RST_XYZ]),
      .i_ctx         (ctx),
      .i_valid       (rec_valid),
      .i_item        (rec),
      .o_valid       (xyz_valid),
      .o_item        (xyz_rec),
      .i_load_start  (angle_load_start),
      .i_wr_valid    (angle_wr_valid),
      .i_wr          (angle_wr),
      .i_load_done   (angle_load_done),
      .o_active_valid(angle_active_valid),
      .o_shadow_ready(angle_shadow_ready),
      .o_swaps       (angle_swaps)
  );

  // memory interface
  lrp_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n[RST_DMA]),
      .i_ctx             (ctx),
      .i_running         (running),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_write      (ring_write),
      .i_desc_head       (desc_head),
      .o_desc_tail       (desc_tail),
      .i_flush_req       (flush_req),
      .o_flush_done      (flush_done),
      .o_flush_refused   (flush_refused),
      .i_err_clear       (err_clear),
      .o_halted          (dma_halted),
      .o_busy            (dma_busy),
      .o_err_addr        (dma_err_addr),
      .o_drop_inc        (drop_inc),
      .o_evt_desc_done   (evt_desc_done),
      .o_evt_drop        (evt_drop),
      .o_evt_axi_err     (evt_axi_err),
      .i_claim_req       (claim_req),
      .i_claim_ctx       (claim_ctx),
      .o_claim_ack       (claim_ack),
      .o_claim_drop      (claim_drop),
      .o_ctx_release     (ctx_release),
      .o_release_ctx     (release_ctx),
      .i_rec_valid       (xyz_valid),
      .i_rec             (xyz_rec),
      .o_rec_pop         (rec_pop),
      .i_sweep           (sweep),
      .i_sweep_data      (sweep_data),
      .i_ref_data        (ref_data),
      .i_sweep_ecc       (hist_sweep_ecc),
      .i_ref_ecc         (hist_ref_ecc),
      .o_dump_ok         (dump_ok),
      .o_mask_buf        (dma_mask_buf),
      .o_mask_beat       (dma_mask_beat),
      .i_masks           (dma_masks),
      .o_tbl_load_start  (tbl_load_start),
      .o_tbl_wr_valid    (tbl_wr_valid),
      .o_tbl_wr          (tbl_wr),
      .o_tbl_load_done   (tbl_load_done),
      .i_tbl_hold        (tbl_hold),
      .i_factory_active  (factory_active),
      .i_tbl_clear_done  (tbl_clear_done),
      .o_tbl_busy        (tbl_busy),
      .o_angle_load_start(angle_load_start),
      .o_angle_wr_valid  (angle_wr_valid),
      .o_angle_wr        (angle_wr),
      .o_angle_load_done (angle_load_done),
      .i_ecc_inj         (ecc_inj),
      .o_ecc_ev          (ecc_ev[ECC_DUMP]),
      .o_ecc_inj_done    (ecc_inj_done[ECC_DUMP]),
      .o_awvalid         (awvalid),
      .i_awready         (i_awready),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_wvalid          (wvalid),
      .i_wready          (i_wready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .i_bvalid          (i_bvalid),
      .o_bready          (bready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp),
      .o_arvalid         (arvalid),
      .i_arready         (i_arready),
      .o_arid            (o_arid),
      .o_araddr          (o_araddr),
      .o_arlen           (o_arlen),
      .o_arsize          (o_arsize),
      .o_arburst         (o_arburst),
      .o_arcache         (o_arcache),
      .o_arprot          (o_arprot),
      .i_rvalid          (i_rvalid),
      .o_rready          (rready),
      .i_rid             (i_rid),
      .i_rdata           (i_rdata),
      .i_rresp           (i_rresp),
      .i_rlast           (i_rlast)
  );

  // monitors
  lrp_health u_health (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n[RST_HEALTH]),
      .i_rate_hi    (rate_hi),
      .i_rate_lo    (rate_lo),
      .i_sat_thr    (sat_thr),
      .i_acc_valid  (acc_valid),
      .i_acc_chan   (acc_chan),
      .i_sat_events (sat_events),
      .i_point_close(point_close),
      .i_fence_done (fence_done),
      .i_ref_valid  (ref_valid),
      .i_ref_have   (ref_res.have),
      .i_overrun    (cnt_inc.overrun),
      .i_ctx        (ctx),
      .i_sweep      (sweep),
      .i_sweep_data (sweep_data),
      .i_sweep_info (sweep_info),
      .i_stuck_thr  (stuck_thr),
      .i_stuck_min  (stuck_min),
      .i_clear      (health_clear),
      .o_status     (health_status),
      .o_chan       (health_chan),
      .o_stuck_chan (stuck_chan),
      .o_stuck_map  (stuck_map),
      .o_evt        (evt_health)
  );

  // registers, sequencer and interrupt
  lrp_regs u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n[RST_REGS]),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_prdata            (o_prdata),
      .o_pready            (pready),
      .o_pslverr           (o_pslverr),
      .o_irq               (o_irq),
      .i_temp_code         (i_temp_code),
      .i_scan_angle        (i_scan_angle),
      .o_arm               (arm),
      .o_code_cfg          (code_cfg),
      .o_cfg               (cfg),
      .o_ctx               (ctx),
      .o_ctx_free          (ctx_free),
      .o_ctx_next          (ctx_next),
      .o_ctx_busy          (ctx_busy),
      .i_point_start       (point_start),
      .i_point_ctx         (point_ctx),
      .i_point_buf         (point_buf),
      .i_point_close       (point_close),
      .i_close_ctx         (close_ctx),
      .i_close_flags       (close_flags),
      .i_close_n_fine      (close_n_fine),
      .i_close_short       (close_short),
      .i_guard             (guard),
      .i_guard_ctx         (guard_ctx),
      .i_synced            (synced),
      .i_running           (running),
      .i_cnt               (cnt_inc),
      .i_init_done         (init_done),
      .i_fence_done        (fence_done),
      .i_fence_buf         (fence_buf),
      .i_sat_events        (sat_events),
      .i_sweep_busy        (sweep_busy),
      .i_buf_free          (buf_free),
      .o_sweep_start       (sweep_start),
      .o_sweep_buf         (sweep_buf),
      .o_sweep_ctx         (sweep_ctx),
      .o_claim_req         (claim_req),
      .o_claim_ctx         (claim_ctx),
      .i_claim_ack         (claim_ack),
      .i_claim_drop        (claim_drop),
      .i_ctx_release       (ctx_release),
      .i_release_ctx       (release_ctx),
      .o_ring_base         (ring_base),
      .o_ring_size         (ring_size),
      .o_ring_write        (ring_write),
      .o_desc_head         (desc_head),
      .i_desc_tail         (desc_tail),
      .o_flush_req         (flush_req),
      .i_flush_done        (flush_done),
      .i_flush_refused     (flush_refused),
      .o_err_clear         (err_clear),
      .i_dma_halted        (dma_halted),
      .i_dma_busy          (dma_busy),
      .i_dma_err_addr      (dma_err_addr),
      .i_drop_inc          (drop_inc),
      .i_coinc_drop_inc    (coinc_drop_inc),
      .i_local_reject_inc  (lane_reject_inc),
      .i_evt_desc_done     (evt_desc_done),
      .i_evt_drop          (evt_drop),
      .i_evt_axi_err       (evt_axi_err),
      .o_factory_start     (factory_start),
      .i_tbl_busy          (tbl_busy),
      .o_factory_reads     (factory_active),
      .o_target_t          (target_t),
      .i_shadow_ready      (shadow_ready),
      .i_factory_busy      (factory_busy),
      .i_evt_cal_done      (evt_cal_done),
      .i_evt_cal_err       (evt_cal_err),
      .i_cal_fail          (cal_fail),
      .i_evt_drift         (evt_drift),
      .o_tbl_rd_req        (tbl_rd_req),
      .o_tbl_rd_addr       (tbl_rd_addr),
      .o_tbl_rd_shadow     (tbl_rd_shadow),
      .i_tbl_rd_valid      (tbl_rd_valid),
      .i_tbl_rd_data       (tbl_rd_data),
      .i_ref_valid         (ref_valid),
      .i_ref_have          (ref_res.have),
      .i_ref_missing_inc   (ref_missing_inc),
      .i_ref_double_inc    (ref_double_inc),
      .o_rate_hi           (rate_hi),
      .o_rate_lo           (rate_lo),
      .o_sat_thr           (sat_thr),
      .o_stuck_thr         (stuck_thr),
      .o_stuck_min         (stuck_min),
      .i_health_status     (health_status),
      .o_health_clear      (health_clear),
      .i_health_chan       (health_chan),
      .i_stuck_chan        (stuck_chan),
      .i_stuck_map         (stuck_map),
      .i_evt_health        (evt_health),
      .i_angle_active_valid(angle_active_valid),
      .i_angle_shadow_ready(angle_shadow_ready),
      .i_angle_swaps       (angle_swaps),
      .i_ecc_ev            (ecc_ev),
      .i_ecc_inj_done      (ecc_inj_done),
      .o_ecc_cfg           (ecc_cfg),
      .o_ecc_inj           (ecc_inj)
  );

  // shot code port
  lrp_code u_code (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n[RST_CODE]),
      .i_init_done(init_done),
      .i_cfg      (code_cfg),
      .i_req_valid(i_code_req_valid),
      .i_req_tag  (i_code_req_tag),
      .o_req_ready(code_req_ready),
      .o_rsp_valid(code_rsp_valid),
      .o_rsp_tag  (o_code_rsp_tag),
      .o_rsp_delay(o_code_rsp_delay)
  );

`ifndef SYNTHESIS
  // The merge's record credits are the only bound on the channels between calibration and the
  // DMA, so they must not exceed the slots of the filter and of the DMA record buffer.
  localparam int unsigned HELD_W = $clog2(COINC_SLOTS + 2);

  logic [HELD_W-1:0] held_cal_r;
  logic [HELD_W-1:0] held_dma_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n[RST_COINC]) begin
      held_cal_r <= '0;
      held_dma_r <= '0;
    end else begin
      held_cal_r <= held_cal_r + HELD_W'(cal_valid && cal_item.last) - HELD_W'(rec_pop);
      held_dma_r <= held_dma_r + HELD_W'(xyz_valid && xyz_rec.item.rec.last) - HELD_W'(rec_pop);
    end
  end

  initial begin
    a_record_credits : assert (u_merge.REC_CREDITS == COINC_SLOTS);
  end

  a_filter_within_credits :
  assert property (@(posedge i_clk) disable iff (rst_n[RST_COINC] !== 1'b1)
      held_cal_r <= HELD_W'(COINC_SLOTS));

  a_dma_record_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (rst_n[RST_COINC] !== 1'b1)
      held_dma_r <= HELD_W'(COINC_SLOTS) && held_dma_r <= held_cal_r);
`endif

endmodule
