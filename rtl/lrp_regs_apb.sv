module lrp_regs_apb
  import lrp_pkg::*;
#(
    parameter int unsigned COUNTERS    = 18,
    parameter int unsigned CAL_SHOTS_W = 20
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // apb
    input  logic                              i_psel,
    input  logic                              i_penable,
    input  logic                              i_pwrite,
    input  logic      [ APB_ADDR_W-1:0]       i_paddr,
    input  logic      [           31:0]       i_pwdata,
    output logic      [           31:0]       o_prdata,
    output logic                              o_pready,
    output logic                              o_pslverr,
    output logic                              o_write,
    // shadowed configuration
    input  logic                              i_cfg_hit,
    input  logic      [           31:0]       i_cfg_rdata,
    input  logic                              i_cfg_illegal,
    // status
    input  logic                              i_running,
    input  logic                              i_synced,
    input  logic                              i_init_done,
    input  logic                              i_dma_halted,
    input  logic                              i_dma_busy,
    input  logic                              i_shadow_ready,
    input  logic                              i_factory_busy,
    input  logic      [        CTX_W:0]       i_ctx_in_use,
    input  logic      [    BUFFERS-1:0]       i_buf_free,
    input  logic      [     TEMP_W-1:0]       i_temp_code,
    input  logic      [     TEMP_W-1:0]       i_last_temp,
    input  logic      [           15:0]       i_desc_tail,
    input  logic      [ AXI_ADDR_W-1:0]       i_dma_err_addr,
    input  logic      [   COUNTERS-1:0][31:0] i_counter,
    input  logic      [      IRQ_W-1:0]       i_int_status,
    input  logic      [      IRQ_W-1:0]       i_int_enable,
    input  logic      [   HEALTH_W-1:0]       i_health_status,
    input  logic      [       CH_W-1:0]       i_health_chan,
    input  logic      [       CH_W-1:0]       i_stuck_chan,
    input  logic      [RX_CHANNELS-1:0]       i_stuck_map,
    input  logic      [   CHANNELS-1:0]       i_cal_fail,
    input  logic                              i_angle_active_valid,
    input  logic                              i_angle_shadow_ready,
    input  logic      [    SWAPS_W-1:0]       i_angle_swaps,
    // control registers
    output logic                              o_arm,
    output logic      [           15:0]       o_target_t,
    output logic      [CAL_SHOTS_W-1:0]       o_cal_shots,
    output logic      [ AXI_ADDR_W-1:0]       o_ring_base,
    output logic      [           15:0]       o_ring_size,
    output logic      [           15:0]       o_desc_head,
    output logic      [           15:0]       o_rate_hi,
    output logic      [           15:0]       o_rate_lo,
    output logic      [           15:0]       o_sat_thr,
    output logic      [    STUCK_W-1:0]       o_stuck_thr,
    output logic      [      CNT_W-1:0]       o_stuck_min,
    output logic                              o_counter_clear,
    output code_cfg_t                         o_code_cfg,
    // table reads
    output logic                              o_tbl_rd_req,
    output logic      [ TBL_ADDR_W-1:0]       o_tbl_rd_addr,
    output logic                              o_tbl_rd_shadow,
    input  logic                              i_tbl_rd_valid,
    input  logic      [           31:0]       i_tbl_rd_data,
    // flush and clear pulses
    output logic                              o_flush_req,
    input  logic                              i_flush_done,
    input  logic                              i_flush_refused,
    output logic                              o_err_clear,
    output logic      [   HEALTH_W-1:0]       o_health_clear,
    // factory run status
    input  logic                              i_factory_start,
    input  logic                              i_evt_cal_err
);

  localparam logic [CAL_SHOTS_W-1:0] CAL_SHOTS_MIN = CAL_SHOTS_W'(8);
  localparam logic [STUCK_W-1:0] STUCK_POINTS_RESET = STUCK_W'(4);
  localparam logic [CNT_W-1:0] STUCK_MIN_RESET = CNT_W'(8);

  // counter indices, in register order
  localparam int unsigned CNT_DROP = 15;
  localparam int unsigned CNT_COINC_DROP = 16;
  localparam int unsigned CNT_LOCAL_REJECT = 17;
  localparam int unsigned CNT_INDEX_W = 4;

  // register state
  logic arm_r;
  logic [15:0] target_r;
  logic [CAL_SHOTS_W-1:0] cal_shots_r;
  logic [AXI_ADDR_W-1:4] ring_base_r;
  logic [15:0] ring_size_r;
  logic [15:0] desc_head_r;
  logic [15:0] rate_hi_r;
  logic [15:0] rate_lo_r;
  logic [15:0] sat_thr_r;
  logic [STUCK_W-1:0] stuck_points_r;
  logic [CNT_W-1:0] stuck_min_r;
  logic [TBL_ADDR_W-1:0] tbl_addr_r;
  logic tbl_shadow_r;
  code_cfg_t code_cfg_r;
  logic [TEMP_W-1:0] temp_r;
  logic factory_err_r;
  logic flush_refused_r;
  logic flush_refused_nxt;
  logic [2**CNT_INDEX_W-1:0][31:0] counter_table;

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
  logic hit;
  logic refused;
  logic tbl_read;
  logic dma_locked;

  assign decode = i_psel && !pready_r && !tbl_wait_r;
  assign access = i_psel && i_penable && pready_r;
  assign write = access && i_pwrite && write_ok_r;
  assign dma_locked = arm_r || i_running || i_dma_busy || i_ctx_in_use != '0;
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
        read_data[11:8] = 4'(i_ctx_in_use);
        read_data[13:12] = i_buf_free;
        read_only = 1'b1;
      end
      REG_CAL_TARGET: begin
        read_data[15:0] = target_r;
      end
      REG_CAL_SHOTS: begin
        read_data[19:0] = cal_shots_r;
        illegal = i_pwdata[19:0] < CAL_SHOTS_MIN;
      end
      REG_TEMP_STATUS: begin
        read_data[11:0] = temp_r;
        read_data[27:16] = i_last_temp;
        read_only = 1'b1;
      end
      REG_CAL_STATUS: begin
        read_data[0] = i_factory_busy;
        read_data[1] = i_shadow_ready;
        read_data[2] = factory_err_r;
        read_only = 1'b1;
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
        read_data = i_counter[CNT_DROP];
        read_only = 1'b1;
      end
      REG_CNT_COINC_DROP: begin
        read_data = i_counter[CNT_COINC_DROP];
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
        read_data[IRQ_W-1:0] = i_int_status;
      end
      REG_INT_ENABLE: begin
        read_data[IRQ_W-1:0] = i_int_enable;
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
      REG_CNT_LOCAL_REJECT: begin
        read_data = i_counter[CNT_LOCAL_REJECT];
        read_only = 1'b1;
      end
      REG_CODE_CFG: begin
        read_data[0] = code_cfg_r.enable;
        read_data[10:8] = code_cfg_r.span;
        read_data[23:16] = code_cfg_r.seed;
        illegal = i_pwdata[10:8] == '0;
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
      REG_ANGLE_STATUS: begin
        read_data[0] = i_angle_active_valid;
        read_data[1] = i_angle_shadow_ready;
        read_data[SWAPS_W+7:8] = i_angle_swaps;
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

  // the shadowed configuration answers for its own offsets and reads 0 elsewhere
  assign hit = known || i_cfg_hit;
  assign refused = read_only || illegal || i_cfg_illegal;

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
        pslverr_r  <= !hit || (i_pwrite && refused);
        write_ok_r <= i_pwrite && hit && !refused;
        prdata_r   <= i_pwrite ? '0 : read_data | i_cfg_rdata;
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
  assign o_write = write;
  assign o_tbl_rd_req = tbl_req_r;
  assign o_tbl_rd_addr = tbl_addr_r;
  assign o_tbl_rd_shadow = tbl_shadow_r;

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_r <= 1'b0;
      target_r <= '0;
      cal_shots_r <= CAL_SHOTS_W'(4096);
      ring_base_r <= '0;
      ring_size_r <= '0;
      desc_head_r <= '0;
      rate_hi_r <= 16'hffff;
      rate_lo_r <= '0;
      sat_thr_r <= 16'hffff;
      stuck_points_r <= STUCK_POINTS_RESET;
      stuck_min_r <= STUCK_MIN_RESET;
      tbl_addr_r <= '0;
      tbl_shadow_r <= 1'b0;
      code_cfg_r <= CODE_CFG_RESET;
    end else if (write) begin
      case (i_paddr)
        REG_CTRL: begin
          arm_r <= i_pwdata[0];
        end
        REG_CAL_TARGET: begin
          target_r <= i_pwdata[15:0];
        end
        REG_CAL_SHOTS: begin
          cal_shots_r <= i_pwdata[19:0];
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
        REG_CODE_CFG: begin
          code_cfg_r.enable <= i_pwdata[0];
          code_cfg_r.span   <= i_pwdata[10:8];
          code_cfg_r.seed   <= i_pwdata[23:16];
        end
        default: begin
        end
      endcase
    end
  end

  assign o_counter_clear = write && i_paddr == REG_CNT_CLEAR && i_pwdata[0];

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
      flush_held_r <= flush_write_r && i_ctx_in_use != '0;
      err_clear_r <= write && i_paddr == REG_CTRL && i_pwdata[2];
      health_clear_r <= (write && i_paddr == REG_HEALTH_STATUS) ? i_pwdata[HEALTH_W-1:0] : '0;
    end
  end

  // A closed point waiting for its claim holds a context that the dma does not see yet, so the
  // pool decides here, with the contexts of the request cycle and at the dma's answer time.
  assign o_flush_req = flush_write_r && i_ctx_in_use == '0;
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
      if (i_factory_start) begin
        factory_err_r <= 1'b0;
      end else if (i_evt_cal_err) begin
        factory_err_r <= 1'b1;
      end
      flush_refused_r <= flush_refused_nxt;
    end
  end

  // counters of the block at 0x080, padded to a power of two
  always_comb begin
    counter_table = '0;
    for (int n = 0; n < CNT_DROP; n++) begin
      counter_table[n] = i_counter[n];
    end
  end

  assign o_arm = arm_r;
  assign o_target_t = target_r;
  assign o_cal_shots = cal_shots_r;
  assign o_ring_base = {ring_base_r, 4'b0000};
  assign o_ring_size = ring_size_r;
  assign o_desc_head = desc_head_r;
  assign o_rate_hi = rate_hi_r;
  assign o_rate_lo = rate_lo_r;
  assign o_sat_thr = sat_thr_r;
  assign o_stuck_thr = stuck_points_r;
  assign o_stuck_min = stuck_min_r;
  assign o_code_cfg = code_cfg_r;

`ifndef SYNTHESIS
  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  a_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_pready && i_penable |=> !o_pready);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_pslverr |-> o_pready);

  // an access cut by a one-cycle reset, which the disable condition misses, is left out
  a_angle_status_read_only :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && decode && i_pwrite && i_paddr == REG_ANGLE_STATUS |=> pslverr_r && !write_ok_r);

  a_code_span_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) code_cfg_r.span != '0);

  a_table_request_once :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_tbl_rd_req |=> !o_tbl_rd_req);

  a_stuck_points_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) stuck_points_r != '0);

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
