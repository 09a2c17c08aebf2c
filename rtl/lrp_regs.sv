module lrp_regs
  import lrp_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_psel,
    input  logic                                     i_penable,
    input  logic                                     i_pwrite,
    input  logic      [  APB_ADDR_W-1:0]             i_paddr,
    input  logic      [            31:0]             i_pwdata,
    // full-word registers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [             3:0]             i_pstrb,
    input  logic      [             2:0]             i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [            31:0]             o_prdata,
    output logic                                     o_pready,
    output logic                                     o_pslverr,
    output logic                                     o_irq,
    input  logic      [      TEMP_W-1:0]             i_temp_code,
    output logic                                     o_arm,
    output cfg_t                                     o_cfg,
    output ctx_t      [    CONTEXTS-1:0]             o_ctx,
    output logic                                     o_ctx_free,
    output logic      [       CTX_W-1:0]             o_ctx_next,
    input  logic                                     i_point_start,
    input  logic      [       CTX_W-1:0]             i_point_ctx,
    input  logic                                     i_point_buf,
    input  logic                                     i_point_close,
    input  logic      [       CTX_W-1:0]             i_close_ctx,
    input  pt_flags_t                                i_close_flags,
    input  logic      [     SHOTS_W-1:0]             i_close_n_fine,
    input  logic                                     i_close_short,
    input  logic                                     i_synced,
    input  logic                                     i_running,
    input  cnt_inc_t                                 i_cnt,
    input  logic                                     i_init_done,
    input  logic                                     i_fence_done,
    input  logic                                     i_fence_buf,
    input  logic      [       BANKS-1:0][HITS_W-1:0] i_sat_events,
    input  logic                                     i_sweep_busy,
    input  logic      [     BUFFERS-1:0]             i_buf_free,
    output logic                                     o_sweep_start,
    output logic                                     o_sweep_buf,
    output logic      [       CTX_W-1:0]             o_sweep_ctx,
    output logic                                     o_claim_req,
    output logic      [       CTX_W-1:0]             o_claim_ctx,
    input  logic                                     i_claim_ack,
    input  logic                                     i_claim_drop,
    input  logic                                     i_ctx_release,
    input  logic      [       CTX_W-1:0]             i_release_ctx,
    output logic      [  AXI_ADDR_W-1:0]             o_ring_base,
    output logic      [            15:0]             o_ring_size,
    output logic      [            15:0]             o_desc_head,
    input  logic      [            15:0]             i_desc_tail,
    output logic                                     o_flush_req,
    input  logic                                     i_flush_done,
    input  logic                                     i_flush_refused,
    output logic                                     o_err_clear,
    input  logic                                     i_dma_halted,
    input  logic                                     i_dma_busy,
    input  logic      [  AXI_ADDR_W-1:0]             i_dma_err_addr,
    input  logic                                     i_drop_inc,
    input  logic                                     i_evt_desc_done,
    input  logic                                     i_evt_drop,
    input  logic                                     i_evt_axi_err,
    output logic                                     o_factory_start,
    input  logic                                     i_tbl_busy,
    output logic                                     o_factory_reads,
    output logic      [            15:0]             o_target_t,
    input  logic                                     i_shadow_ready,
    input  logic                                     i_factory_busy,
    input  logic                                     i_evt_cal_done,
    input  logic                                     i_evt_cal_err,
    input  logic      [    CHANNELS-1:0]             i_cal_fail,
    input  logic                                     i_evt_drift,
    output logic                                     o_tbl_rd_req,
    output logic      [  TBL_ADDR_W-1:0]             o_tbl_rd_addr,
    output logic                                     o_tbl_rd_shadow,
    input  logic                                     i_tbl_rd_valid,
    input  logic      [            31:0]             i_tbl_rd_data,
    input  logic                                     i_ref_valid,
    input  logic      [REF_CHANNELS-1:0]             i_ref_have,
    input  logic                                     i_ref_missing_inc,
    input  logic                                     i_ref_double_inc,
    output logic      [            15:0]             o_rate_hi,
    output logic      [            15:0]             o_rate_lo,
    output logic      [            15:0]             o_sat_thr,
    output logic      [     STUCK_W-1:0]             o_stuck_thr,
    output logic      [       CNT_W-1:0]             o_stuck_min,
    input  logic      [    HEALTH_W-1:0]             i_health_status,
    output logic      [    HEALTH_W-1:0]             o_health_clear,
    input  logic      [        CH_W-1:0]             i_health_chan,
    input  logic      [        CH_W-1:0]             i_stuck_chan,
    input  logic      [ RX_CHANNELS-1:0]             i_stuck_map,
    input  logic                                     i_evt_health
);

  localparam int unsigned CAL_SHOTS_W = 20;
  localparam logic [SHOTS_W-1:0] SHOTS_MIN = SHOTS_W'(8);
  localparam logic [SHOTS_W-1:0] SHOTS_MAX = SHOTS_W'(256);
  localparam logic [SHOTS_W-1:0] NS_FLOOR_MAX = SHOTS_W'(256);
  localparam logic [3:0] TRACK_SHIFT_MAX = 4'd12;
  localparam logic [3:0] T_SHIFT_MAX = 4'd8;
  localparam logic [CAL_SHOTS_W-1:0] CAL_SHOTS_MIN = CAL_SHOTS_W'(8);
  localparam logic [STUCK_W-1:0] STUCK_POINTS_RESET = STUCK_W'(4);
  localparam logic [CNT_W-1:0] STUCK_MIN_RESET = CNT_W'(8);
  localparam logic [COARSE_SHOTS_W-1:0] COARSE_SHOTS_MIN = COARSE_SHOTS_W'(ZOOM_MIN_COARSE);
  localparam logic [COARSE_SHOTS_W-1:0] COARSE_SHOTS_RESET = COARSE_SHOTS_W'(8);
  localparam logic [CNT_W-1:0] MIN_COUNT_RESET = CNT_W'(4);
  localparam logic [TBIN_W-1:0] LAST_BIN = TBIN_W'(BINS - 1);

  // counter indices, in register order
  localparam int unsigned CNT_DROP = 15;
  localparam int unsigned COUNTERS = 16;
  localparam int unsigned CNT_INDEX_W = 4;


  // register state
  logic arm_r;
  logic [SHOTS_W-1:0] shots_r;
  acq_mode_e mode_r;
  pileup_e pileup_r;
  logic dump_r;
  logic [2:0] echoes_r;
  logic [TBIN_W-1:0] gate_lo_r;
  logic [TBIN_W-1:0] gate_hi_r;
  logic [31:0] taps0_r;
  logic [31:0] taps1_r;
  logic [K_W-1:0] k_r;
  logic [PW_W-1:0] pulse_width_r;
  logic [1:0] window_r;
  logic [BIN_W-1:0] ref_lo_r;
  logic [BIN_W-1:0] ref_hi_r;
  logic [CNT_W-1:0] ref_min_r;
  logic [SHOTS_W-1:0] ns_floor_r;
  logic track_r;
  logic [3:0] track_shift_r;
  logic [2:0] walk_shift_r;
  logic [15:0] target_r;
  logic [CAL_SHOTS_W-1:0] cal_shots_r;
  logic [15:0] track_margin_r;
  logic [TEMP_W-1:0] t_base_r;
  logic [3:0] t_shift_r;
  logic zoom_r;
  logic [COARSE_SHOTS_W-1:0] coarse_shots_r;
  logic [CNT_W-1:0] min_count_r;
  logic [AXI_ADDR_W-1:4] ring_base_r;
  logic [15:0] ring_size_r;
  logic [15:0] desc_head_r;
  logic [IRQ_W-1:0] int_status_r;
  logic [IRQ_W-1:0] int_enable_r;
  logic [15:0] rate_hi_r;
  logic [15:0] rate_lo_r;
  logic [15:0] sat_thr_r;
  logic [STUCK_W-1:0] stuck_points_r;
  logic [CNT_W-1:0] stuck_min_r;
  logic [TBL_ADDR_W-1:0] tbl_addr_r;
  logic tbl_shadow_r;
  logic [TEMP_W-1:0] temp_r;
  logic factory_err_r;
  logic flush_refused_r;
  logic flush_refused_nxt;
  logic [COUNTERS-1:0][31:0] counter_r;
  logic [2**CNT_INDEX_W-1:0][31:0] counter_table;

  // sequencer
  logic [CTX_W:0] ctx_in_use;
  logic [TEMP_W-1:0] last_temp;
  logic factory_req;
  logic factory_cancel;
  logic factory_pending;

  lrp_seq #(
      .CAL_SHOTS_W(CAL_SHOTS_W)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (o_cfg),
      .i_temp_code      (i_temp_code),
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
      .i_cal_shots      (cal_shots_r),
      .o_factory_start  (o_factory_start),
      .o_factory_pending(factory_pending)
  );

  // apb: decode in the first cycle of an access, answer in the next
  logic pready_r;
  logic pslverr_r;
  logic [31:0] prdata_r;
  logic write_ok_r;
  logic tbl_wait_r;
  logic tbl_req_r;
  logic decode;
  logic access;
  logic write;
  logic [31:0] read_data;
  logic known;
  logic read_only;
  logic illegal;
  logic tbl_read;
  logic dma_locked;
  logic zoom_locked;
  logic factory_reads;

  assign decode = i_psel && !pready_r && !tbl_wait_r;
  assign access = i_psel && i_penable && pready_r;
  assign write = access && i_pwrite && write_ok_r;
  assign dma_locked = arm_r || i_running || i_dma_busy || ctx_in_use != '0;
  assign zoom_locked = arm_r || i_running || ctx_in_use != '0;
  assign factory_reads = factory_pending || i_factory_busy;
  assign tbl_read = !i_pwrite && i_paddr == REG_TBL_DATA;

  // read mux and write checks
  always_comb begin
    read_data = '0;
    known = 1'b1;
    read_only = 1'b0;
    illegal = 1'b0;
    case (i_paddr)
      REG_ID: begin
        read_data = LRP_ID;
        read_only = 1'b1;
      end
      REG_CTRL: begin
        read_data[0] = arm_r;
      end
      REG_STATUS: begin
        read_data[0] = i_running;
        read_data[1] = i_synced;
        read_data[2] = i_init_done;
        read_data[3] = i_dma_halted;
        read_data[4] = i_shadow_ready;
        read_data[5] = i_factory_busy;
        read_data[6] = i_dma_busy;
        read_data[11:8] = 4'(ctx_in_use);
        read_data[13:12] = i_buf_free;
        read_only = 1'b1;
      end
      REG_FRAME_CFG: begin
        read_data[8:0] = shots_r;
        read_data[12] = mode_r;
        read_data[13] = pileup_r;
        read_data[14] = dump_r;
        read_data[18:16] = echoes_r;
        illegal = i_pwdata[8:0] < SHOTS_MIN || i_pwdata[8:0] > SHOTS_MAX
            || i_pwdata[18:16] == 3'd0 || i_pwdata[18:16] > 3'(MAX_ECHOES)
            || (i_pwdata[13] && !i_pwdata[12])
            || (zoom_r && i_pwdata[8:0] < {coarse_shots_r, 1'b0});
      end
      REG_FRAME_GATE: begin
        read_data[10:0] = gate_lo_r;
        read_data[26:16] = gate_hi_r;
        illegal = i_pwdata[10:0] > i_pwdata[26:16];
      end
      REG_DET_TAPS0: begin
        read_data = taps0_r;
      end
      REG_DET_TAPS1: begin
        read_data = taps1_r;
      end
      REG_DET_CFG: begin
        read_data[7:0] = k_r;
        read_data[11:8] = pulse_width_r;
        read_data[13:12] = window_r;
        illegal = i_pwdata[11:8] == '0 || i_pwdata[13:12] == '0;
      end
      REG_REF_WIN: begin
        read_data[9:0] = ref_lo_r;
        read_data[25:16] = ref_hi_r;
        illegal = i_pwdata[9:0] > i_pwdata[25:16];
      end
      REG_REF_CFG: begin
        read_data[9:0] = ref_min_r;
      end
      REG_PILEUP_CFG: begin
        read_data[8:0] = ns_floor_r;
        illegal = i_pwdata[8:0] > NS_FLOOR_MAX;
      end
      REG_CAL_CTRL: begin
        read_data[0] = factory_reads;
        read_data[1] = track_r;
        read_data[7:4] = track_shift_r;
        read_data[10:8] = walk_shift_r;
        illegal = i_pwdata[7:4] > TRACK_SHIFT_MAX;
      end
      REG_CAL_TARGET: begin
        read_data[15:0] = target_r;
      end
      REG_CAL_SHOTS: begin
        read_data[19:0] = cal_shots_r;
        illegal = i_pwdata[19:0] < CAL_SHOTS_MIN;
      end
      REG_TRACK_CFG: begin
        read_data[15:0] = track_margin_r;
      end
      REG_TEMP_CFG: begin
        read_data[11:0] = t_base_r;
        read_data[19:16] = t_shift_r;
        illegal = i_pwdata[19:16] > T_SHIFT_MAX;
      end
      REG_TEMP_STATUS: begin
        read_data[11:0] = temp_r;
        read_data[27:16] = last_temp;
        read_only = 1'b1;
      end
      REG_CAL_STATUS: begin
        read_data[0] = i_factory_busy;
        read_data[1] = i_shadow_ready;
        read_data[2] = factory_err_r;
        read_only = 1'b1;
      end
      REG_ZOOM_CFG: begin
        read_data[0] = zoom_r;
        read_data[15:8] = coarse_shots_r;
        read_data[25:16] = min_count_r;
        illegal = i_pwdata[15:8] < COARSE_SHOTS_MIN || {i_pwdata[15:8], 1'b0} > shots_r
            || (i_pwdata[0] != zoom_r && zoom_locked);
      end
      REG_DMA_BASE: begin
        read_data[31:4] = ring_base_r;
        illegal = dma_locked;
      end
      REG_DMA_SIZE: begin
        read_data[15:0] = ring_size_r;
        illegal = dma_locked || i_pwdata[15:0] == 16'd1;
      end
      REG_DESC_HEAD: begin
        read_data[15:0] = desc_head_r;
        illegal = i_pwdata[15:0] >= ring_size_r;
      end
      REG_DESC_TAIL: begin
        read_data[15:0] = i_desc_tail;
        read_only = 1'b1;
      end
      REG_DROP_COUNT: begin
        read_data = counter_r[CNT_DROP];
        read_only = 1'b1;
      end
      REG_DMA_STATUS: begin
        read_data[0] = i_dma_halted;
        read_data[1] = i_dma_busy;
        // the outcome of a flush shows in the cycle it arrives
        read_data[2] = flush_refused_nxt;
        read_only = 1'b1;
      end
      REG_DMA_ERR_ADDR: begin
        read_data = i_dma_err_addr;
        read_only = 1'b1;
      end
      REG_INT_STATUS: begin
        read_data[IRQ_W-1:0] = int_status_r;
      end
      REG_INT_ENABLE: begin
        read_data[IRQ_W-1:0] = int_enable_r;
      end
      REG_CNT_CLEAR: begin
        read_data = '0;
      end
      REG_HEALTH_CFG: begin
        read_data[15:0]  = rate_hi_r;
        read_data[31:16] = rate_lo_r;
      end
      REG_HEALTH_SAT: begin
        read_data[15:0] = sat_thr_r;
      end
      REG_HEALTH_STATUS: begin
        read_data[HEALTH_W-1:0] = i_health_status;
      end
      REG_HEALTH_CHAN: begin
        read_data[CH_W-1:0] = i_health_chan;
        read_data[CH_W+7:8] = i_stuck_chan;
        read_only = 1'b1;
      end
      REG_HEALTH_STUCK: begin
        read_data[STUCK_W-1:0] = stuck_points_r;
        read_data[CNT_W+15:16] = stuck_min_r;
        illegal = i_pwdata[STUCK_W-1:0] == '0;
      end
      REG_STUCK_MAP0: begin
        read_data = i_stuck_map[31:0];
        read_only = 1'b1;
      end
      REG_STUCK_MAP1: begin
        read_data = i_stuck_map[63:32];
        read_only = 1'b1;
      end
      REG_TBL_ADDR: begin
        read_data[TBL_ADDR_W-1:0] = tbl_addr_r;
        read_data[16] = tbl_shadow_r;
        illegal = i_pwdata[TBL_ADDR_W-1:0] >= TBL_ADDR_W'(TBL_WORDS);
      end
      REG_TBL_DATA: begin
        read_only = 1'b1;
      end
      REG_CAL_FAIL0: begin
        read_data = i_cal_fail[31:0];
        read_only = 1'b1;
      end
      REG_CAL_FAIL1: begin
        read_data = i_cal_fail[63:32];
        read_only = 1'b1;
      end
      REG_CAL_FAIL2: begin
        read_data[CHANNELS-65:0] = i_cal_fail[CHANNELS-1:64];
        read_only = 1'b1;
      end
      default: begin
        if (i_paddr >= REG_CNT_ACCEPTED && i_paddr <= REG_CNT_ZOOM_OUT && i_paddr[1:0] == 2'b00)
        begin
          read_data = counter_table[i_paddr[CNT_INDEX_W+1:2]];
          read_only = 1'b1;
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r   <= 1'b0;
      pslverr_r  <= 1'b0;
      prdata_r   <= '0;
      write_ok_r <= 1'b0;
      tbl_wait_r <= 1'b0;
      tbl_req_r  <= 1'b0;
    end else begin
      tbl_req_r <= 1'b0;
      if (decode) begin
        pslverr_r  <= !known || (i_pwrite && (read_only || illegal));
        write_ok_r <= i_pwrite && known && !read_only && !illegal;
        prdata_r   <= i_pwrite ? '0 : read_data;
        if (tbl_read) begin
          tbl_wait_r <= 1'b1;
          tbl_req_r  <= 1'b1;
          pready_r   <= 1'b0;
        end else begin
          pready_r <= 1'b1;
        end
      end else if (tbl_wait_r) begin
        if (i_tbl_rd_valid) begin
          tbl_wait_r <= 1'b0;
          prdata_r   <= i_tbl_rd_data;
          pready_r   <= 1'b1;
        end
      end else begin
        pready_r <= 1'b0;
      end
    end
  end

  assign o_pready = pready_r;
  assign o_pslverr = pready_r && pslverr_r;
  assign o_prdata = pready_r ? prdata_r : '0;
  assign o_tbl_rd_req = tbl_req_r;
  assign o_tbl_rd_addr = tbl_addr_r;
  assign o_tbl_rd_shadow = tbl_shadow_r;

  // register writes
  assign factory_req = write && i_paddr == REG_CAL_CTRL && i_pwdata[0] && !factory_reads;
  // a write of 0 withdraws a request that no point start has taken yet
  assign factory_cancel = write && i_paddr == REG_CAL_CTRL && !i_pwdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r <= 1'b0;
      shots_r <= SHOTS_W'(32);
      mode_r <= MODE_MULTI_EVENT;
      pileup_r <= PILEUP_NONE;
      dump_r <= 1'b0;
      echoes_r <= 3'd4;
      gate_lo_r <= '0;
      gate_hi_r <= LAST_BIN;
      taps0_r <= 32'h0100_0000;
      taps1_r <= '0;
      k_r <= 8'h50;
      pulse_width_r <= PW_W'(2);
      window_r <= 2'd2;
      ref_lo_r <= '0;
      ref_hi_r <= '1;
      ref_min_r <= CNT_W'(4);
      ns_floor_r <= SHOTS_W'(1);
      track_r <= 1'b0;
      track_shift_r <= 4'd4;
      walk_shift_r <= 3'd3;
      target_r <= '0;
      cal_shots_r <= CAL_SHOTS_W'(4096);
      track_margin_r <= 16'h0100;
      t_base_r <= '0;
      t_shift_r <= 4'd8;
      zoom_r <= 1'b0;
      coarse_shots_r <= COARSE_SHOTS_RESET;
      min_count_r <= MIN_COUNT_RESET;
      ring_base_r <= '0;
      ring_size_r <= '0;
      desc_head_r <= '0;
      int_enable_r <= '0;
      rate_hi_r <= 16'hffff;
      rate_lo_r <= '0;
      sat_thr_r <= 16'hffff;
      stuck_points_r <= STUCK_POINTS_RESET;
      stuck_min_r <= STUCK_MIN_RESET;
      tbl_addr_r <= '0;
      tbl_shadow_r <= 1'b0;
    end else if (write) begin
      case (i_paddr)
        REG_CTRL: begin
          arm_r <= i_pwdata[0];
        end
        REG_FRAME_CFG: begin
          shots_r  <= i_pwdata[8:0];
          mode_r   <= acq_mode_e'(i_pwdata[12]);
          pileup_r <= pileup_e'(i_pwdata[13]);
          dump_r   <= i_pwdata[14];
          echoes_r <= i_pwdata[18:16];
        end
        REG_FRAME_GATE: begin
          gate_lo_r <= i_pwdata[10:0];
          gate_hi_r <= i_pwdata[26:16];
        end
        REG_DET_TAPS0: begin
          taps0_r <= i_pwdata;
        end
        REG_DET_TAPS1: begin
          taps1_r <= i_pwdata;
        end
        REG_DET_CFG: begin
          k_r <= i_pwdata[7:0];
          pulse_width_r <= i_pwdata[11:8];
          window_r <= i_pwdata[13:12];
        end
        REG_REF_WIN: begin
          ref_lo_r <= i_pwdata[9:0];
          ref_hi_r <= i_pwdata[25:16];
        end
        REG_REF_CFG: begin
          ref_min_r <= i_pwdata[9:0];
        end
        REG_PILEUP_CFG: begin
          ns_floor_r <= i_pwdata[8:0];
        end
        REG_CAL_CTRL: begin
          track_r <= i_pwdata[1];
          track_shift_r <= i_pwdata[7:4];
          walk_shift_r <= i_pwdata[10:8];
        end
        REG_CAL_TARGET: begin
          target_r <= i_pwdata[15:0];
        end
        REG_CAL_SHOTS: begin
          cal_shots_r <= i_pwdata[19:0];
        end
        REG_TRACK_CFG: begin
          track_margin_r <= i_pwdata[15:0];
        end
        REG_TEMP_CFG: begin
          t_base_r  <= i_pwdata[11:0];
          t_shift_r <= i_pwdata[19:16];
        end
        REG_ZOOM_CFG: begin
          zoom_r <= i_pwdata[0];
          coarse_shots_r <= i_pwdata[15:8];
          min_count_r <= i_pwdata[25:16];
        end
        REG_DMA_BASE: begin
          ring_base_r <= i_pwdata[31:4];
        end
        REG_DMA_SIZE: begin
          ring_size_r <= i_pwdata[15:0];
        end
        REG_DESC_HEAD: begin
          desc_head_r <= i_pwdata[15:0];
        end
        REG_INT_ENABLE: begin
          int_enable_r <= i_pwdata[IRQ_W-1:0];
        end
        REG_HEALTH_CFG: begin
          rate_hi_r <= i_pwdata[15:0];
          rate_lo_r <= i_pwdata[31:16];
        end
        REG_HEALTH_SAT: begin
          sat_thr_r <= i_pwdata[15:0];
        end
        REG_HEALTH_STUCK: begin
          stuck_points_r <= i_pwdata[STUCK_W-1:0];
          stuck_min_r <= i_pwdata[CNT_W+15:16];
        end
        REG_TBL_ADDR: begin
          tbl_addr_r   <= i_pwdata[TBL_ADDR_W-1:0];
          tbl_shadow_r <= i_pwdata[16];
        end
        default: begin
        end
      endcase
    end
  end

  // pulses after the access cycle
  logic flush_write_r;
  logic flush_held_r;
  logic err_clear_r;
  logic [HEALTH_W-1:0] health_clear_r;
  logic flush_write;

  assign flush_write = write && i_paddr == REG_CTRL && i_pwdata[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_write_r <= 1'b0;
      flush_held_r <= 1'b0;
      err_clear_r <= 1'b0;
      health_clear_r <= '0;
    end else begin
      flush_write_r <= flush_write;
      flush_held_r <= flush_write_r && ctx_in_use != '0;
      err_clear_r <= write && i_paddr == REG_CTRL && i_pwdata[2];
      health_clear_r <= (write && i_paddr == REG_HEALTH_STATUS) ? i_pwdata[HEALTH_W-1:0] : '0;
    end
  end

  // A closed point waiting for its claim holds a context that the dma does not see yet, so the
  // pool decides here, with the contexts of the request cycle and at the dma's answer time.
  assign o_flush_req = flush_write_r && ctx_in_use == '0;
  assign o_err_clear = err_clear_r;
  assign o_health_clear = health_clear_r;

  // status flags
  always_comb begin
    flush_refused_nxt = flush_refused_r;
    if (i_flush_done) begin
      flush_refused_nxt = 1'b0;
    end else if (i_flush_refused || flush_held_r) begin
      flush_refused_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      temp_r <= '0;
      factory_err_r <= 1'b0;
      flush_refused_r <= 1'b0;
    end else begin
      temp_r <= i_temp_code;
      if (o_factory_start) begin
        factory_err_r <= 1'b0;
      end else if (i_evt_cal_err) begin
        factory_err_r <= 1'b1;
      end
      flush_refused_r <= flush_refused_nxt;
    end
  end

  // interrupts
  logic overrun_seen_r;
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
    irq_clear = (write && i_paddr == REG_INT_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;
  end

  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r   <= '0;
      overrun_seen_r <= 1'b0;
      irq_r          <= 1'b0;
    end else begin
      int_status_r <= (int_status_r & ~irq_clear) | irq_set;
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

  // counters
  logic counter_clear;

  assign counter_clear = write && i_paddr == REG_CNT_CLEAR && i_pwdata[0];

  lrp_regs_count #(
      .COUNTERS(COUNTERS)
  ) u_count (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (counter_clear),
      .i_cnt            (i_cnt),
      .i_sat_events     (i_sat_events),
      .i_point_close    (i_point_close),
      .i_ref_missing_inc(i_ref_missing_inc),
      .i_ref_double_inc (i_ref_double_inc),
      .i_drop_inc       (i_drop_inc),
      .o_value          (counter_r)
  );

  // counter reads, padded to a power of two
  always_comb begin
    counter_table = '0;
    counter_table[COUNTERS-1:0] = counter_r;
  end

  // configuration and dma outputs
  // A point without zoom sees gates above 1,023 as 1,023, so every unit that latches the
  // configuration gets the values of a short-range point unchanged.
  always_comb begin
    o_cfg = '0;
    o_cfg.shots = shots_r;
    o_cfg.mode = mode_r;
    o_cfg.pileup = pileup_r;
    o_cfg.dump = dump_r;
    o_cfg.echoes = echoes_r;
    o_cfg.gate_lo = (zoom_r || !gate_lo_r[TBIN_W-1]) ? gate_lo_r : LAST_BIN;
    o_cfg.gate_hi = (zoom_r || !gate_hi_r[TBIN_W-1]) ? gate_hi_r : LAST_BIN;
    o_cfg.taps = {taps1_r, taps0_r};
    o_cfg.k = k_r;
    o_cfg.pulse_width = pulse_width_r;
    o_cfg.window = window_r;
    o_cfg.ns_floor = ns_floor_r;
    o_cfg.ref_lo = ref_lo_r;
    o_cfg.ref_hi = ref_hi_r;
    o_cfg.ref_min = ref_min_r;
    o_cfg.track = track_r;
    o_cfg.track_shift = track_shift_r;
    o_cfg.track_margin = track_margin_r;
    o_cfg.walk_shift = walk_shift_r;
    o_cfg.t_base = t_base_r;
    o_cfg.t_shift = t_shift_r;
    o_cfg.zoom = zoom_r;
    o_cfg.coarse_shots = coarse_shots_r;
    o_cfg.min_count = min_count_r;
  end

  assign o_arm = arm_r;
  assign o_factory_reads = factory_reads;
  assign o_target_t = target_r;
  assign o_ring_base = {ring_base_r, 4'b0000};
  assign o_ring_size = ring_size_r;
  assign o_desc_head = desc_head_r;
  assign o_rate_hi = rate_hi_r;
  assign o_rate_lo = rate_lo_r;
  assign o_sat_thr = sat_thr_r;
  assign o_stuck_thr = stuck_points_r;
  assign o_stuck_min = stuck_min_r;

`ifndef SYNTHESIS
  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  a_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_pready && i_penable |=> !o_pready);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_pslverr |-> o_pready);

  a_table_request_once :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_tbl_rd_req |=> !o_tbl_rd_req);

  a_config_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      shots_r >= SHOTS_MIN && shots_r <= SHOTS_MAX && gate_lo_r <= gate_hi_r
      && ref_lo_r <= ref_hi_r && echoes_r != 3'd0 && pulse_width_r != '0 && window_r != '0
      && !(pileup_r == PILEUP_COATES && mode_r == MODE_MULTI_EVENT) && stuck_points_r != '0
      && coarse_shots_r >= COARSE_SHOTS_MIN);

  // ENABLE moves only with the pool empty, and a zoom point always latches a legal pair
  a_zoom_config_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      zoom_r |-> {coarse_shots_r, 1'b0} <= shots_r);

  a_zoom_enable_idle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) zoom_r != $past(
      zoom_r
  ) |-> ctx_in_use == '0 && !$past(
      i_running
  ) && !$past(
      arm_r
  ));

  a_zoom_gates_short :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      !o_cfg.zoom |-> o_cfg.gate_lo < TBIN_W'(BINS) && o_cfg.gate_hi < TBIN_W'(BINS));

  a_flush_one_outcome :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
      {i_flush_done, i_flush_refused, flush_held_r}
  ));

  a_apb_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_psel, i_penable}
  ));
`endif

endmodule
