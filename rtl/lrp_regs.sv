module lrp_regs
  import lrp_pkg::*;
(
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic                                                         i_psel,
    input  logic                                                         i_penable,
    input  logic                                                         i_pwrite,
    input  logic          [      APB_ADDR_W-1:0]                         i_paddr,
    input  logic          [                31:0]                         i_pwdata,
    // full-word registers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [                 3:0]                         i_pstrb,
    input  logic          [                 2:0]                         i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [                31:0]                         o_prdata,
    output logic                                                         o_pready,
    output logic                                                         o_pslverr,
    output logic                                                         o_irq,
    input  logic          [          TEMP_W-1:0]                         i_temp_code,
    input  logic          [         ANGLE_W-1:0]                         i_scan_angle,
    output logic                                                         o_arm,
    output code_cfg_t                                                    o_code_cfg,
    output cfg_t                                                         o_cfg,
    output ctx_t          [        CONTEXTS-1:0]                         o_ctx,
    output logic                                                         o_ctx_free,
    output logic          [           CTX_W-1:0]                         o_ctx_next,
    output logic                                                         o_ctx_busy,
    input  logic                                                         i_point_start,
    input  logic          [           CTX_W-1:0]                         i_point_ctx,
    input  logic                                                         i_point_buf,
    input  logic                                                         i_point_close,
    input  logic          [           CTX_W-1:0]                         i_close_ctx,
    input  pt_flags_t                                                    i_close_flags,
    input  logic          [         SHOTS_W-1:0]                         i_close_n_fine,
    input  logic                                                         i_close_short,
    input  logic                                                         i_guard,
    input  logic          [           CTX_W-1:0]                         i_guard_ctx,
    input  logic                                                         i_synced,
    input  logic                                                         i_running,
    input  cnt_inc_t                                                     i_cnt,
    input  logic                                                         i_init_done,
    input  logic                                                         i_fence_done,
    input  logic                                                         i_fence_buf,
    input  logic          [           BANKS-1:0][            HITS_W-1:0] i_sat_events,
    input  logic                                                         i_sweep_busy,
    input  logic          [         BUFFERS-1:0]                         i_buf_free,
    output logic                                                         o_sweep_start,
    output logic                                                         o_sweep_buf,
    output logic          [           CTX_W-1:0]                         o_sweep_ctx,
    output logic                                                         o_claim_req,
    output logic          [           CTX_W-1:0]                         o_claim_ctx,
    input  logic                                                         i_claim_ack,
    input  logic                                                         i_claim_drop,
    input  logic                                                         i_ctx_release,
    input  logic          [           CTX_W-1:0]                         i_release_ctx,
    output logic          [      AXI_ADDR_W-1:0]                         o_ring_base,
    output logic          [                15:0]                         o_ring_size,
    output logic                                                         o_ring_write,
    output logic          [                15:0]                         o_desc_head,
    input  logic          [                15:0]                         i_desc_tail,
    output logic                                                         o_flush_req,
    input  logic                                                         i_flush_done,
    input  logic                                                         i_flush_refused,
    output logic                                                         o_err_clear,
    input  logic                                                         i_dma_halted,
    input  logic                                                         i_dma_busy,
    input  logic          [      AXI_ADDR_W-1:0]                         i_dma_err_addr,
    input  logic                                                         i_drop_inc,
    input  logic          [COINC_DROP_INC_W-1:0]                         i_coinc_drop_inc,
    input  logic          [      PROC_LANES-1:0][LOCAL_REJECT_INC_W-1:0] i_local_reject_inc,
    input  logic                                                         i_evt_desc_done,
    input  logic                                                         i_evt_drop,
    input  logic                                                         i_evt_axi_err,
    output logic                                                         o_factory_start,
    input  logic                                                         i_tbl_busy,
    output logic                                                         o_factory_reads,
    output logic          [                15:0]                         o_target_t,
    input  logic                                                         i_shadow_ready,
    input  logic                                                         i_factory_busy,
    input  logic                                                         i_evt_cal_done,
    input  logic                                                         i_evt_cal_err,
    input  logic          [        CHANNELS-1:0]                         i_cal_fail,
    input  logic                                                         i_evt_drift,
    output logic                                                         o_tbl_rd_req,
    output logic          [      TBL_ADDR_W-1:0]                         o_tbl_rd_addr,
    output logic                                                         o_tbl_rd_shadow,
    input  logic                                                         i_tbl_rd_valid,
    input  logic          [                31:0]                         i_tbl_rd_data,
    input  logic                                                         i_ref_valid,
    input  logic          [    REF_CHANNELS-1:0]                         i_ref_have,
    input  logic                                                         i_ref_missing_inc,
    input  logic                                                         i_ref_double_inc,
    output logic          [                15:0]                         o_rate_hi,
    output logic          [                15:0]                         o_rate_lo,
    output logic          [                15:0]                         o_sat_thr,
    output logic          [         STUCK_W-1:0]                         o_stuck_thr,
    output logic          [           CNT_W-1:0]                         o_stuck_min,
    input  logic          [        HEALTH_W-1:0]                         i_health_status,
    output logic          [        HEALTH_W-1:0]                         o_health_clear,
    input  logic          [            CH_W-1:0]                         i_health_chan,
    input  logic          [            CH_W-1:0]                         i_stuck_chan,
    input  logic          [     RX_CHANNELS-1:0]                         i_stuck_map,
    input  logic                                                         i_evt_health,
    input  logic                                                         i_angle_active_valid,
    input  logic                                                         i_angle_shadow_ready,
    input  logic          [         SWAPS_W-1:0]                         i_angle_swaps,
    input  ecc_ev_t       [     ECC_CLASSES-1:0]                         i_ecc_ev,
    input  ecc_inj_done_t [     ECC_CLASSES-1:0]                         i_ecc_inj_done,
    output ecc_cfg_t                                                     o_ecc_cfg,
    output ecc_inj_t                                                     o_ecc_inj
);

  localparam int unsigned CAL_SHOTS_W = 20;
  localparam int unsigned COUNTERS = 18;

  logic write;
  logic cfg_hit;
  logic [31:0] cfg_rdata;
  logic cfg_illegal;
  logic [CAL_SHOTS_W-1:0] cal_shots;
  logic counter_clear;
  logic [COUNTERS-1:0][31:0] counter;
  logic [CTX_W:0] ctx_in_use;
  logic [TEMP_W-1:0] last_temp;
  logic factory_req;
  logic factory_cancel;
  logic factory_pending;
  logic factory_reads;
  logic [IRQ_W-1:0] int_status_r;
  logic [IRQ_W-1:0] int_enable_r;
  logic ecc_hit;
  logic [31:0] ecc_rdata;
  logic ecc_illegal;
  logic evt_ecc_ce;
  logic evt_ecc_ue;
  logic sub_hit;
  logic [31:0] sub_rdata;
  logic sub_illegal;

  assign factory_reads   = factory_pending || i_factory_busy;
  assign o_factory_reads = factory_reads;

  // the register files beside the apb port answer for their own offsets and read 0 elsewhere
  assign sub_hit         = cfg_hit || ecc_hit;
  assign sub_rdata       = cfg_rdata | ecc_rdata;
  assign sub_illegal     = cfg_illegal || ecc_illegal;

  // The DMA drops what it read of the old ring in the cycle in which DMA_BASE or DMA_SIZE takes a written value,
  // the access cycle of an accepted write. The strobe is formed from registers, to keep the APB inputs out of the
  // ring engine.
  logic ring_addr_r;

  always_ff @(posedge i_clk) begin
    ring_addr_r <= i_pwrite && (i_paddr == REG_DMA_BASE || i_paddr == REG_DMA_SIZE);
  end

  assign o_ring_write = ring_addr_r && o_pready && !o_pslverr;

  // apb port and the registers outside the point configuration
  lrp_regs_apb #(
      .COUNTERS   (COUNTERS),
      .CAL_SHOTS_W(CAL_SHOTS_W)
  ) u_apb (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .o_prdata            (o_prdata),
      .o_pready            (o_pready),
      .o_pslverr           (o_pslverr),
      .o_write             (write),
      .i_cfg_hit           (sub_hit),
      .i_cfg_rdata         (sub_rdata),
      .i_cfg_illegal       (sub_illegal),
      .i_running           (i_running),
      .i_synced            (i_synced),
      .i_init_done         (i_init_done),
      .i_dma_halted        (i_dma_halted),
      .i_dma_busy          (i_dma_busy),
      .i_shadow_ready      (i_shadow_ready),
      .i_factory_busy      (i_factory_busy),
      .i_ctx_in_use        (ctx_in_use),
      .i_buf_free          (i_buf_free),
      .i_temp_code         (i_temp_code),
      .i_last_temp         (last_temp),
      .i_desc_tail         (i_desc_tail),
      .i_dma_err_addr      (i_dma_err_addr),
      .i_counter           (counter),
      .i_int_status        (int_status_r),
      .i_int_enable        (int_enable_r),
      .i_health_status     (i_health_status),
      .i_health_chan       (i_health_chan),
      .i_stuck_chan        (i_stuck_chan),
      .i_stuck_map         (i_stuck_map),
      .i_cal_fail          (i_cal_fail),
      .i_angle_active_valid(i_angle_active_valid),
      .i_angle_shadow_ready(i_angle_shadow_ready),
      .i_angle_swaps       (i_angle_swaps),
      .o_arm               (o_arm),
      .o_target_t          (o_target_t),
      .o_cal_shots         (cal_shots),
      .o_ring_base         (o_ring_base),
      .o_ring_size         (o_ring_size),
      .o_desc_head         (o_desc_head),
      .o_rate_hi           (o_rate_hi),
      .o_rate_lo           (o_rate_lo),
      .o_sat_thr           (o_sat_thr),
      .o_stuck_thr         (o_stuck_thr),
      .o_stuck_min         (o_stuck_min),
      .o_counter_clear     (counter_clear),
      .o_code_cfg          (o_code_cfg),
      .o_tbl_rd_req        (o_tbl_rd_req),
      .o_tbl_rd_addr       (o_tbl_rd_addr),
      .o_tbl_rd_shadow     (o_tbl_rd_shadow),
      .i_tbl_rd_valid      (i_tbl_rd_valid),
      .i_tbl_rd_data       (i_tbl_rd_data),
      .o_flush_req         (o_flush_req),
      .i_flush_done        (i_flush_done),
      .i_flush_refused     (i_flush_refused),
      .o_err_clear         (o_err_clear),
      .o_health_clear      (o_health_clear),
      .i_factory_start     (o_factory_start),
      .i_evt_cal_err       (i_evt_cal_err)
  );

  // shadowed point configuration
  lrp_regs_cfg u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_addr          (i_paddr),
      .i_wdata         (i_pwdata),
      .i_write         (write),
      .o_hit           (cfg_hit),
      .o_rdata         (cfg_rdata),
      .o_illegal       (cfg_illegal),
      .i_arm           (o_arm),
      .i_running       (i_running),
      .i_ctx_in_use    (ctx_in_use),
      .i_factory_reads (factory_reads),
      .o_factory_req   (factory_req),
      .o_factory_cancel(factory_cancel),
      .o_cfg           (o_cfg)
  );

  // memory protection
  lrp_regs_ecc u_ecc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    (i_paddr),
      .i_wdata   (i_pwdata),
      .i_write   (write),
      .o_hit     (ecc_hit),
      .o_rdata   (ecc_rdata),
      .o_illegal (ecc_illegal),
      .i_ev      (i_ecc_ev),
      .i_inj_done(i_ecc_inj_done),
      .o_cfg     (o_ecc_cfg),
      .o_inj     (o_ecc_inj),
      .o_evt_ce  (evt_ecc_ce),
      .o_evt_ue  (evt_ecc_ue)
  );

  // point contexts, factory runs and sweeps
  lrp_seq #(
      .CAL_SHOTS_W(CAL_SHOTS_W)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (o_cfg),
      .i_temp_code      (i_temp_code),
      .i_scan_angle     (i_scan_angle),
      .i_synced         (i_synced),
      .o_ctx            (o_ctx),
      .o_ctx_free       (o_ctx_free),
      .o_ctx_next       (o_ctx_next),
      .o_ctx_in_use     (ctx_in_use),
      .o_last_temp      (last_temp),
      .i_point_start    (i_point_start),
      .i_point_ctx      (i_point_ctx),
      .i_point_buf      (i_point_buf),
      .i_point_close    (i_point_close),
      .i_close_ctx      (i_close_ctx),
      .i_close_flags    (i_close_flags),
      .i_close_n_fine   (i_close_n_fine),
      .i_close_short    (i_close_short),
      .i_guard          (i_guard),
      .i_guard_ctx      (i_guard_ctx),
      .i_ctx_release    (i_ctx_release),
      .i_release_ctx    (i_release_ctx),
      .i_fence_done     (i_fence_done),
      .i_fence_buf      (i_fence_buf),
      .i_sweep_busy     (i_sweep_busy),
      .o_sweep_start    (o_sweep_start),
      .o_sweep_buf      (o_sweep_buf),
      .o_sweep_ctx      (o_sweep_ctx),
      .o_claim_req      (o_claim_req),
      .o_claim_ctx      (o_claim_ctx),
      .i_claim_ack      (i_claim_ack),
      .i_claim_drop     (i_claim_drop),
      .i_factory_req    (factory_req),
      .i_factory_cancel (factory_cancel),
      .i_tbl_busy       (i_tbl_busy),
      .i_cal_shots      (cal_shots),
      .o_factory_start  (o_factory_start),
      .o_factory_pending(factory_pending)
  );

  assign o_ctx_busy = ctx_in_use != '0;

  // counters
  lrp_regs_count #(
      .COUNTERS(COUNTERS)
  ) u_count (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (counter_clear),
      .i_cnt             (i_cnt),
      .i_sat_events      (i_sat_events),
      .i_point_close     (i_point_close),
      .i_ref_missing_inc (i_ref_missing_inc),
      .i_ref_double_inc  (i_ref_double_inc),
      .i_drop_inc        (i_drop_inc),
      .i_coinc_drop_inc  (i_coinc_drop_inc),
      .i_local_reject_inc(i_local_reject_inc),
      .o_value           (counter)
  );

  // interrupts
  logic overrun_seen_r;
  logic irq_r;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DESC_DONE] = i_evt_desc_done;
    irq_set[IRQ_DROP] = i_evt_drop;
    irq_set[IRQ_AXI_ERR] = i_evt_axi_err;
    irq_set[IRQ_DRIFT] = i_evt_drift;
    irq_set[IRQ_REF_FAULT] = (i_ref_valid && i_ref_have == '0) || i_ref_missing_inc
        || i_ref_double_inc;
    irq_set[IRQ_HEALTH] = i_evt_health;
    irq_set[IRQ_CAL_DONE] = i_evt_cal_done;
    irq_set[IRQ_CAL_ERR] = i_evt_cal_err;
    irq_set[IRQ_OVERRUN] = i_cnt.overrun && !overrun_seen_r;
    irq_set[IRQ_EVENT_ERR] = i_point_close && i_close_flags != '0;
    irq_set[IRQ_ECC_CE] = evt_ecc_ce;
    irq_set[IRQ_ECC_UE] = evt_ecc_ue;
    irq_clear = (write && i_paddr == REG_INT_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r   <= '0;
      int_enable_r   <= '0;
      overrun_seen_r <= 1'b0;
      irq_r          <= 1'b0;
    end else begin
      int_status_r <= (int_status_r & ~irq_clear) | irq_set;
      if (write && i_paddr == REG_INT_ENABLE) begin
        int_enable_r <= i_pwdata[IRQ_W-1:0];
      end
      irq_r <= (int_status_r & int_enable_r) != '0;
      if (i_point_start) begin
        overrun_seen_r <= 1'b0;
      end else if (i_cnt.overrun) begin
        overrun_seen_r <= 1'b1;
      end
    end
  end

  // one cycle behind INT_STATUS and INT_ENABLE, and low in reset like the other outputs
  assign o_irq = irq_r && i_rst_n;

`ifndef SYNTHESIS
  // An event wins over a clear of its bit in the same cycle, but not over a reset. The disable
  // condition reads the reset after the clock edge and misses a one-cycle reset, so the antecedent
  // takes the sampled reset.
  a_interrupt_set_wins :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && irq_set != '0 |=> (int_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));
`endif

endmodule
