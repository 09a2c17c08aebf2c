module tb_lrp_regs;
  import lrp_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  // ID and the reset values of COINC_CFG and CODE_CFG, from the register map of the specification
  localparam logic [31:0] ID_VALUE = 32'h4C52_0150;
  localparam logic [31:0] COINC_CFG_RESET_VALUE = 32'h0000_1028;
  localparam logic [31:0] CODE_CFG_RESET_VALUE = 32'h0000_0700;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [TEMP_W-1:0] temp_code;
  logic [ANGLE_W-1:0] scan_angle;
  logic guard;
  logic [CTX_W-1:0] guard_ctx;
  logic angle_active_valid;
  logic angle_shadow_ready;
  logic [SWAPS_W-1:0] angle_swaps;
  logic arm;
  code_cfg_t code_cfg;
  cfg_t cfg;
  ctx_t [CONTEXTS-1:0] ctx;
  logic ctx_free;
  logic [CTX_W-1:0] ctx_next;
  logic point_start;
  logic [CTX_W-1:0] point_ctx;
  logic point_buf;
  logic point_close;
  logic [CTX_W-1:0] close_ctx;
  pt_flags_t close_flags;
  logic [SHOTS_W-1:0] close_n_fine;
  logic close_short;
  logic synced;
  logic running;
  cnt_inc_t cnt_in;
  logic init_done;
  logic fence_done;
  logic fence_buf;
  logic [BANKS-1:0][HITS_W-1:0] sat_events;
  logic sweep_busy;
  logic [BUFFERS-1:0] buf_free;
  logic sweep_start;
  logic sweep_buf;
  logic [CTX_W-1:0] sweep_ctx;
  logic claim_req;
  logic [CTX_W-1:0] claim_ctx;
  logic claim_ack;
  logic claim_drop;
  logic ctx_release;
  logic [CTX_W-1:0] release_ctx;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [15:0] ring_size;
  logic ring_write;
  logic [15:0] desc_head;
  logic [15:0] desc_tail;
  logic flush_req;
  logic flush_done;
  logic flush_refused;
  logic err_clear;
  logic dma_halted;
  logic dma_busy;
  logic [AXI_ADDR_W-1:0] dma_err_addr;
  logic drop_inc;
  logic [COINC_DROP_INC_W-1:0] coinc_drop_inc;
  logic [PROC_LANES-1:0][LOCAL_REJECT_INC_W-1:0] local_reject_inc;
  logic evt_desc_done;
  logic evt_drop;
  logic evt_axi_err;
  logic factory_start;
  logic factory_reads;
  logic [15:0] target_t;
  logic shadow_ready;
  logic factory_busy;
  logic evt_cal_done;
  logic evt_cal_err;
  logic [CHANNELS-1:0] cal_fail;
  logic evt_drift;
  logic tbl_rd_req;
  logic [TBL_ADDR_W-1:0] tbl_rd_addr;
  logic tbl_rd_shadow;
  logic tbl_rd_valid;
  logic [31:0] tbl_rd_data;
  logic ref_valid;
  logic [REF_CHANNELS-1:0] ref_have;
  logic ref_missing_inc;
  logic ref_double_inc;
  logic [15:0] rate_hi;
  logic [15:0] rate_lo;
  logic [15:0] sat_thr;
  logic [STUCK_W-1:0] stuck_thr;
  logic [CNT_W-1:0] stuck_min;
  logic [HEALTH_W-1:0] health_status;
  logic [HEALTH_W-1:0] health_clear;
  logic [CH_W-1:0] health_chan;
  logic [CH_W-1:0] stuck_chan;
  logic [RX_CHANNELS-1:0] stuck_map;
  logic evt_health;
  ecc_ev_t [ECC_CLASSES-1:0] ecc_ev;
  ecc_inj_done_t [ECC_CLASSES-1:0] ecc_inj_done;
  ecc_cfg_t ecc_cfg;
  ecc_inj_t ecc_inj;

  lrp_regs u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (4'hf),
      .i_pprot          (3'd0),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .i_temp_code      (temp_code),
      .i_scan_angle     (scan_angle),
      .o_arm            (arm),
      .o_code_cfg       (code_cfg),
      .o_cfg            (cfg),
      .o_ctx            (ctx),
      .o_ctx_free       (ctx_free),
      .o_ctx_next       (ctx_next),
      .i_point_start    (point_start),
      .i_point_ctx      (point_ctx),
      .i_point_buf      (point_buf),
      .i_point_close    (point_close),
      .i_close_ctx      (close_ctx),
      .i_close_flags    (close_flags),
      .i_close_n_fine   (close_n_fine),
      .i_close_short    (close_short),
      .i_guard          (guard),
      .i_guard_ctx      (guard_ctx),
      .i_synced         (synced),
      .i_running        (running),
      .i_cnt            (cnt_in),
      .i_init_done      (init_done),
      .i_fence_done     (fence_done),
      .i_fence_buf      (fence_buf),
      .i_sat_events     (sat_events),
      .i_sweep_busy     (sweep_busy),
      .i_buf_free       (buf_free),
      .o_sweep_start    (sweep_start),
      .o_sweep_buf      (sweep_buf),
      .o_sweep_ctx      (sweep_ctx),
      .o_claim_req      (claim_req),
      .o_claim_ctx      (claim_ctx),
      .i_claim_ack      (claim_ack),
      .i_claim_drop     (claim_drop),
      .i_ctx_release    (ctx_release),
      .i_release_ctx    (release_ctx),
      .o_ring_base      (ring_base),
      .o_ring_size      (ring_size),
      .o_ring_write     (ring_write),
      .o_desc_head      (desc_head),
      .i_desc_tail      (desc_tail),
      .o_flush_req      (flush_req),
      .i_flush_done     (flush_done),
      .i_flush_refused  (flush_refused),
      .o_err_clear      (err_clear),
      .i_dma_halted     (dma_halted),
      .i_dma_busy       (dma_busy),
      .i_dma_err_addr   (dma_err_addr),
      .i_drop_inc       (drop_inc),
      .i_coinc_drop_inc (coinc_drop_inc),
      .i_local_reject_inc(local_reject_inc),
      .i_evt_desc_done  (evt_desc_done),
      .i_evt_drop       (evt_drop),
      .i_evt_axi_err    (evt_axi_err),
      .o_factory_start  (factory_start),
      .i_tbl_busy       (1'b0),
      .o_factory_reads  (factory_reads),
      .o_target_t       (target_t),
      .i_shadow_ready   (shadow_ready),
      .i_factory_busy   (factory_busy),
      .i_evt_cal_done   (evt_cal_done),
      .i_evt_cal_err    (evt_cal_err),
      .i_cal_fail       (cal_fail),
      .i_evt_drift      (evt_drift),
      .o_tbl_rd_req     (tbl_rd_req),
      .o_tbl_rd_addr    (tbl_rd_addr),
      .o_tbl_rd_shadow  (tbl_rd_shadow),
      .i_tbl_rd_valid   (tbl_rd_valid),
      .i_tbl_rd_data    (tbl_rd_data),
      .i_ref_valid      (ref_valid),
      .i_ref_have       (ref_have),
      .i_ref_missing_inc(ref_missing_inc),
      .i_ref_double_inc (ref_double_inc),
      .o_rate_hi        (rate_hi),
      .o_rate_lo        (rate_lo),
      .o_sat_thr        (sat_thr),
      .o_stuck_thr      (stuck_thr),
      .o_stuck_min      (stuck_min),
      .i_health_status  (health_status),
      .o_health_clear   (health_clear),
      .i_health_chan    (health_chan),
      .i_stuck_chan     (stuck_chan),
      .i_stuck_map      (stuck_map),
      .i_evt_health     (evt_health),
      .i_angle_active_valid(angle_active_valid),
      .i_angle_shadow_ready(angle_shadow_ready),
      .i_angle_swaps    (angle_swaps),
      .i_ecc_ev         (ecc_ev),
      .i_ecc_inj_done   (ecc_inj_done),
      .o_ecc_cfg        (ecc_cfg),
      .o_ecc_inj        (ecc_inj)
  );

  int checks;
  int errors;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%0t: %s", $time, what);
    end
  endfunction

  // register model from the map
  typedef enum int {
    K_RW,
    K_RO,
    K_W1C,
    K_WO,
    K_CLR
  } kind_e;

  typedef struct {
    int offset;
    string name;
    kind_e kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t map[$];
  logic [31:0] model[int];
  int n_counters = 15;

  function automatic void add(int offset, string name, kind_e kind, logic [31:0] reset,
                              logic [31:0] mask);
    reg_t r;
    r.offset = offset;
    r.name   = name;
    r.kind   = kind;
    r.reset  = reset;
    r.mask   = mask;
    map.push_back(r);
  endfunction

  function automatic void build_map();
    add('h000, "ID", K_RO, ID_VALUE, 0);
    add('h004, "CTRL", K_RW, 0, 32'h1);
    add('h008, "STATUS", K_RO, 0, 0);
    add('h010, "FRAME_CFG", K_RW, 32'h0004_0020, 32'h0007_71FF);
    add('h014, "FRAME_GATE", K_RW, 32'h03FF_0000, 32'h07FF_07FF);
    add('h018, "DET_TAPS0", K_RW, 32'h0100_0000, 32'hFFFF_FFFF);
    add('h01C, "DET_TAPS1", K_RW, 0, 32'hFFFF_FFFF);
    add('h020, "DET_CFG", K_RW, 32'h0000_2250, 32'h0001_3FFF);
    add('h024, "REF_WIN", K_RW, 32'h03FF_0000, 32'h03FF_03FF);
    add('h028, "REF_CFG", K_RW, 4, 32'h3FF);
    add('h02C, "PILEUP_CFG", K_RW, 1, 32'h1FF);
    add('h030, "CAL_CTRL", K_RW, 32'h0000_0340, 32'h0000_07F2);
    add('h034, "CAL_TARGET", K_RW, 0, 32'hFFFF);
    add('h038, "CAL_SHOTS", K_RW, 4096, 32'hF_FFFF);
    add('h03C, "TRACK_CFG", K_RW, 32'h100, 32'hFFFF);
    add('h040, "TEMP_CFG", K_RW, 32'h0008_0000, 32'h000F_0FFF);
    add('h044, "TEMP_STATUS", K_RO, 0, 0);
    add('h048, "CAL_STATUS", K_RO, 0, 0);
    add('h04C, "ZOOM_CFG", K_RW, 32'h0004_0800, 32'h03FF_FF01);
    add('h050, "DMA_BASE", K_RW, 0, 32'hFFFF_FFF0);
    add('h054, "DMA_SIZE", K_RW, 0, 32'hFFFF);
    add('h058, "DESC_HEAD", K_RW, 0, 32'hFFFF);
    add('h05C, "DESC_TAIL", K_RO, 0, 0);
    add('h060, "DROP_COUNT", K_RO, 0, 0);
    add('h064, "DMA_STATUS", K_RO, 0, 0);
    add('h068, "DMA_ERR_ADDR", K_RO, 0, 0);
    add('h070, "INT_STATUS", K_W1C, 0, 32'hFFF);
    add('h074, "INT_ENABLE", K_RW, 0, 32'hFFF);
    add('h078, "COINC_CFG", K_RW, COINC_CFG_RESET_VALUE, 32'hFFFF_FFFF);
    add('h07C, "CNT_COINC_DROP", K_RO, 0, 0);
    for (int i = 0; i < n_counters; i++) add('h080 + 4 * i, $sformatf("CNT%0d", i), K_RO, 0, 0);
    add('h0BC, "CNT_CLEAR", K_WO, 0, 0);
    add('h0C0, "HEALTH_CFG", K_RW, 32'h0000_FFFF, 32'hFFFF_FFFF);
    add('h0C4, "HEALTH_SAT", K_RW, 32'hFFFF, 32'hFFFF);
    add('h0C8, "HEALTH_STATUS", K_W1C, 0, 32'h3F);
    add('h0CC, "HEALTH_CHAN", K_RO, 0, 0);
    add('h0D0, "TBL_ADDR", K_RW, 0, 32'h0001_07FF);
    add('h0D4, "TBL_DATA", K_RO, 0, 0);
    add('h0D8, "HEALTH_STUCK", K_RW, 32'h0008_0004, 32'h03FF_000F);
    add('h0E0, "CAL_FAIL0", K_RO, 0, 0);
    add('h0E4, "CAL_FAIL1", K_RO, 0, 0);
    add('h0E8, "CAL_FAIL2", K_RO, 0, 0);
    add('h0F0, "STUCK_MAP0", K_RO, 0, 0);
    add('h0F4, "STUCK_MAP1", K_RO, 0, 0);
    add('h0F8, "CODE_CFG", K_RW, CODE_CFG_RESET_VALUE, 32'h00FF_0701);
    add('h0FC, "CNT_LOCAL_REJECT", K_RO, 0, 0);
    add('h100, "XYZ_CFG", K_RW, 0, 32'h1);
    add('h104, "ANGLE_STATUS", K_RO, 0, 0);
    add('h108, "ECC_CFG", K_RW, 32'h0000_0603, 32'h0000_0F03);
    add('h10C, "ECC_STATUS", K_W1C, 0, 32'hFF);
    add('h110, "ECC_COUNT_HIST", K_CLR, 0, 0);
    add('h114, "ECC_COUNT_TABLE", K_CLR, 0, 0);
    add('h118, "ECC_COUNT_COEF", K_CLR, 0, 0);
    add('h11C, "ECC_COUNT_DUMP", K_CLR, 0, 0);
    add('h120, "ECC_LOG", K_RO, 0, 0);
    add('h124, "ECC_INJECT", K_RW, 0, 32'h3FF);
  endfunction

  function automatic int find(int offset);
    foreach (map[i]) if (map[i].offset == offset) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    model.delete();
    foreach (map[i]) if (map[i].kind == K_RW) model[map[i].offset] = map[i].reset;
  endfunction

  // contexts, factory run and sticky status, tracked from the stimulus
  bit model_busy[CONTEXTS];
  ctx_t model_ctx[CONTEXTS];
  int model_points;
  logic [TEMP_W-1:0] model_temp_prev;
  logic [TEMP_W-1:0] model_last_temp;
  bit model_factory_req;
  bit model_factory_started;
  bit model_factory_run;
  int model_factory_left;
  bit model_factory_err;
  bit model_flush_refused;
  // a RING_FLUSH request in this cycle, and a refusal for contexts in use answered in this cycle
  bit model_flush_pending;
  bit model_flush_held;
  // o_irq follows INT_STATUS & INT_ENABLE one cycle later
  bit model_irq;
  // memory protection: ECC_STATUS, the counts, ECC_LOG and the read-only fields of ECC_INJECT
  logic [7:0] model_ecc_status;
  int model_ecc_ce[ECC_CLASSES];
  int model_ecc_ue[ECC_CLASSES];
  logic [31:0] model_ecc_log;
  logic [31:0] model_inj_report;
  // contexts whose claim has been answered, and closed points in claim order
  bit model_claimed[CONTEXTS];
  int model_close_order[$];
  // SYNCED in the cycle before, which is the cycle of the starting marker at a point start
  bit model_synced_prev;
  int starts_first;
  int starts_later;
  // scan angle of the two cycles before, and the alpha that the cycle after a close writes
  logic [ANGLE_W-1:0] model_angle_prev[2];
  bit model_alpha_due;
  int model_alpha_ctx;
  logic [ANGLE_W-1:0] model_alpha;
  int alpha_checks;

  function automatic int model_in_use();
    int n;
    n = 0;
    foreach (model_busy[c]) n += int'(model_busy[c]);
    return n;
  endfunction

  function automatic bit model_ctx_free();
    return model_in_use() < CONTEXTS;
  endfunction

  function automatic int model_ctx_next();
    for (int c = 0; c < CONTEXTS; c++) if (!model_busy[c]) return c;
    return 0;
  endfunction

  // scan angle of a point from its two samples
  function automatic logic [ANGLE_W-1:0] scan_alpha(input int a_start, input int a_close);
    int d;
    int half;
    d = ((a_close - a_start + 32768) % 65536 + 65536) % 65536 - 32768;
    half = d >= 0 ? d / 2 : -((1 - d) / 2);
    return ANGLE_W'((a_start + half + 65536) % 65536);
  endfunction

  function automatic bit model_factory_reads();
    return model_factory_req || model_factory_run || model_factory_started || factory_busy;
  endfunction

  // one clock edge of the model, with the stimulus of the ending cycle
  function automatic void model_step();
    bit factory_point;
    bit factory_last;
    int left;
    int shots;
    model_temp_prev = temp_code;
    check(irq === (model_irq && rst_n === 1'b1), $sformatf(
          "o_irq %b, expected %b", irq, model_irq && rst_n === 1'b1));
    model_irq = rst_n === 1'b1 && (u_dut.int_status_r & IRQ_W'(model['h074])) != 0;
    if (rst_n !== 1'b1) begin
      foreach (model_busy[c]) begin
        model_busy[c] = 0;
        model_ctx[c]  = '0;
      end
      model_points = 0;
      model_last_temp = '0;
      model_factory_req = 0;
      model_factory_run = 0;
      model_factory_started = 0;
      model_factory_left = 0;
      model_factory_err = 0;
      model_flush_refused = 0;
      model_flush_pending = 0;
      model_flush_held = 0;
      foreach (model_claimed[c]) model_claimed[c] = 0;
      model_close_order.delete();
      model_alpha_due = 0;
      model_angle_prev[0] = '0;
      model_angle_prev[1] = '0;
      model_ecc_status = '0;
      foreach (model_ecc_ce[q]) begin
        model_ecc_ce[q] = 0;
        model_ecc_ue[q] = 0;
      end
      model_ecc_log = '0;
      model_inj_report = '0;
    end else begin
      bit flush_access;
      model_ecc_step();
      // the request reaches the dma only with no context in use in the request cycle
      check(flush_req == (model_flush_pending && model_in_use() == 0), $sformatf(
            "flush request %b, expected %b", flush_req, model_flush_pending && model_in_use() == 0
            ));
      if (flush_done) model_flush_refused = 0;
      else if (flush_refused || model_flush_held) model_flush_refused = 1;
      model_flush_held = model_flush_pending && model_in_use() != 0;
      if (claim_req && (claim_ack || claim_drop) && model_close_order.size() != 0) begin
        model_claimed[model_close_order.pop_front()] = 1;
      end
      flush_access = psel && penable && pready && pwrite && paddr == 'h004 && pwdata[1];
      model_flush_pending = flush_access;

      check(ctx_free == model_ctx_free() && ctx_next == CTX_W'(model_ctx_next()), $sformatf(
            "ctx_free %b ctx_next %0d, expected %b %0d",
            ctx_free,
            ctx_next,
            model_ctx_free(),
            model_ctx_next()
            ));
      check(factory_start == (point_start && model_factory_req), $sformatf(
            "factory_start %b, expected %b", factory_start, point_start && model_factory_req));
      check(factory_reads == model_factory_reads(), $sformatf(
            "factory_reads %b, expected %b", factory_reads, model_factory_reads()));
      // FACTORY still reads 1 in the cycle after the start, before lrp_cal reports busy
      model_factory_started = point_start && model_factory_req;
      foreach (model_busy[c]) begin
        if (model_busy[c]) check(ctx[c] == model_ctx[c], $sformatf("context %0d contents", c));
      end

      if (point_start && model_factory_req) model_factory_err = 0;
      else if (evt_cal_err) model_factory_err = 1;

      if (ctx_release) model_busy[release_ctx] = 0;
      if (model_alpha_due) begin
        model_ctx[model_alpha_ctx].alpha = model_alpha;
        model_alpha_due = 0;
      end
      // the marker of a start or a guard pulse lies one cycle back, that of a close two
      if (guard) model_ctx[guard_ctx].scan_start = model_angle_prev[0];
      if (point_start) begin
        shots = int'(model['h010][8:0]);
        factory_point = model_factory_req || model_factory_run;
        left = model_factory_req ? int'(model['h038][19:0]) : model_factory_left;
        factory_last = factory_point && left <= shots;
        model_busy[point_ctx] = 1;
        model_ctx[point_ctx].cfg = model_cfg();
        model_ctx[point_ctx].temp = temp_code;
        model_ctx[point_ctx].point = POINT_W'(model_points);
        model_ctx[point_ctx].buf_sel = point_buf;
        model_ctx[point_ctx].factory = factory_point;
        model_ctx[point_ctx].factory_last = factory_last;
        model_ctx[point_ctx].flags = '0;
        model_ctx[point_ctx].n_fine = '0;
        model_ctx[point_ctx].zoom_short = 1'b0;
        model_ctx[point_ctx].run_first = !model_synced_prev;
        model_ctx[point_ctx].scan_start = model_angle_prev[0];
        if (model_synced_prev) starts_later++;
        else starts_first++;
        model_points++;
        model_last_temp = temp_code;
        if (factory_point) begin
          model_factory_req  = 0;
          model_factory_run  = !factory_last;
          model_factory_left = left - shots;
        end
      end
      if (point_start) model_claimed[point_ctx] = 0;
      if (point_close) begin
        model_ctx[close_ctx].flags = close_flags;
        // only a zoom point takes its fine-shot count
        if (model_ctx[close_ctx].cfg.zoom) begin
          model_ctx[close_ctx].n_fine = close_n_fine;
          model_ctx[close_ctx].zoom_short = close_short;
          // a ZOOM_SHORT point takes its start angle at the close
          if (close_short) model_ctx[close_ctx].scan_start = model_angle_prev[1];
        end
        model_alpha_due = 1;
        model_alpha_ctx = close_ctx;
        model_alpha = scan_alpha(model_ctx[close_ctx].scan_start, model_angle_prev[1]);
        model_close_order.push_back(close_ctx);
      end
    end
    model_synced_prev = rst_n === 1'b1 && synced === 1'b1;
    if (rst_n === 1'b1) begin
      model_angle_prev[1] = model_angle_prev[0];
      model_angle_prev[0] = scan_angle;
    end
  endfunction

  // inputs change at negedge, so the posedge sees the whole cycle
  always @(posedge clk) model_step();

  // ring strobe in the access cycle of a DMA_BASE or DMA_SIZE write that the model accepts, out of reset, where
  // the strobe is formed from registers
  bit ring_write_ok;
  int ring_writes;

  always @(posedge clk) begin
    bit want;
    if (rst_n === 1'b1) begin
      want = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 && ring_write_ok &&
          (paddr == APB_ADDR_W'('h050) || paddr == APB_ADDR_W'('h054));
      check(ring_write === want, $sformatf("o_ring_write %b at %h, expected %b", ring_write, paddr, want));
      if (ring_write === 1'b1) ring_writes++;
    end
  end

  // a new scan angle every cycle, unless a directed test holds it
  bit scan_random = 1;
  always @(negedge clk) if (scan_random) scan_angle = ANGLE_W'($urandom());

  // legality of a write, from the register table
  function automatic bit legal(int offset, logic [31:0] d);
    bit locked;
    bit zoom_locked;
    locked = model['h004][0] || running || dma_busy || model_in_use() != 0;
    zoom_locked = model['h004][0] || running || model_in_use() != 0;
    case (offset)
      'h010:
      return d[8:0] >= 8 && d[8:0] <= 256 && d[18:16] >= 1 && d[18:16] <= 4 && !(d[13] && !d[12])
          && !(model['h04C][0] && int'(d[8:0]) < 2 * int'(model['h04C][15:8]));
      'h014: return d[10:0] <= d[26:16];
      'h04C:
      return d[15:8] >= 4 && 2 * int'(d[15:8]) <= int'(model['h010][8:0])
          && (d[0] == model['h04C][0] || !zoom_locked);
      'h020: return d[11:8] != 0 && d[13:12] != 0;
      'h024: return d[9:0] <= d[25:16];
      'h02C: return d[8:0] <= 256;
      'h030: return d[7:4] <= 12;
      'h038: return d[19:0] >= 8;
      'h040: return d[19:16] <= 8;
      'h050: return !locked;
      'h054: return !locked && d[15:0] != 1;
      'h058: return d[15:0] < model['h054][15:0];
      'h0D0: return d[10:0] < 1072;
      'h0D8: return d[3:0] != 0;
      'h078: return d[4:2] >= 1 && d[4:2] <= 5;
      'h0F8: return d[10:8] != 0;
      'h108: return d[11:8] != 0;
      'h124:
      return !d[0] || (d[9:4] < code_bits(d[3:2]) && !(d[1] && d[9:4] + 1 >= code_bits(d[3:2])));
      default: return 1;
    endcase
  endfunction

  // code word bits of a class: 31 for HIST and DUMP, 39 for TABLE, 27 for COEF
  function automatic int code_bits(logic [1:0] cls);
    case (cls)
      2'd1: return 39;
      2'd2: return 27;
      default: return 31;
    endcase
  endfunction

  // the memory protection registers in the cycle of the posedge that calls it
  function automatic void model_ecc_step();
    bit write_access;
    logic [7:0] status_before;
    bit logged;
    write_access  = psel && penable && pready && pwrite;
    status_before = model_ecc_status;
    if (write_access && paddr == 'h10C) model_ecc_status &= ~pwdata[7:0];
    logged = 0;
    for (int q = 0; q < ECC_CLASSES; q++) begin
      if (write_access && paddr == 'h110 + 4 * q) begin
        model_ecc_ce[q] = 0;
        model_ecc_ue[q] = 0;
      end
      model_ecc_ce[q] += int'(ecc_ev[q].ce);
      model_ecc_ue[q] += int'(ecc_ev[q].ue);
      if (model_ecc_ce[q] > 65535) model_ecc_ce[q] = 65535;
      if (model_ecc_ue[q] > 65535) model_ecc_ue[q] = 65535;
      if (ecc_ev[q].ce != 0) model_ecc_status[2*q] = 1;
      if (ecc_ev[q].ue != 0) model_ecc_status[2*q+1] = 1;
      if (!logged && ecc_ev[q].ue != 0 && !status_before[2*q+1]) begin
        logged = 1;
        model_ecc_log = {1'b1, 5'b0, 2'(q), 1'b0, ecc_ev[q].ue_inst, 5'b0, ecc_ev[q].ue_word};
      end
    end
    // an injection report of the armed class, away from writes of ECC_INJECT
    if (ecc_inj_done[model['h124][3:2]].done && !(write_access && paddr == 'h124)) begin
      model['h124][0] = 0;
      model_inj_report = {
        3'b0,
        ecc_inj_done[model['h124][3:2]].word,
        ecc_inj_done[model['h124][3:2]].inst,
        1'b1,
        10'b0
      };
    end
  endfunction

  // what ECC_INJECT hands the units for the register as the model holds it
  function automatic bit ecc_inj_matches();
    logic [ECC_CODE_MAX-1:0] mask;
    mask = ECC_CODE_MAX'(1) << model['h124][9:4];
    if (model['h124][1]) mask |= ECC_CODE_MAX'(2) << model['h124][9:4];
    return ecc_inj.arm == model['h124][0] && ecc_inj.cls == model['h124][3:2]
        && (!ecc_inj.arm || ecc_inj.mask == mask);
  endfunction

  function automatic bit ecc_cfg_matches();
    return ecc_cfg.table_scrub == model['h108][0] && ecc_cfg.hist_scrub == model['h108][1]
        && ecc_cfg.interval == model['h108][11:8];
  endfunction

  function automatic cfg_t model_cfg();
    cfg_t c;
    c = '0;
    c.shots = model['h010][8:0];
    c.mode = acq_mode_e'(model['h010][12]);
    c.pileup = pileup_e'(model['h010][13]);
    c.dump = model['h010][14];
    c.echoes = model['h010][18:16];
    c.zoom = model['h04C][0];
    c.coarse_shots = model['h04C][15:8];
    c.min_count = model['h04C][25:16];
    // a point without zoom sees a gate above 1,023 as 1,023
    c.gate_lo = model['h014][10:0];
    c.gate_hi = model['h014][26:16];
    if (!c.zoom && c.gate_lo > 1023) c.gate_lo = 1023;
    if (!c.zoom && c.gate_hi > 1023) c.gate_hi = 1023;
    c.taps = {model['h01C], model['h018]};
    c.k = model['h020][7:0];
    c.pulse_width = model['h020][11:8];
    c.window = model['h020][13:12];
    c.local_thr = model['h020][16];
    c.ref_lo = model['h024][9:0];
    c.ref_hi = model['h024][25:16];
    c.ref_min = model['h028][9:0];
    c.ns_floor = model['h02C][8:0];
    c.track = model['h030][1];
    c.track_shift = model['h030][7:4];
    c.walk_shift = model['h030][10:8];
    c.track_margin = model['h03C][15:0];
    c.t_base = model['h040][11:0];
    c.t_shift = model['h040][19:16];
    c.coinc.enable = model['h078][0];
    c.coinc.action = coinc_action_e'(model['h078][1]);
    c.coinc.need = model['h078][4:2];
    c.coinc.space = model['h078][5];
    c.coinc.prev = model['h078][6];
    c.coinc.diag = model['h078][7];
    c.coinc.window = model['h078][17:8];
    c.coinc.strong_min = model['h078][31:18];
    c.xyz = model['h100][0];
    return c;
  endfunction

  function automatic code_cfg_t model_code_cfg();
    code_cfg_t c;
    c.enable = model['h0F8][0];
    c.span = model['h0F8][10:8];
    c.seed = model['h0F8][23:16];
    return c;
  endfunction

  // apb master
  logic [31:0] last_rdata;
  bit last_err;
  bit access_factory_reads;
  int access_cycles;

  task automatic apb(input bit write, input int addr, input logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(addr);
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    access_cycles = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      access_cycles++;
      if (access_cycles > 1000) begin
        check(0, "apb access never completed");
        break;
      end
    end
    last_rdata = prdata;
    last_err = pslverr;
    access_factory_reads = model_factory_reads();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data);
    int i;
    bit expect_err;
    i = find(addr);
    expect_err = i < 0 || map[i].kind == K_RO || (map[i].kind == K_RW && !legal(addr, data));
    ring_write_ok = !expect_err;
    apb(1, addr, data);
    ring_write_ok = 0;
    check(last_err == expect_err, $sformatf(
          "write %h of %h: pslverr %b, expected %b", addr, data, last_err, expect_err));
    if (!expect_err && map[i].kind == K_RW) model[addr] = data & map[i].mask;
    if (!expect_err && addr == 'h124 && data[0]) model_inj_report = '0;
    // a factory request counts only while FACTORY reads 0
    if (!expect_err && addr == 'h030 && data[0] && !access_factory_reads) model_factory_req = 1;
    // a write of 0 withdraws a request that no point start has taken
    if (!expect_err && addr == 'h030 && !data[0]) model_factory_req = 0;
  endtask

  // expected value of the last read, taken in its setup cycle
  logic [31:0] read_expected;

  task automatic reg_read(input int addr, output logic [31:0] data);
    read_expected = expected_read(addr);
    apb(0, addr, 0);
    data = last_rdata;
    check(last_err == (find(addr) < 0), $sformatf("read %h: pslverr %b", addr, last_err));
  endtask

  // value that a register must read now, from the model and the inputs
  function automatic logic [31:0] expected_read(int addr);
    int i;
    i = find(addr);
    if (i < 0) return 0;
    if (map[i].kind == K_RW) begin
      if (addr == 'h030) return model[addr] | 32'(model_factory_reads());
      if (addr == 'h124) return model[addr] | model_inj_report;
      return model[addr];
    end
    case (addr)
      'h000: return ID_VALUE;
      'h008:
      return {
        18'b0,
        buf_free,
        4'(model_in_use()),
        1'b0,
        dma_busy,
        factory_busy,
        shadow_ready,
        dma_halted,
        init_done,
        synced,
        running
      };
      'h044: return {4'b0, model_last_temp, 4'b0, model_temp_prev};
      'h048: return {29'b0, model_factory_err, shadow_ready, factory_busy};
      'h05C: return {16'b0, desc_tail};
      // an outcome arriving in the setup cycle is already read
      'h064: begin
        bit refused;
        refused = model_flush_refused;
        if (flush_done) refused = 0;
        else if (flush_refused || model_flush_held) refused = 1;
        return {29'b0, refused, dma_busy, dma_halted};
      end
      'h068: return dma_err_addr;
      'h0C8: return {26'b0, health_status};
      'h0CC: return {17'b0, stuck_chan, 1'b0, health_chan};
      'h0F0: return stuck_map[31:0];
      'h0F4: return stuck_map[63:32];
      'h0E0: return cal_fail[31:0];
      'h0E4: return cal_fail[63:32];
      'h0E8: return {30'b0, cal_fail[65:64]};
      'h104: return {16'b0, angle_swaps, 6'b0, angle_shadow_ready, angle_active_valid};
      'h10C: return {24'b0, model_ecc_status};
      'h110, 'h114, 'h118, 'h11C:
      return {16'(model_ecc_ue[(addr-'h110)/4]), 16'(model_ecc_ce[(addr-'h110)/4])};
      'h120: return model_ecc_log;
      default: return 0;
    endcase
  endfunction

  task automatic idle_inputs();
    point_start = 0;
    point_ctx = 0;
    point_buf = 0;
    point_close = 0;
    close_ctx = 0;
    close_flags = '0;
    close_n_fine = '0;
    close_short = 1;
    synced = 0;
    running = 0;
    cnt_in = '0;
    init_done = 0;
    fence_done = 0;
    fence_buf = 0;
    sat_events = '0;
    sweep_busy = 0;
    buf_free = 0;
    claim_ack = 0;
    claim_drop = 0;
    ctx_release = 0;
    release_ctx = 0;
    desc_tail = 0;
    flush_done = 0;
    flush_refused = 0;
    dma_halted = 0;
    dma_busy = 0;
    dma_err_addr = 0;
    drop_inc = 0;
    coinc_drop_inc = 0;
    local_reject_inc = '0;
    evt_desc_done = 0;
    evt_drop = 0;
    evt_axi_err = 0;
    shadow_ready = 0;
    factory_busy = 0;
    evt_cal_done = 0;
    evt_cal_err = 0;
    cal_fail = '0;
    evt_drift = 0;
    tbl_rd_valid = 0;
    tbl_rd_data = 0;
    ref_valid = 0;
    ref_have = 0;
    ref_missing_inc = 0;
    ref_double_inc = 0;
    health_status = 0;
    health_chan = 0;
    stuck_chan = 0;
    stuck_map = '0;
    evt_health = 0;
    temp_code = 0;
    guard = 0;
    guard_ctx = 0;
    angle_active_valid = 0;
    angle_shadow_ready = 0;
    angle_swaps = 0;
    ecc_ev = '0;
    ecc_inj_done = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    idle_inputs();
    repeat (3) @(negedge clk);
    check(pready === 1'b0, "pready low in reset");
    model_reset();
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_reset_values();
    logic [31:0] d;
    // setup phase in the first cycle after reset
    do_reset();
    apb(0, 'h000, 0);
    check(last_rdata == ID_VALUE && !last_err, "ID read in the first cycle after reset");
    do_reset();
    apb(1, 'h074, 32'h155);
    check(!last_err, "write in the first cycle after reset");
    apb(0, 'h074, 0);
    check(last_rdata == 32'h155 && !last_err, "write in the first cycle after reset takes effect");
    do_reset();
    foreach (map[i]) begin
      if (map[i].offset == 'h0D4) continue;
      reg_read(map[i].offset, d);
      check(d == read_expected, $sformatf(
            "reset value of %s: %h, expected %h", map[i].name, d, read_expected));
    end
    check(cfg == model_cfg(), "reset configuration");
    check(ctx_free && ctx_next == 0 && !irq && !claim_req && !sweep_start, "reset outputs");
  endtask

  // TEMP_STATUS reads 0 in cycle 0 although the code was not 0 during reset
  task automatic test_temp_reset();
    rst_n = 1'b0;
    psel = 0;
    penable = 0;
    idle_inputs();
    temp_code = 12'hABC;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    apb(0, 'h044, 0);
    check(last_rdata == 0 && !last_err, $sformatf(
          "TEMP_STATUS read in cycle 0: %h, expected 0", last_rdata));
    temp_code = 12'h5A5;
    apb(0, 'h044, 0);
    check(last_rdata == 32'h0000_0ABC, $sformatf(
          "TEMP_STATUS read in cycle 2: %h, expected the code of cycle 1", last_rdata));
  endtask

  task automatic test_address_space();
    logic [31:0] d;
    for (int a = 0; a < 4096; a += 4) begin
      if (a != 'h0D4) reg_read(a, d);
    end
    // unaligned offsets are undefined
    for (int k = 0; k < 8; k++) begin
      int a;
      a = 4 * $urandom_range(60) + 1 + $urandom_range(2);
      apb(0, a, 0);
      check(last_err, $sformatf("unaligned read %h", a));
      apb(1, a, 32'hFFFF_FFFF);
      check(last_err, $sformatf("unaligned write %h", a));
    end
    // writes to read-only and undefined registers
    foreach (map[i]) begin
      if (map[i].kind == K_RO) reg_write(map[i].offset, $urandom());
    end
    for (int k = 0; k < 40; k++) reg_write(4 * (64 + $urandom_range(959)), $urandom());
    for (int k = 0; k < 10; k++) reg_write('h0F0 + 4 * $urandom_range(3), $urandom());
  endtask

  function automatic logic [31:0] random_value(int offset);
    logic [31:0] d;
    d = $urandom();
    if ($urandom_range(1)) begin
      // mostly near the legal range
      case (offset)
        'h010: begin
          d[8:0]   = 9'($urandom_range(0, 300));
          d[18:16] = 3'($urandom_range(0, 5));
        end
        'h014: begin
          d[10:0]  = 11'($urandom_range(0, 1200));
          d[26:16] = 11'($urandom_range(600, 2047));
        end
        'h024: begin
          d[9:0]   = 10'($urandom_range(0, 600));
          d[25:16] = 10'($urandom_range(300, 1023));
        end
        'h04C: begin
          d[15:8] = 8'($urandom_range(0, 140));
          d[0] = $urandom_range(3) == 0 ? !model['h04C][0] : model['h04C][0];
        end
        'h02C:   d[8:0] = 9'($urandom_range(250, 260));
        'h030:   d[7:4] = 4'($urandom_range(10, 15));
        'h038:   d[19:0] = 20'($urandom_range(0, 20));
        'h040:   d[19:16] = 4'($urandom_range(6, 10));
        'h054:   d[15:0] = 16'($urandom_range(0, 3));
        'h058:   d[15:0] = 16'($urandom_range(0, 20));
        'h0D0:   d[10:0] = 11'($urandom_range(1060, 1080));
        'h0D8:   d[3:0] = 4'($urandom_range(0, 2));
        'h078:   d[4:2] = 3'($urandom_range(0, 7));
        'h0F8:   d[10:8] = 3'($urandom_range(0, 1));
        'h108:   d[11:8] = 4'($urandom_range(0, 2));
        'h124:   d[9:4] = 6'($urandom_range(25, 40));
        default: ;
      endcase
    end
    return d;
  endfunction

  task automatic test_read_write();
    logic [31:0] d;
    for (int n = 0; n < 3000; n++) begin
      int i;
      int a;
      i = $urandom_range(map.size() - 1);
      a = map[i].offset;
      if (map[i].kind != K_RW || a == 'h004) continue;
      if (a == 'h030) begin
        d = random_value(a) & ~32'h1;
      end else begin
        d = random_value(a);
      end
      if ((a == 'h050 || a == 'h054) && $urandom_range(3) == 0) dma_busy = 1;
      reg_write(a, d);
      dma_busy = 0;
      reg_read(a, d);
      check(d == read_expected, $sformatf(
            "read back %s: %h, expected %h", map[i].name, d, read_expected));
      check(cfg == model_cfg(), $sformatf("configuration after %s", map[i].name));
      check(code_cfg == model_code_cfg(), $sformatf("CODE_CFG output after %s", map[i].name));
      check(ecc_cfg_matches() && ecc_inj_matches(), $sformatf(
            "ECC_CFG and ECC_INJECT outputs after %s", map[i].name));
    end
    check(
        target_t == model['h034][15:0] && ring_base == model['h050] && ring_size == model['h054][15:0]
          && desc_head == model['h058][15:0] && rate_hi == model['h0C0][15:0]
          && rate_lo == model['h0C0][31:16] && sat_thr == model['h0C4][15:0]
          && stuck_thr == model['h0D8][3:0] && stuck_min == model['h0D8][25:16],
        "direct register outputs");
    // locks on the ring registers
    reg_write('h004, 1);
    check(arm, "arm output");
    reg_write('h050, 32'h1234_5670);
    reg_write('h054, 32'h10);
    reg_write('h004, 0);
    running = 1;
    reg_write('h054, 32'h10);
    running = 0;
    reg_write('h054, 32'h10);
    reg_write('h050, 32'h8000_0000);
    reg_write('h058, 32'hF);
    reg_write('h058, 32'h10);
  endtask

  task automatic test_status_inputs();
    logic [31:0] d;
    int sticky;
    for (int n = 0; n < 200; n++) begin
      int i;
      i = $urandom_range(map.size() - 1);
      if (map[i].kind != K_RO || map[i].offset >= 'h080 && map[i].offset <= 'h0B8
          || map[i].offset == 'h060 || map[i].offset == 'h07C || map[i].offset == 'h0FC
          || map[i].offset == 'h0D4) begin
        continue;
      end
      running = $urandom();
      synced = $urandom();
      init_done = $urandom();
      dma_halted = $urandom();
      shadow_ready = $urandom();
      factory_busy = $urandom();
      dma_busy = $urandom();
      buf_free = $urandom();
      desc_tail = $urandom();
      dma_err_addr = $urandom();
      health_status = $urandom();
      health_chan = $urandom();
      stuck_chan = $urandom();
      stuck_map = {$urandom(), $urandom()};
      cal_fail = {$urandom(), $urandom(), $urandom()};
      angle_active_valid = $urandom();
      angle_shadow_ready = $urandom();
      angle_swaps = $urandom();
      temp_code = $urandom();
      // sticky flags, never set and cleared in one cycle
      sticky = $urandom_range(5);
      case (sticky)
        0: flush_refused = 1;
        1: flush_done = 1;
        2: evt_cal_err = 1;
        default: ;
      endcase
      @(negedge clk);
      flush_refused = 0;
      flush_done = 0;
      evt_cal_err = 0;
      // code now is that of the cycle before the setup cycle
      temp_code = TEMP_W'($urandom());
      reg_read(map[i].offset, d);
      check(d == read_expected, $sformatf("%s: %h, expected %h", map[i].name, d, read_expected));
    end
    idle_inputs();
    init_done = 1;
    reg_write('h070, 32'hFFF);
  endtask

  // drive one event in the cycle of the next negedge
  task automatic pulse_event(int bit_index);
    case (bit_index)
      0:  evt_desc_done = 1;
      1:  evt_drop = 1;
      2:  evt_axi_err = 1;
      3:  evt_drift = 1;
      4:  ref_missing_inc = 1;
      5:  evt_health = 1;
      6:  evt_cal_done = 1;
      7:  evt_cal_err = 1;
      8:  cnt_in.overrun = 1;
      10: ecc_ev[$urandom_range(ECC_CLASSES-1)].ce = ECC_NUM_W'($urandom_range(1, 80));
      11: ecc_ev[$urandom_range(ECC_CLASSES-1)].ue = ECC_NUM_W'($urandom_range(1, 80));
      default: begin
        point_close = 1;
        close_flags = 3'b010;
      end
    endcase
  endtask

  task automatic clear_events();
    evt_desc_done = 0;
    evt_drop = 0;
    evt_axi_err = 0;
    evt_drift = 0;
    ref_missing_inc = 0;
    ref_double_inc = 0;
    ref_valid = 0;
    evt_health = 0;
    evt_cal_done = 0;
    evt_cal_err = 0;
    cnt_in = '0;
    point_close = 0;
    close_flags = '0;
    ecc_ev = '0;
  endtask

  task automatic test_interrupts();
    logic [31:0] d;
    reg_write('h074, 0);
    // every source, with and without enable
    for (int b = 0; b < IRQ_W; b++) begin
      if (b == IRQ_EVENT_ERR) begin
        // a close needs a busy context: start one first
        @(negedge clk);
        point_start = 1;
        point_ctx   = ctx_next;
        @(negedge clk);
        point_start = 0;
        close_ctx   = point_ctx;
      end
      pulse_event(b);
      @(negedge clk);
      clear_events();
      check(u_dut.int_status_r == (IRQ_W'(1) << b), $sformatf("interrupt %0d set", b));
      check(!irq, "irq masked");
      reg_write('h074, 32'(1) << b);
      @(negedge clk);
      check(irq, $sformatf("irq for bit %0d", b));
      reg_read('h070, d);
      check(d == (32'(1) << b), "INT_STATUS read");
      reg_write('h070, 32'hFFF);
      @(negedge clk);
      check(u_dut.int_status_r == 0 && !irq, $sformatf("interrupt %0d cleared", b));
      reg_write('h074, 0);
    end
    // reference loss at a reference result
    ref_valid = 1;
    ref_have  = 2'b01;
    @(negedge clk);
    ref_valid = 0;
    check(u_dut.int_status_r == 0, "one reference channel is no fault");
    ref_valid = 1;
    ref_have  = 2'b00;
    @(negedge clk);
    ref_valid = 0;
    check(u_dut.int_status_r[IRQ_REF_FAULT], "reference lost raises REF_FAULT");
    reg_write('h070, 32'hFFF);
    // a set and a clear in the same cycle: the bit stays set
    for (int n = 0; n < 20; n++) begin
      int b;
      b = $urandom_range(11);
      if (b == IRQ_OVERRUN || b == IRQ_EVENT_ERR) b = IRQ_ECC_UE;
      psel   = 1;
      pwrite = 1;
      paddr  = 'h070;
      pwdata = 32'hFFF;
      @(negedge clk);
      penable = 1;
      pulse_event(b);
      @(negedge clk);
      clear_events();
      psel = 0;
      penable = 0;
      check(u_dut.int_status_r == (IRQ_W'(1) << b), "set wins over clear in one cycle");
      reg_write('h070, 32'(1) << b);
      check(u_dut.int_status_r == 0, "cleared afterwards");
    end
    // overrun once per point
    point_start = 1;
    point_ctx   = ctx_next;
    @(negedge clk);
    point_start = 0;
    cnt_in.overrun = 1;
    repeat (3) @(negedge clk);
    cnt_in.overrun = 0;
    check(u_dut.int_status_r[IRQ_OVERRUN], "overrun raised");
    reg_write('h070, 32'hFFF);
    cnt_in.overrun = 1;
    @(negedge clk);
    cnt_in.overrun = 0;
    @(negedge clk);
    check(!u_dut.int_status_r[IRQ_OVERRUN], "overrun not raised twice in a point");
    // health clear pulse
    psel   = 1;
    pwrite = 1;
    paddr  = 'h0C8;
    pwdata = 32'h15;
    @(negedge clk);
    penable = 1;
    @(negedge clk);
    psel = 0;
    penable = 0;
    check(health_clear == 6'h15, "health clear pulse after the access cycle");
    @(negedge clk);
    check(health_clear == 0, "health clear is one cycle");
    reg_write('h0C8, 32'hFFFF_FFE0);
    check(health_clear == 6'h20, "STUCK is cleared by a write of 1 to bit 5");
  endtask

  // counters
  // the counters at 0x080 in order, DROP_COUNT in 15, CNT_COINC_DROP in 16 and CNT_LOCAL_REJECT in 17
  longint cnt_model[18];

  task automatic test_counters();
    logic [31:0] d;
    int clear_at;
    reg_write('h0BC, 1);
    foreach (cnt_model[i]) cnt_model[i] = 0;
    // increments while software clears
    clear_at = 300;
    for (int n = 0; n < 600; n++) begin
      bit clear_now;
      int sat_total;
      int reject_total;
      clear_now = 0;
      if (n == clear_at - 1) begin
        psel   = 1;
        pwrite = 1;
        paddr  = 'h0BC;
        pwdata = 1;
      end
      if (n == clear_at) begin
        penable   = 1;
        clear_now = 1;
      end
      if (n == clear_at + 1) begin
        psel = 0;
        penable = 0;
      end
      // saturated events are counted one cycle late
      sat_total = 0;
      for (int b = 0; b < BANKS; b++) sat_total += sat_events[b];
      // so are the rejected entries of the lanes, summed in a stage of their own
      reject_total = 0;
      for (int lane = 0; lane < PROC_LANES; lane++) reject_total += local_reject_inc[lane];
      cnt_in.accepted = 3'($urandom_range(4));
      cnt_in.tag_err = 3'($urandom_range(4));
      cnt_in.chan_err = 3'($urandom_range(4));
      cnt_in.tdc_err = 3'($urandom_range(4));
      cnt_in.gated = 3'($urandom_range(4));
      cnt_in.disarmed = 3'($urandom_range(4));
      cnt_in.marker_err = $urandom();
      cnt_in.marker_disarmed = $urandom();
      cnt_in.overrun = $urandom();
      cnt_in.zoom_guard = 3'($urandom_range(4));
      cnt_in.zoom_out = 3'($urandom_range(4));
      for (int b = 0; b < BANKS; b++) sat_events[b] = 3'($urandom_range(4));
      ref_missing_inc = $urandom();
      ref_double_inc = $urandom();
      drop_inc = $urandom();
      coinc_drop_inc = COINC_DROP_INC_W'($urandom_range(CANDIDATES));
      // mostly idle lanes, and now and then all eight with a full list
      if ($urandom_range(9) == 0) begin
        for (int lane = 0; lane < PROC_LANES; lane++) local_reject_inc[lane] = LOCAL_REJECT_INC_W'(CANDIDATES);
      end else begin
        for (int lane = 0; lane < PROC_LANES; lane++) begin
          local_reject_inc[lane] = $urandom_range(2) == 0
              ? LOCAL_REJECT_INC_W'($urandom_range(CANDIDATES)) : '0;
        end
      end
      if (clear_now) foreach (cnt_model[i]) cnt_model[i] = 0;
      cnt_model[0] += cnt_in.accepted;
      cnt_model[1] += cnt_in.tag_err;
      cnt_model[2] += cnt_in.chan_err;
      cnt_model[3] += cnt_in.tdc_err;
      cnt_model[4] += cnt_in.gated;
      cnt_model[5] += cnt_in.disarmed;
      cnt_model[6] += sat_total;
      cnt_model[7] += cnt_in.marker_err;
      cnt_model[8] += cnt_in.marker_disarmed;
      cnt_model[9] += cnt_in.overrun;
      cnt_model[11] += ref_missing_inc;
      cnt_model[12] += ref_double_inc;
      cnt_model[13] += cnt_in.zoom_guard;
      cnt_model[14] += cnt_in.zoom_out;
      cnt_model[15] += drop_inc;
      cnt_model[16] += coinc_drop_inc;
      cnt_model[17] += reject_total;
      @(negedge clk);
    end
    clear_events();
    drop_inc = 0;
    coinc_drop_inc = 0;
    // the last saturated and rejected increments land one cycle later
    begin
      int sat_total;
      int reject_total;
      sat_total = 0;
      for (int b = 0; b < BANKS; b++) sat_total += sat_events[b];
      cnt_model[6] += sat_total;
      sat_events = '0;
      reject_total = 0;
      for (int lane = 0; lane < PROC_LANES; lane++) reject_total += local_reject_inc[lane];
      cnt_model[17] += reject_total;
      local_reject_inc = '0;
    end
    @(negedge clk);
    for (int i = 0; i < 15; i++) begin
      reg_read('h080 + 4 * i, d);
      check(d == cnt_model[i], $sformatf("counter %0d: %0d, expected %0d", i, d, cnt_model[i]));
    end
    reg_read('h060, d);
    check(d == cnt_model[15], $sformatf("DROP_COUNT %0d, expected %0d", d, cnt_model[15]));
    reg_read('h07C, d);
    check(d == cnt_model[16] && d > 600, $sformatf(
          "CNT_COINC_DROP %0d, expected %0d", d, cnt_model[16]));
    reg_read('h0FC, d);
    check(d == cnt_model[17] && d > 600, $sformatf(
          "CNT_LOCAL_REJECT %0d, expected %0d", d, cnt_model[17]));
    // saturation at the top
    force u_dut.u_count.g_counter[0].value_r = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.u_count.g_counter[0].value_r;
    cnt_in.accepted = 3'd4;
    @(negedge clk);
    cnt_in.accepted = 3'd0;
    // the increment is registered before the add
    @(negedge clk);
    reg_read('h080, d);
    check(d == 32'hFFFF_FFFF, "counter saturates");
    // CNT_COINC_DROP saturates with an increment of eight
    force u_dut.u_count.g_counter[16].value_r = 32'hFFFF_FFF9;
    @(negedge clk);
    release u_dut.u_count.g_counter[16].value_r;
    coinc_drop_inc = COINC_DROP_INC_W'(CANDIDATES);
    @(negedge clk);
    coinc_drop_inc = 0;
    @(negedge clk);
    reg_read('h07C, d);
    check(d == 32'hFFFF_FFFF, $sformatf("CNT_COINC_DROP saturates: %h", d));
    reg_write('h07C, 0);
    check(last_err, "CNT_COINC_DROP is read-only");
    // CNT_LOCAL_REJECT saturates with the largest sum of the lanes
    force u_dut.u_count.g_counter[17].value_r = 32'hFFFF_FFC1;
    @(negedge clk);
    release u_dut.u_count.g_counter[17].value_r;
    for (int lane = 0; lane < PROC_LANES; lane++) local_reject_inc[lane] = LOCAL_REJECT_INC_W'(CANDIDATES);
    @(negedge clk);
    local_reject_inc = '0;
    repeat (2) @(negedge clk);
    reg_read('h0FC, d);
    check(d == 32'hFFFF_FFFF, $sformatf("CNT_LOCAL_REJECT saturates: %h", d));
    reg_write('h0FC, 0);
    check(last_err, "CNT_LOCAL_REJECT is read-only");
    reg_write('h0BC, 0);
    reg_read('h080, d);
    check(d == 32'hFFFF_FFFF, "CNT_CLEAR bit 0 = 0 clears nothing");
    reg_write('h0BC, 1);
    @(negedge clk);
    reg_read('h080, d);
    check(d == 0, "counter cleared");
    reg_read('h07C, d);
    check(d == 0, "CNT_COINC_DROP cleared");
    reg_read('h0FC, d);
    check(d == 0, "CNT_LOCAL_REJECT cleared");
  endtask

  // point contexts and shadow latching
  int points_started;
  int ctx_of_point[$];

  task automatic start_point(input bit pbuf, output int c);
    check(ctx_free, "a context is free to start");
    c = ctx_next;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = pbuf;
    @(negedge clk);
    point_start = 0;
    points_started++;
  endtask

  task automatic test_contexts();
    int c;
    int used[CONTEXTS];
    cfg_t cfg_before;
    logic [31:0] frame;
    // a write whose access cycle is the start cycle belongs to the next point
    reg_write('h010, 32'h0004_0020);
    cfg_before = cfg;
    psel = 1;
    pwrite = 1;
    paddr = 'h010;
    pwdata = 32'h0003_1040;
    @(negedge clk);
    penable = 1;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 1;
    temp_code = 12'h5A5;
    c = ctx_next;
    @(negedge clk);
    point_start = 0;
    psel = 0;
    penable = 0;
    model['h010] = 32'h0003_1040;
    points_started++;
    check(ctx[c].cfg == cfg_before, "write in the start cycle belongs to the next point");
    check(cfg == model_cfg(), "write in the start cycle reaches the shadow");
    check(ctx[c].temp == 12'h5A5 && ctx[c].buf_sel == 1 && ctx[c].flags == 0,
          "context temperature and buffer");
    check(ctx[c].point == 32'(points_started - 1), "point number");
    used[0] = c;
    // a write one cycle earlier belongs to the starting point
    reg_write('h014, 32'h0200_0010);
    temp_code = 12'h123;
    start_point(0, c);
    check(ctx[c].cfg == model_cfg(), "write before the start cycle belongs to the point");
    check(ctx[c].point == 32'(points_started - 1) && ctx[c].temp == 12'h123, "second point");
    used[1] = c;
    start_point(1, c);
    used[2] = c;
    start_point(0, c);
    used[3] = c;
    check(!ctx_free, "pool exhausted after four points");
    check(used[0] == 0 && used[1] == 1 && used[2] == 2 && used[3] == 3, "lowest free first");
    reg_read('h008, frame);
    check(frame == read_expected && frame[11:8] == 4, "contexts in use");
    reg_write('h050, 32'h100);
    // free in another order
    ctx_release = 1;
    release_ctx = 2;
    @(negedge clk);
    ctx_release = 0;
    check(ctx_free && ctx_next == 2, "released context is next");
    ctx_release = 1;
    release_ctx = 0;
    @(negedge clk);
    ctx_release = 0;
    check(ctx_next == 0, "lowest free context");
    ctx_release = 1;
    release_ctx = 1;
    @(negedge clk);
    ctx_release = 1;
    release_ctx = 3;
    @(negedge clk);
    ctx_release = 0;
    check(ctx_free && ctx_next == 0, "all free");
    reg_read('h008, frame);
    check(frame == read_expected && frame[11:8] == 0, "no context in use");
    reg_read('h044, frame);
    check(frame == read_expected && frame[27:16] == 12'h123 && frame[11:0] == temp_code,
          "TEMP_STATUS");
  endtask

  // sweep ordering with a small dma and histogram model
  task automatic test_sweeps();
    int order[$];
    int claimed[$];
    int swept[$];
    int c;
    int busy_left;
    int answer_in;
    int cycles;
    bit fence_pending[BUFFERS];
    int close_queue[$];
    int pbuf;
    pbuf = 0;
    busy_left = 0;
    answer_in = -1;
    // eight points, closing in order, with fences, sweeps and claims
    for (int p = 0; p < 8; p++) begin
      while (!ctx_free) begin
        @(negedge clk);
      end
      start_point(pbuf[0], c);
      order.push_back(c);
      repeat ($urandom_range(2, 20)) @(negedge clk);
      point_close = 1;
      close_ctx   = CTX_W'(c);
      close_flags = 3'($urandom());
      @(negedge clk);
      point_close = 0;
      check(ctx[c].flags == close_flags, "flags stored at close");
      close_flags = '0;
      close_queue.push_back(pbuf);
      pbuf   = 1 - pbuf;
      // run the environment until a context is free again
      cycles = 0;
      while ((!ctx_free || p == 7) && cycles < 3000) begin
        // histogram: fence of the oldest closed point, sweep busy
        fence_done = 0;
        if (close_queue.size() > 0 && $urandom_range(
                30
            ) == 0 && !fence_pending[close_queue[0]]) begin
          fence_done = 1;
          fence_buf = close_queue[0][0];
          fence_pending[close_queue[0]] = 1;
          void'(close_queue.pop_front());
        end
        if (sweep_start) begin
          check(!sweep_busy && busy_left == 0, "sweep started while busy");
          check(fence_pending[sweep_buf], "sweep started before its fence");
          fence_pending[sweep_buf] = 0;
          swept.push_back(sweep_ctx);
          busy_left = 50 + $urandom_range(100);
        end
        if (busy_left > 0) busy_left--;
        sweep_busy  = busy_left > 0;
        // dma: answer claims after a few cycles, free contexts later
        claim_ack   = 0;
        claim_drop  = 0;
        ctx_release = 0;
        if (claim_req && answer_in < 0) begin
          answer_in = $urandom_range(5);
          claimed.push_back(claim_ctx);
        end
        if (answer_in == 0) begin
          if ($urandom_range(1)) claim_ack = 1;
          else claim_drop = 1;
        end
        if (answer_in >= 0) answer_in--;
        if (swept.size() > 0 && $urandom_range(10) == 0) begin
          ctx_release = 1;
          release_ctx = CTX_W'(swept.pop_front());
        end
        @(negedge clk);
        cycles++;
        if (p == 7 && close_queue.size() == 0 && claimed.size() == 8 && model_in_use() == 0) break;
      end
      fence_done  = 0;
      claim_ack   = 0;
      claim_drop  = 0;
      ctx_release = 0;
    end
    fence_done  = 0;
    claim_ack   = 0;
    claim_drop  = 0;
    ctx_release = 0;
    check(claimed.size() == 8, $sformatf("eight claims, saw %0d", claimed.size()));
    foreach (claimed[i])
      if (i < order.size()) check(claimed[i] == order[i], "claims in close order");
  endtask

  task automatic test_factory();
    int c;
    logic [31:0] d;
    int started;
    reg_write('h010, 32'h0004_0010);
    reg_write('h038, 40);
    reg_write('h030, 32'h341);
    reg_read('h030, d);
    check(d == read_expected && d[0], "FACTORY reads 1 while requested");
    started = 0;
    for (int p = 0; p < 5; p++) begin
      bit start_seen;
      point_start = 1;
      point_ctx = ctx_next;
      point_buf = p[0];
      c = ctx_next;
      @(posedge clk);
      start_seen = factory_start;
      @(negedge clk);
      point_start = 0;
      ctx_release = 1;
      release_ctx = CTX_W'(c);
      check(start_seen == (p == 0), "factory start at the first point only");
      case (p)
        0, 1: check(ctx[c].factory && !ctx[c].factory_last, "factory point");
        2: check(ctx[c].factory && ctx[c].factory_last, "last factory point");
        default: check(!ctx[c].factory && !ctx[c].factory_last, "after the run");
      endcase
      @(negedge clk);
      ctx_release = 0;
    end
    reg_read('h030, d);
    check(d == read_expected && !d[0], "FACTORY reads 0 after the run");
    factory_busy = 1;
    reg_read('h030, d);
    check(d == read_expected && d[0], "FACTORY reads 1 while lrp_cal is busy");
    // a request while FACTORY reads 1 is dropped
    reg_write('h030, 32'h341);
    factory_busy = 0;
    reg_read('h030, d);
    check(d == read_expected && !d[0], "request while busy has no effect");
    started_point(0, 0, "no run from a request while busy");
    evt_cal_err = 1;
    @(negedge clk);
    evt_cal_err = 0;
    reg_read('h048, d);
    check(d == read_expected && d[2], "FACTORY_ERR set");
    // a second run, SHOTS changed between its points
    reg_write('h038, 32);
    reg_write('h030, 32'h341);
    reg_read('h048, d);
    check(d == read_expected && d[2], "FACTORY_ERR kept while the run is requested");
    started_point(1, 0, "second run, first point");
    reg_read('h048, d);
    check(d == read_expected && !d[2], "FACTORY_ERR cleared at the run start");
    reg_write('h010, 32'h0004_0008);
    started_point(1, 0, "second run, second point");
    started_point(1, 1, "second run ends when R equals SHOTS");
    reg_read('h030, d);
    check(d == read_expected && !d[0], "FACTORY reads 0 after the second run");
    reg_write('h070, 32'hFFF);
  endtask

  // a run of one point, and a request in the cycle after its start, which must not count
  task automatic test_factory_one_point();
    int c;
    reg_write('h010, 32'h0004_0020);
    reg_write('h038, 16);
    reg_write('h030, 32'h341);
    // the start in cycle t, and a CAL_CTRL write whose access cycle is t + 1
    c = int'(ctx_next);
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    psel = 1;
    pwrite = 1;
    paddr = 'h030;
    pwdata = 32'h341;
    @(posedge clk);
    check(factory_start, "one-point run starts");
    @(negedge clk);
    point_start = 0;
    penable = 1;
    check(factory_reads && pready, "FACTORY reads 1 in the cycle after the start");
    check(ctx[c].factory && ctx[c].factory_last, "the only point is the last of its run");
    @(negedge clk);
    psel = 0;
    penable = 0;
    pwrite = 0;
    // lrp_cal reports busy from the second cycle after the start
    factory_busy = 1;
    repeat (5) @(negedge clk);
    factory_busy = 0;
    ctx_release  = 1;
    release_ctx  = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    check(!factory_reads, "FACTORY reads 0 after the run");
    started_point(0, 0, "a request in the cycle after the start starts no run");
  endtask

  // a request withdrawn before its first point, one withdrawn in the start cycle, and one in a run
  task automatic test_factory_withdraw();
    logic [31:0] d;
    int c;
    reg_write('h010, 32'h0004_0010);
    reg_write('h038, 40);
    reg_write('h030, 32'h341);
    reg_read('h030, d);
    check(d == read_expected && d[0], "FACTORY reads 1 while requested");
    reg_write('h030, 32'h340);
    reg_read('h030, d);
    check(d == read_expected && !d[0], "FACTORY reads 0 after a write of 0 withdraws the request");
    started_point(0, 0, "a withdrawn request starts no run");
    // a write of 0 whose access cycle is the start cycle comes too late
    reg_write('h030, 32'h341);
    c = int'(ctx_next);
    psel = 1;
    pwrite = 1;
    paddr = 'h030;
    pwdata = 32'h340;
    @(negedge clk);
    penable = 1;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    @(posedge clk);
    check(factory_start, "the start in the access cycle of the withdrawal takes the request");
    @(negedge clk);
    psel = 0;
    penable = 0;
    pwrite = 0;
    point_start = 0;
    check(ctx[c].factory && !ctx[c].factory_last, "first point of a run of three");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    // a write of 0 during the run leaves it running
    reg_write('h030, 32'h340);
    reg_read('h030, d);
    check(d == read_expected && d[0], "FACTORY still reads 1 during the run");
    started_point(1, 0, "second point of the run after a write of 0");
    started_point(1, 1, "the run ends as planned");
    reg_read('h030, d);
    check(d == read_expected && !d[0], "FACTORY reads 0 after the run");
    reg_write('h070, 32'hFFF);
  endtask

  // start a point, free its context in the next cycle
  task automatic started_point(input bit factory, input bit factory_last, input string what);
    int c;
    c = int'(ctx_next);
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    @(negedge clk);
    point_start = 0;
    check(ctx[c].factory == factory && ctx[c].factory_last == factory_last, what);
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
  endtask

  task automatic test_table_and_pulses();
    logic [31:0] d;
    reg_write('h0D0, 32'h0001_0123);
    fork
      apb(0, 'h0D4, 0);
      begin
        int waited;
        waited = 0;
        while (tbl_rd_req !== 1'b1 && waited < 50) begin
          @(negedge clk);
          waited++;
        end
        check(tbl_rd_addr == 11'h123 && tbl_rd_shadow, "table read address");
        repeat (7) begin
          @(negedge clk);
          check(!pready, "pready low while the table read is pending");
        end
        tbl_rd_valid = 1;
        tbl_rd_data  = 32'hCAFE_F00D;
        @(negedge clk);
        tbl_rd_valid = 0;
      end
    join
    check(last_rdata == 32'hCAFE_F00D && !last_err, "TBL_DATA read");
    apb(1, 'h0D4, 0);
    check(last_err, "TBL_DATA is read-only");
    // ctrl pulses
    psel   = 1;
    pwrite = 1;
    paddr  = 'h004;
    pwdata = 32'h6;
    @(negedge clk);
    penable = 1;
    @(negedge clk);
    psel = 0;
    penable = 0;
    check(flush_req && err_clear && !arm, "flush and error clear pulses");
    @(negedge clk);
    check(!flush_req && !err_clear, "pulses last one cycle");
    reg_read('h004, d);
    check(d == 0, "CTRL pulse bits read 0");
    flush_refused = 1;
    @(negedge clk);
    flush_refused = 0;
    reg_read('h064, d);
    check(d == read_expected && d[2], "FLUSH_REFUSED sticky");
    flush_done = 1;
    @(negedge clk);
    flush_done = 0;
    reg_read('h064, d);
    check(d == read_expected && !d[2], "FLUSH_REFUSED cleared by an accepted flush");
  endtask

  // Flush requests against contexts and dma answers, cycle by cycle. The testbench answers a
  // request in the next cycle as the dma would, accepting or refusing it at random, and reads
  // DMA_STATUS with random setup cycles, often in the cycle an outcome arrives.
  int flush_outcomes[3];
  int flush_back_to_back;
  int flush_read_on_outcome;

  task automatic test_flush();
    typedef enum int {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } apb_phase_e;
    apb_phase_e phase;
    bit write_now;
    bit request_before;
    bit last_was_write;
    int access_at;
    int cycle;
    int open_ctx;
    int next_buf;
    bit buf_taken[BUFFERS];
    int ctx_buf[CONTEXTS];
    int fence_at[$];
    int fence_of[$];
    int sweep_left;
    int swept_buf;
    int answer_in;
    bit start_now;
    open_ctx = -1;
    next_buf = 0;
    buf_taken = '{default: 0};
    sweep_left = 0;
    swept_buf = 0;
    answer_in = -1;
    phase = APB_IDLE;
    request_before = 0;
    last_was_write = 0;
    access_at = -10;
    idle_inputs();
    init_done = 1;
    for (cycle = 0; cycle < 6000; cycle++) begin
      @(negedge clk);
      synced = $urandom_range(3) != 0;
      // dma answer to the request of the cycle before
      flush_done = request_before && $urandom_range(1);
      flush_refused = request_before && !flush_done;
      if (request_before) flush_outcomes[flush_done?0 : 1]++;
      if (model_flush_held) flush_outcomes[2]++;
      // points start, close, get their fence, claim and sweep, and are released after the claim
      point_start = 0;
      point_close = 0;
      fence_done  = 0;
      ctx_release = 0;
      claim_ack   = 0;
      claim_drop  = 0;
      // quiet spells let every context drain, so that requests also meet an empty pool
      start_now   = (cycle / 300) % 2 == 0 && $urandom_range(7) == 0;
      if (open_ctx < 0 && ctx_free && !buf_taken[next_buf] && start_now) begin
        point_start = 1;
        point_ctx = ctx_next;
        point_buf = next_buf[0];
        open_ctx = int'(ctx_next);
        ctx_buf[open_ctx] = next_buf;
        buf_taken[next_buf] = 1;
        next_buf = 1 - next_buf;
      end else if (open_ctx >= 0 && $urandom_range(9) == 0) begin
        point_close = 1;
        close_ctx   = CTX_W'(open_ctx);
        fence_at.push_back(cycle + $urandom_range(3, 20));
        fence_of.push_back(ctx_buf[open_ctx]);
        open_ctx = -1;
      end
      if (fence_at.size() != 0 && fence_at[0] <= cycle) begin
        fence_done = 1;
        fence_buf  = fence_of[0][0];
        void'(fence_at.pop_front());
        void'(fence_of.pop_front());
      end
      if (sweep_start) begin
        sweep_left = $urandom_range(5, 30);
        swept_buf  = int'(sweep_buf);
      end
      if (sweep_left > 0) begin
        sweep_left--;
        if (sweep_left == 0) buf_taken[swept_buf] = 0;
      end
      sweep_busy = sweep_left > 0;
      if (claim_req && answer_in < 0) answer_in = $urandom_range(4);
      if (answer_in == 0) begin
        if ($urandom_range(1)) claim_ack = 1;
        else claim_drop = 1;
      end
      if (answer_in >= 0) answer_in--;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (model_busy[c] && model_claimed[c] && $urandom_range(7) == 0) begin
          ctx_release = 1;
          release_ctx = CTX_W'(c);
          break;
        end
      end
      // apb: flush writes and DMA_STATUS reads, back to back or with gaps
      case (phase)
        APB_SETUP: begin
          penable = 1;
          check(pready === 1'b1 && !pslverr, "flush test access");
          if (!pwrite) begin
            check(prdata == read_expected, $sformatf(
                  "DMA_STATUS %h, expected %h", prdata, read_expected));
          end else begin
            access_at = cycle;
          end
          phase = APB_ACCESS;
        end
        APB_ACCESS: phase = APB_IDLE;
        default: ;
      endcase
      if (phase == APB_IDLE) begin
        psel = 0;
        penable = 0;
        if ($urandom_range(2) != 0) begin
          write_now = $urandom_range(2) == 0;
          if (last_was_write && cycle - access_at == 2) flush_back_to_back++;
          psel   = 1;
          pwrite = write_now;
          paddr  = write_now ? 'h004 : 'h064;
          pwdata = write_now ? 32'h2 : 32'h0;
          if (!write_now) begin
            read_expected = expected_read('h064);
            if (flush_done || flush_refused || model_flush_held) flush_read_on_outcome++;
          end
          last_was_write = write_now;
          phase = APB_SETUP;
        end
      end
      request_before = flush_req;
    end
    @(negedge clk);
    psel = 0;
    penable = 0;
    flush_done = 0;
    flush_refused = 0;
    point_start = 0;
    // free every context
    for (int c = 0; c < CONTEXTS; c++) begin
      if (model_busy[c]) begin
        ctx_release = 1;
        release_ctx = CTX_W'(c);
        @(negedge clk);
      end
    end
    ctx_release = 0;
    @(negedge clk);
    check(
        flush_outcomes[0] > 20 && flush_outcomes[1] > 20 && flush_outcomes[2] > 20
          && flush_back_to_back > 20 && flush_read_on_outcome > 20,
        $sformatf(
        "flush cases: accepted %0d, refused %0d, refused for contexts %0d, back to back %0d, read on arrival %0d",
        flush_outcomes[0],
        flush_outcomes[1],
        flush_outcomes[2],
        flush_back_to_back,
        flush_read_on_outcome
        ));
  endtask

  // close a point with its fine-shot count, then let its claim and sweep pass and free its context
  task automatic close_swept(input int c, input bit pbuf, input int n_fine, input bit short);
    int waited;
    point_close  = 1;
    close_ctx    = CTX_W'(c);
    close_n_fine = SHOTS_W'(n_fine);
    close_short  = short;
    @(negedge clk);
    point_close  = 0;
    close_n_fine = '0;
    close_short  = 1;
    fence_done   = 1;
    fence_buf    = pbuf;
    @(negedge clk);
    fence_done = 0;
    waited = 0;
    while (!claim_req && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(claim_req && claim_ctx == CTX_W'(c), "claim of the closed point");
    claim_ack = 1;
    @(negedge clk);
    claim_ack = 0;
    check(sweep_start && sweep_ctx == CTX_W'(c), "sweep start of the closed point");
    sweep_busy = 1;
    repeat (3) @(negedge clk);
    sweep_busy  = 0;
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
  endtask

  // ZOOM_CFG: the ENABLE rule, the cross checks with SHOTS, the gate clamp and the context fields
  task automatic test_zoom();
    logic [31:0] d;
    int c;
    cfg_t cfg_before;
    idle_inputs();
    init_done = 1;
    reg_write('h010, 32'h0004_0020);
    reg_write('h04C, 32'h0004_0800);
    // ENABLE changes only while disarmed, idle and with no context in use
    reg_write('h004, 1);
    reg_write('h04C, 32'h0004_0801);
    check(last_err, "ENABLE change refused while ARM is set");
    reg_write('h04C, 32'h0010_0900);
    check(!last_err, "COARSE_SHOTS and MIN_COUNT written while armed");
    reg_write('h004, 0);
    running = 1;
    reg_write('h04C, 32'h0010_0901);
    check(last_err, "ENABLE change refused while ingress runs");
    running = 0;
    start_point(0, c);
    reg_write('h04C, 32'h0010_0901);
    check(last_err, "ENABLE change refused while a context is in use");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    dma_busy = 1;
    reg_write('h04C, 32'h0010_0901);
    check(!last_err, "ENABLE set with the pool empty, DMA_BUSY does not lock it");
    dma_busy = 0;
    reg_read('h04C, d);
    check(d == 32'h0010_0901 && cfg.zoom && cfg.coarse_shots == 9 && cfg.min_count == 16,
          "ZOOM_CFG fields");
    // COARSE_SHOTS against SHOTS both ways
    reg_write('h04C, 32'h0010_0301);
    check(last_err, "COARSE_SHOTS below 4 refused");
    reg_write('h04C, 32'h0010_1101);
    check(last_err, "2 COARSE_SHOTS above SHOTS refused");
    reg_write('h04C, 32'h0010_1001);
    check(!last_err, "2 COARSE_SHOTS equal to SHOTS accepted");
    reg_write('h010, 32'h0004_001F);
    check(last_err, "SHOTS below 2 COARSE_SHOTS refused while ENABLE is set");
    reg_write('h04C, 32'h0010_0401);
    reg_write('h010, 32'h0004_0008);
    check(!last_err, "SHOTS equal to 2 COARSE_SHOTS accepted");
    reg_write('h04C, 32'h0010_0400);
    check(!last_err, "ENABLE cleared");
    reg_write('h04C, 32'h0010_0500);
    check(last_err, "2 COARSE_SHOTS above SHOTS refused with ENABLE clear too");
    reg_write('h04C, 32'h0010_0400);
    reg_write('h010, 32'h0004_0007);
    check(last_err, "SHOTS below 8 refused");
    reg_write('h010, 32'h0004_0008);
    reg_write('h04C, 32'h0004_0800);
    check(last_err, "ENABLE clear: COARSE_SHOTS 8 against SHOTS 8 refused");
    reg_write('h010, 32'h0004_0020);
    reg_write('h04C, 32'h0004_0800);
    check(!last_err, "reset value of ZOOM_CFG written back");
    // gates above 1,023 read back as written and act as 1,023 without zoom
    reg_write('h014, 32'h07FF_05DC);
    check(!last_err, "11-bit gates accepted");
    reg_read('h014, d);
    check(d == 32'h07FF_05DC, "FRAME_GATE reads back 11-bit gates");
    check(cfg.gate_lo == 1023 && cfg.gate_hi == 1023 && !cfg.zoom, "gates clamped without zoom");
    reg_write('h014, 32'h0400_0005);
    check(cfg.gate_lo == 5 && cfg.gate_hi == 1023, "GATE_HI 1,024 acts as 1,023");
    reg_write('h014, 32'h0005_0006);
    check(last_err, "GATE_LO above GATE_HI refused");
    reg_write('h014, 32'h07FF_05DC);
    reg_write('h04C, 32'h0010_0801);
    check(cfg.gate_lo == 1500 && cfg.gate_hi == 2047 && cfg.zoom, "zoom gates unclamped");
    // a zoom point latches its configuration at the start and N_f at the close
    start_point(1, c);
    check(ctx[c].cfg == model_cfg() && ctx[c].cfg.zoom && ctx[c].n_fine == 0, "zoom point start");
    fork
      close_swept(c, 1, 23, 0);
      begin
        repeat (2) @(negedge clk);
        check(ctx[c].n_fine == 23 && !ctx[c].zoom_short, "fine-shot count at the close");
      end
    join
    start_point(0, c);
    fork
      close_swept(c, 0, 0, 1);
      begin
        repeat (2) @(negedge clk);
        check(ctx[c].n_fine == 0 && ctx[c].zoom_short, "ZOOM_SHORT at the close");
      end
    join
    // a write whose access cycle is the start cycle belongs to the next point
    cfg_before = cfg;
    psel = 1;
    pwrite = 1;
    paddr = 'h04C;
    pwdata = 32'h0020_0A01;
    @(negedge clk);
    penable = 1;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 1;
    c = ctx_next;
    @(negedge clk);
    point_start = 0;
    psel = 0;
    penable = 0;
    model['h04C] = 32'h0020_0A01;
    points_started++;
    check(ctx[c].cfg == cfg_before && cfg.coarse_shots == 10 && cfg.min_count == 32,
          "ZOOM_CFG write in the start cycle belongs to the next point");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    // without zoom the close leaves N_f and ZOOM_SHORT at 0
    reg_write('h04C, 32'h0004_0800);
    check(!last_err && !cfg.zoom, "ENABLE cleared with the pool empty");
    start_point(0, c);
    check(ctx[c].cfg.gate_lo == 1023 && ctx[c].cfg.gate_hi == 1023, "point without zoom, gates");
    fork
      close_swept(c, 0, 17, 1);
      begin
        repeat (2) @(negedge clk);
        check(ctx[c].n_fine == 0 && !ctx[c].zoom_short, "point without zoom keeps N_f at 0");
      end
    join
    reg_write('h014, 32'h03FF_0000);
  endtask

  // COINC_CFG as the register map lays it out
  function automatic logic [31:0] coinc_word(input bit enable, input bit action, input int need,
                                             input bit space, input bit prev, input bit diag,
                                             input int window, input int strong_min);
    return {14'(strong_min), 10'(window), diag, prev, space, 3'(need), action, enable};
  endfunction

  // COINC_CFG: NEED checks, read-back and the latch at the point start
  task automatic test_coinc_cfg();
    logic [31:0] d;
    logic [31:0] kept;
    logic [31:0] next;
    bit refused;
    int c;
    cfg_t cfg_before;
    idle_inputs();
    init_done = 1;
    kept = coinc_word(1, 1, 3, 1, 1, 0, 37, 900);
    reg_write('h078, kept);
    check(!last_err, "COINC_CFG written");
    reg_read('h078, d);
    check(d == kept, $sformatf("COINC_CFG reads back %h, expected %h", d, kept));
    check(cfg.coinc.enable && cfg.coinc.action == COINC_DROP && cfg.coinc.need == 3 && cfg.coinc.space
          && cfg.coinc.prev && !cfg.coinc.diag && cfg.coinc.window == 37 && cfg.coinc.strong_min == 900,
          "COINC_CFG fields");
    for (int need = 0; need < 8; need++) begin
      next = coinc_word(0, 0, need, 0, 0, 1, 5, 1);
      reg_write('h078, next);
      refused = last_err;
      check(refused == (need == 0 || need > 5), $sformatf("COINC_CFG with NEED %0d", need));
      reg_read('h078, d);
      check(d == (refused ? kept : next), $sformatf("COINC_CFG after NEED %0d: %h", need, d));
      check(cfg == model_cfg(), $sformatf("configuration after NEED %0d", need));
      if (!refused) begin
        reg_write('h078, kept);
      end
    end
    // a write whose access cycle is the start cycle belongs to the next point
    cfg_before = cfg;
    next = coinc_word(0, 1, 5, 0, 1, 1, 1023, 16383);
    psel = 1;
    pwrite = 1;
    paddr = 'h078;
    pwdata = next;
    @(negedge clk);
    penable = 1;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    c = ctx_next;
    @(negedge clk);
    point_start = 0;
    psel = 0;
    penable = 0;
    model['h078] = next;
    points_started++;
    check(ctx[c].cfg.coinc == cfg_before.coinc, "COINC_CFG write in the start cycle belongs to the next point");
    reg_read('h078, d);
    check(d == next && cfg == model_cfg(), "COINC_CFG write in the start cycle reads back at once");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    // a write in the cycle before the start belongs to the starting point
    next = coinc_word(1, 0, 1, 1, 0, 0, 0, 0);
    reg_write('h078, next);
    start_point(0, c);
    check(ctx[c].cfg.coinc.enable && ctx[c].cfg.coinc.action == COINC_FLAG && ctx[c].cfg.coinc.need == 1
          && ctx[c].cfg.coinc.space && ctx[c].cfg.coinc.window == 0, "COINC_CFG latched by the next point");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    reg_write('h078, COINC_CFG_RESET_VALUE);
    check(cfg.coinc == COINC_CFG_RESET, "COINC_CFG back at its reset value");
  endtask

  // CODE_CFG is not shadowed: the unit sees a write from the cycle after its access cycle
  task automatic test_code_cfg();
    logic [31:0] d;
    logic [31:0] kept;
    logic [31:0] next;
    code_cfg_t previous;
    bit refused;
    int c;
    idle_inputs();
    init_done = 1;
    check(code_cfg == CODE_CFG_RESET, "CODE_CFG output at its reset value");
    kept = 32'hFFA5_F3FF;
    reg_write('h0F8, kept);
    reg_read('h0F8, d);
    check(d == 32'h00A5_0301, $sformatf("CODE_CFG reads back %h", d));
    check(code_cfg.enable && code_cfg.span == 3 && code_cfg.seed == 8'hA5, "CODE_CFG fields");
    kept = d;
    for (int span = 0; span < 8; span++) begin
      next = {8'h00, 8'($urandom()), 5'b0, 3'(span), 7'b0, 1'($urandom())};
      reg_write('h0F8, next);
      refused = last_err;
      check(refused == (span == 0), $sformatf("CODE_CFG with SPAN %0d", span));
      reg_read('h0F8, d);
      check(d == (refused ? kept : next), $sformatf("CODE_CFG after SPAN %0d: %h", span, d));
      check(code_cfg == model_code_cfg(), $sformatf("CODE_CFG output after SPAN %0d", span));
      if (!refused) kept = next;
    end

    // the output changes at the end of the access cycle
    for (int n = 0; n < 20; n++) begin
      previous = code_cfg;
      next = {8'h00, 8'($urandom()), 5'b0, 3'($urandom_range(1, 7)), 7'b0, 1'($urandom())};
      psel = 1;
      pwrite = 1;
      paddr = 'h0F8;
      pwdata = next;
      @(negedge clk);
      penable = 1;
      check(pready && code_cfg == previous, "CODE_CFG output unchanged in the access cycle");
      @(negedge clk);
      psel = 0;
      penable = 0;
      pwrite = 0;
      model['h0F8] = next;
      check(code_cfg == model_code_cfg(), "CODE_CFG output changed in the cycle after the access");
    end

    // a point start neither latches nor blocks it
    start_point(0, c);
    next = 32'h003C_0501;
    reg_write('h0F8, next);
    check(code_cfg == model_code_cfg() && cfg == model_cfg(), "CODE_CFG written with a point open");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;

    // DET_CFG.LOCAL is shadowed: a write in the start cycle belongs to the next point
    reg_write('h020, model['h020] | 32'h0001_0000);
    check(cfg.local_thr, "DET_CFG.LOCAL set");
    start_point(0, c);
    check(ctx[c].cfg.local_thr, "DET_CFG.LOCAL latched by the point");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    next = model['h020] & ~32'h0001_0000;
    psel = 1;
    pwrite = 1;
    paddr = 'h020;
    pwdata = next;
    @(negedge clk);
    penable = 1;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    c = ctx_next;
    @(negedge clk);
    point_start = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    model['h020] = next;
    points_started++;
    check(ctx[c].cfg.local_thr, "DET_CFG.LOCAL write in the start cycle belongs to the next point");
    check(!cfg.local_thr && cfg == model_cfg(), "DET_CFG.LOCAL write in the start cycle reads back at once");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    reg_write('h0F8, CODE_CFG_RESET_VALUE);
    check(code_cfg == CODE_CFG_RESET, "CODE_CFG back at its reset value");
  endtask

  // XYZ_CFG: read-back, and the latch at the point start
  task automatic test_xyz_cfg();
    logic [31:0] d;
    int c;
    cfg_t cfg_before;
    idle_inputs();
    init_done = 1;
    reg_write('h100, 32'hFFFF_FFFF);
    check(!last_err, "XYZ_CFG written");
    reg_read('h100, d);
    check(d == 32'h1 && cfg.xyz, $sformatf("XYZ_CFG reads back %h, expected 1", d));
    reg_write('h100, 32'hFFFF_FFFE);
    reg_read('h100, d);
    check(d == 0 && !cfg.xyz, $sformatf("XYZ_CFG cleared, reads %h", d));
    // a write whose access cycle is the start cycle belongs to the next point
    cfg_before = cfg;
    psel = 1;
    pwrite = 1;
    paddr = 'h100;
    pwdata = 32'h1;
    @(negedge clk);
    penable = 1;
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    c = ctx_next;
    @(negedge clk);
    point_start = 0;
    psel = 0;
    penable = 0;
    model['h100] = 32'h1;
    points_started++;
    check(!ctx[c].cfg.xyz && cfg_before.xyz == 0 && cfg.xyz,
          "XYZ_CFG write in the start cycle belongs to the next point");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    start_point(0, c);
    check(ctx[c].cfg.xyz && ctx[c].cfg == model_cfg(), "XYZ_CFG latched by the next point");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
    reg_write('h100, 0);
    check(!cfg.xyz, "XYZ_CFG back at its reset value");
    // ANGLE_STATUS is read-only
    angle_active_valid = 1;
    angle_shadow_ready = 0;
    angle_swaps = 8'hA7;
    reg_read('h104, d);
    check(d == 32'h0000_A701, $sformatf("ANGLE_STATUS reads %h, expected 0000a701", d));
    reg_write('h104, 32'hFFFF_FFFF);
    check(last_err, "write of ANGLE_STATUS refused");
    angle_active_valid = 0;
    angle_shadow_ready = 1;
    angle_swaps = 8'h00;
    reg_read('h104, d);
    check(d == 32'h0000_0002, $sformatf("ANGLE_STATUS reads %h, expected 00000002", d));
    idle_inputs();
    init_done = 1;
  endtask

  // claim, sweep and release of a closed point
  task automatic drain_point(input int c, input bit pbuf);
    int waited;
    fence_done = 1;
    fence_buf  = pbuf;
    @(negedge clk);
    fence_done = 0;
    waited = 0;
    while (!claim_req && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(claim_req && claim_ctx == CTX_W'(c), "claim of the closed point");
    claim_ack = 1;
    @(negedge clk);
    claim_ack = 0;
    check(sweep_start && sweep_ctx == CTX_W'(c), "sweep start of the closed point");
    sweep_busy = 1;
    repeat (3) @(negedge clk);
    sweep_busy  = 0;
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
  endtask

  // One point with scan angles held in its marker cycles and changed in every other cycle. The
  // start and the guard pulse come one cycle after their marker, the close two cycles after it.
  task automatic scan_point(input int a_start, input int a_guard, input int a_close,
                            input bit has_guard, input int expected, input string what);
    int c;
    bit zoom_point;
    logic [ANGLE_W-1:0] alpha_before;
    zoom_point = cfg.zoom;
    scan_random = 0;
    scan_angle = ANGLE_W'(a_start);
    @(negedge clk);
    scan_angle = ANGLE_W'(a_start ^ 16'h5A5A);
    c = int'(ctx_next);
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    @(negedge clk);
    point_start = 0;
    points_started++;
    scan_angle = ANGLE_W'(a_start ^ 16'h0F0F);
    check(ctx[c].scan_start == ANGLE_W'(a_start), $sformatf(
          "%s: start angle %h, expected %h", what, ctx[c].scan_start, ANGLE_W'(a_start)));
    repeat (2 + $urandom_range(3)) @(negedge clk);
    if (has_guard) begin
      scan_angle = ANGLE_W'(a_guard);
      @(negedge clk);
      scan_angle = ANGLE_W'(a_guard ^ 16'h3C3C);
      guard = 1;
      guard_ctx = CTX_W'(c);
      @(negedge clk);
      guard = 0;
      scan_angle = ANGLE_W'(a_guard ^ 16'h00FF);
      check(ctx[c].scan_start == ANGLE_W'(a_guard), $sformatf(
            "%s: guard angle %h, expected %h", what, ctx[c].scan_start, ANGLE_W'(a_guard)));
      repeat ($urandom_range(3)) @(negedge clk);
    end
    scan_angle = ANGLE_W'(a_close);
    @(negedge clk);
    scan_angle = ANGLE_W'(a_close ^ 16'h6969);
    @(negedge clk);
    scan_angle = ANGLE_W'(a_close ^ 16'h1111);
    point_close = 1;
    close_ctx = CTX_W'(c);
    close_short = zoom_point && !has_guard;
    close_n_fine = (zoom_point && has_guard) ? SHOTS_W'(3) : '0;
    alpha_before = ctx[c].alpha;
    @(negedge clk);
    point_close = 0;
    close_short = 1;
    close_n_fine = '0;
    check(ctx[c].alpha == alpha_before, $sformatf("%s: alpha written early", what));
    @(negedge clk);
    check(ctx[c].alpha == ANGLE_W'(expected), $sformatf(
          "%s: alpha %h, expected %h", what, ctx[c].alpha, ANGLE_W'(expected)));
    if (zoom_point && !has_guard) begin
      check(ctx[c].scan_start == ANGLE_W'(a_close), $sformatf(
            "%s: start angle of a ZOOM_SHORT point %h, expected the close angle %h", what,
            ctx[c].scan_start, ANGLE_W'(a_close)));
    end
    alpha_checks++;
    drain_point(c, 0);
    scan_random = 1;
  endtask

  task automatic test_scan_angle();
    int c;
    idle_inputs();
    init_done = 1;
    // values from the formula of the specification
    scan_point('h0010, 0, 'h0020, 0, 'h0018, "forward");
    scan_point('h0020, 0, 'h0010, 0, 'h0018, "backward");
    scan_point('hFFF0, 0, 'h0010, 0, 'h0000, "wrap forward");
    scan_point('h0010, 0, 'hFFF0, 0, 'h0000, "wrap backward");
    scan_point('h0000, 0, 'h0003, 0, 'h0001, "D = 3");
    scan_point('h0000, 0, 'hFFFD, 0, 'hFFFE, "D = -3");
    scan_point('h1234, 0, 'h1234, 0, 'h1234, "no motion");
    scan_point('h0000, 0, 'h7FFF, 0, 'h3FFF, "D = 2^15 - 1");
    scan_point('h0000, 0, 'h8000, 0, 'hC000, "D = -2^15");
    scan_point('h4000, 0, 'hC001, 0, 'h0000, "D = -2^15 + 1");
    // random points against the model of the testbench
    for (int n = 0; n < 200; n++) begin
      int a;
      int b;
      a = $urandom_range(65535);
      b = n % 3 == 0 ? (a + $urandom_range(2000) - 1000 + 65536) % 65536 : $urandom_range(65535);
      scan_point(a, 0, b, 0, scan_alpha(a, b), "random point");
    end
    // zoom points take the start angle at the guard marker, and a ZOOM_SHORT point at the close
    reg_write('h04C, 32'h0004_0801);
    check(!last_err && cfg.zoom, "ENABLE set for zoom points");
    scan_point('h0100, 'hFFF8, 'h0008, 1, 'h0000, "zoom point, wrap forward");
    scan_point('h0100, 'h2000, 'h2005, 1, 'h2002, "zoom point");
    scan_point('h0100, 0, 'h0300, 0, 'h0300, "ZOOM_SHORT point");
    scan_point('hFF00, 0, 'h8000, 0, 'h8000, "ZOOM_SHORT point, far from the start");
    for (int n = 0; n < 100; n++) begin
      int a;
      int g;
      int b;
      bit has_guard;
      a = $urandom_range(65535);
      g = $urandom_range(65535);
      b = $urandom_range(65535);
      has_guard = $urandom_range(3) != 0;
      scan_point(a, g, b, has_guard, has_guard ? scan_alpha(g, b) : b, "random zoom point");
    end
    reg_write('h04C, 32'h0004_0800);
    check(!last_err && !cfg.zoom, "ENABLE cleared");
    // a reset between the close and the write of alpha leaves the context cleared
    start_point(0, c);
    repeat (3) @(negedge clk);
    point_close = 1;
    close_ctx = CTX_W'(c);
    @(negedge clk);
    point_close = 0;
    rst_n = 0;
    @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    check(ctx[c] == '0 && ctx_free && ctx_next == 0, "reset between the close and alpha");
    model_reset();
    points_started = 0;
    init_done = 1;
    // a reset in the cycle of a close
    start_point(0, c);
    repeat (2) @(negedge clk);
    point_close = 1;
    close_ctx = CTX_W'(c);
    rst_n = 0;
    @(negedge clk);
    point_close = 0;
    rst_n = 1;
    repeat (2) @(negedge clk);
    check(ctx[c] == '0, "reset in the close cycle");
    model_reset();
    points_started = 0;
    init_done = 1;
    check(alpha_checks >= 300, $sformatf("%0d points with a scan angle check", alpha_checks));
  endtask

  // The first-point mark: SYNCED low in the cycle of the starting marker, which is the sync marker.
  task automatic mark_point(input bit synced_at_marker, input bit expect_first, input string what);
    int c;
    synced = synced_at_marker;
    @(negedge clk);
    synced = 1;
    c = int'(ctx_next);
    point_start = 1;
    point_ctx = ctx_next;
    point_buf = 0;
    @(negedge clk);
    point_start = 0;
    points_started++;
    check(ctx[c].run_first == expect_first, $sformatf("%s: run_first %b", what, ctx[c].run_first));
    repeat ($urandom_range(3)) @(negedge clk);
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;
  endtask

  // random ecc events at every negedge while set
  bit ecc_random = 0;
  always @(negedge clk) begin
    if (ecc_random) begin
      for (int q = 0; q < ECC_CLASSES; q++) begin
        ecc_ev[q].ce = $urandom_range(3) == 0 ? ECC_NUM_W'($urandom_range(80)) : '0;
        ecc_ev[q].ue = $urandom_range(5) == 0 ? ECC_NUM_W'($urandom_range(1, 3)) : '0;
        ecc_ev[q].ue_inst = ECC_INST_W'($urandom());
        ecc_ev[q].ue_word = ECC_WORD_W'($urandom());
      end
    end
  end

  // events of one cycle, at the next negedge
  task automatic ecc_event(int cls, int ce, int ue, int inst = 0, int word = 0);
    ecc_ev[cls].ce = ECC_NUM_W'(ce);
    ecc_ev[cls].ue = ECC_NUM_W'(ue);
    ecc_ev[cls].ue_inst = ECC_INST_W'(inst);
    ecc_ev[cls].ue_word = ECC_WORD_W'(word);
  endtask

  task automatic expect_ecc(int addr, logic [31:0] value, string what);
    logic [31:0] d;
    reg_read(addr, d);
    check(d == value && d == read_expected, $sformatf(
          "%s: %h, expected %h (model %h)", what, d, value, read_expected));
  endtask

  task automatic test_ecc();
    logic [31:0] d;
    idle_inputs();
    init_done = 1;

    // configuration and its refused writes
    check(ecc_cfg.table_scrub && ecc_cfg.hist_scrub && ecc_cfg.interval == 6,
          "ECC_CFG output at its reset value");
    reg_write('h108, 32'h0000_0F00);
    check(!ecc_cfg.table_scrub && !ecc_cfg.hist_scrub && ecc_cfg.interval == 15,
          "ECC_CFG output after a write");
    reg_write('h108, 32'h0000_0003);
    check(last_err, "ECC_CFG with INTERVAL 0 refused");
    expect_ecc('h108, 32'h0000_0F00, "ECC_CFG kept after a refused write");
    reg_write('h108, 32'hFFFF_F1FE);
    expect_ecc('h108, 32'h0000_0102, "ECC_CFG fields");
    check(ecc_cfg_matches(), "ECC_CFG output");
    reg_write('h120, 32'h8000_0000);
    check(last_err, "ECC_LOG write refused");

    // counts, status and log of one cycle, seen by a read whose setup cycle is the next
    reg_write('h10C, 32'hFF);
    for (int q = 0; q < ECC_CLASSES; q++) reg_write('h110 + 4 * q, 0);
    @(negedge clk);
    ecc_event(2, 3, 0);
    ecc_event(1, 0, 2, 7, 1071);
    ecc_event(3, 0, 1, 5, 200);
    @(negedge clk);
    ecc_ev = '0;
    expect_ecc('h10C, 32'h0000_0098, "ECC_STATUS after one cycle");
    expect_ecc('h118, 32'h0000_0003, "ECC_COUNT_COEF after one cycle");
    expect_ecc('h114, 32'h0002_0000, "ECC_COUNT_TABLE after one cycle");
    expect_ecc('h11C, 32'h0001_0000, "ECC_COUNT_DUMP after one cycle");
    expect_ecc('h110, 32'h0000_0000, "ECC_COUNT_HIST untouched");
    expect_ecc('h120, 32'h8107_042F, "ECC_LOG takes the lowest class");
    check(u_dut.int_status_r[IRQ_ECC_CE] && u_dut.int_status_r[IRQ_ECC_UE], "ECC interrupt bits");

    // a class whose UE bit is set does not load the log, a clear one does
    @(negedge clk);
    ecc_event(1, 0, 1, 1, 1);
    ecc_event(2, 0, 1, 66, 63);
    @(negedge clk);
    ecc_ev = '0;
    expect_ecc('h120, 32'h8242_003F, "ECC_LOG from COEF while TABLE is flagged");
    @(negedge clk);
    ecc_event(3, 0, 1, 9, 9);
    @(negedge clk);
    ecc_ev = '0;
    expect_ecc('h120, 32'h8242_003F, "ECC_LOG kept while DUMP is flagged");
    reg_write('h10C, 32'h0000_0080);
    expect_ecc('h10C, 32'h0000_0038, "ECC_STATUS after clearing DUMP UE");
    expect_ecc('h120, 32'h8242_003F, "ECC_LOG kept by a status clear");
    @(negedge clk);
    ecc_event(0, 0, 2, 79, 2047);
    ecc_event(3, 0, 1, 4, 3);
    @(negedge clk);
    ecc_ev = '0;
    expect_ecc('h120, 32'h804F_07FF, "ECC_LOG from HIST before DUMP");

    // a clear by write keeps the increment of its access cycle, and a W1C loses to an event
    psel   = 1;
    pwrite = 1;
    paddr  = 'h118;
    pwdata = 32'hFFFF_FFFF;
    @(negedge clk);
    penable = 1;
    ecc_event(2, 5, 1);
    @(negedge clk);
    ecc_ev = '0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    expect_ecc('h118, 32'h0001_0005, "ECC_COUNT_COEF cleared with the increment kept");
    psel   = 1;
    pwrite = 1;
    paddr  = 'h10C;
    pwdata = 32'hFF;
    @(negedge clk);
    penable = 1;
    ecc_event(0, 1, 0);
    @(negedge clk);
    ecc_ev = '0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    expect_ecc('h10C, 32'h0000_0001, "ECC_STATUS set wins over the clear");

    // saturation at 16 bits
    reg_write('h114, 0);
    @(negedge clk);
    repeat (530) begin
      ecc_event(1, 127, 126);
      @(negedge clk);
    end
    ecc_ev = '0;
    expect_ecc('h114, 32'hFFFF_FFFF, "ECC_COUNT_TABLE saturated");
    reg_write('h114, 32'h1234_5678);
    expect_ecc('h114, 32'h0000_0000, "ECC_COUNT_TABLE cleared");

    // random events against the model, with clears, reads and writes between them
    ecc_random = 1;
    for (int n = 0; n < 400; n++) begin
      int a;
      a = 'h108 + 4 * $urandom_range(7);
      if ($urandom_range(2) == 0) begin
        reg_write(a, $urandom_range(1) ? $urandom() : 32'(1) << $urandom_range(7));
      end
      reg_read(a, d);
      check(d == read_expected, $sformatf(
            "random events: %h reads %h, expected %h", a, d, read_expected));
    end
    ecc_random = 0;
    ecc_ev = '0;
    @(negedge clk);
    for (int q = 0; q < ECC_CLASSES; q++) begin
      reg_read('h110 + 4 * q, d);
      check(d == read_expected, $sformatf("count %0d after random events", q));
    end
    reg_write('h124, 0);

    // injection: arming, the mask, refused writes and the report of the class
    for (int n = 0; n < 60; n++) begin
      logic [1:0] cls;
      int bit_index;
      bit double;
      logic [ECC_CODE_MAX-1:0] mask;
      cls = 2'($urandom_range(3));
      double = $urandom_range(1);
      bit_index = $urandom_range(code_bits(cls) - 1 - int'(double));
      reg_write('h124, {22'b0, 6'(bit_index), cls, double, 1'b1});
      check(!last_err, "legal arming accepted");
      mask = ECC_CODE_MAX'(1) << bit_index;
      if (double) mask |= ECC_CODE_MAX'(1) << (bit_index + 1);
      check(ecc_inj.arm && ecc_inj.cls == cls && ecc_inj.mask == mask, $sformatf(
            "ecc_inj for class %0d bit %0d double %0b", cls, bit_index, double));
      expect_ecc('h124, {22'b0, 6'(bit_index), cls, double, 1'b1}, "ECC_INJECT armed");
      // a report of another class is not this one
      @(negedge clk);
      ecc_inj_done[cls+1'b1] = '{done: 1'b1, inst: 7'd3, word: 11'd3};
      @(negedge clk);
      ecc_inj_done = '0;
      check(ecc_inj.arm, "armed after a report of another class");
      // the report of the class, read in the next cycle
      ecc_inj_done[cls] = '{done: 1'b1, inst: ECC_INST_W'(n), word: ECC_WORD_W'(17 * n)};
      @(negedge clk);
      ecc_inj_done = '0;
      expect_ecc('h124, {3'b0, 11'(17 * n), 7'(n), 1'b1, 6'(bit_index), cls, double, 1'b0},
                 "ECC_INJECT after the report");
      check(!ecc_inj.arm, "ecc_inj disarmed by the report");
      // refused: past the code word, and a double error at its last bit
      reg_write('h124, {22'b0, 6'(code_bits(cls)), cls, 1'b0, 1'b1});
      check(last_err, "arming past the code word refused");
      reg_write('h124, {22'b0, 6'(code_bits(cls) - 1), cls, 1'b1, 1'b1});
      check(last_err, "double arming at the last bit refused");
      expect_ecc('h124, {3'b0, 11'(17 * n), 7'(n), 1'b1, 6'(bit_index), cls, double, 1'b0},
                 "ECC_INJECT kept by refused writes");
      // withdrawal keeps the report, and any BIT is accepted with ARM = 0
      reg_write('h124, {22'b0, 6'h3F, cls, 1'b1, 1'b0});
      check(!last_err && !ecc_inj.arm, "withdrawal accepted");
      expect_ecc('h124, {3'b0, 11'(17 * n), 7'(n), 1'b1, 6'h3F, cls, 1'b1, 1'b0},
                 "ECC_INJECT after a withdrawal");
    end
    reg_write('h124, 32'h0000_0001);
    expect_ecc('h124, 32'h0000_0001, "an arming clears the report");
    reg_write('h124, 0);
    do_reset();
    expect_ecc('h124, 0, "ECC_INJECT after reset");
    expect_ecc('h120, 0, "ECC_LOG after reset");
    init_done = 1;
  endtask

  task automatic write_counted(input int addr, input logic [31:0] data, input int strobes, input string what);
    int seen;
    seen = ring_writes;
    reg_write(addr, data);
    check(ring_writes - seen == strobes, $sformatf(
          "%s: ring strobe high for %0d cycles, expected %0d", what, ring_writes - seen, strobes));
  endtask

  task automatic test_ring_write();
    int c;
    int seen;
    logic [31:0] d;
    idle_inputs();
    init_done = 1;
    reg_write('h004, 0);

    // accepted, also with the value held
    write_counted('h050, 32'h0004_0000, 1, "DMA_BASE");
    write_counted('h054, 32'h0000_0020, 1, "DMA_SIZE");
    write_counted('h050, 32'h0004_0000, 1, "DMA_BASE with its own value");
    write_counted('h054, 32'h0000_0020, 1, "DMA_SIZE with its own value");
    write_counted('h054, 32'h0000_0000, 1, "DMA_SIZE of 0");
    write_counted('h054, 32'h0000_0008, 1, "DMA_SIZE of 8");

    // refused
    write_counted('h054, 32'h0000_0001, 0, "DMA_SIZE of 1");
    dma_busy = 1;
    write_counted('h050, 32'h0005_0000, 0, "DMA_BASE while the DMA is busy");
    write_counted('h054, 32'h0000_0010, 0, "DMA_SIZE while the DMA is busy");
    dma_busy = 0;
    running = 1;
    write_counted('h050, 32'h0005_0000, 0, "DMA_BASE while running");
    write_counted('h054, 32'h0000_0010, 0, "DMA_SIZE while running");
    running = 0;
    reg_write('h004, 1);
    write_counted('h050, 32'h0005_0000, 0, "DMA_BASE while armed");
    write_counted('h054, 32'h0000_0010, 0, "DMA_SIZE while armed");
    reg_write('h004, 0);
    start_point(0, c);
    write_counted('h050, 32'h0005_0000, 0, "DMA_BASE with a context in use");
    write_counted('h054, 32'h0000_0010, 0, "DMA_SIZE with a context in use");
    ctx_release = 1;
    release_ctx = CTX_W'(c);
    @(negedge clk);
    ctx_release = 0;

    // other registers, and reads
    write_counted('h058, 32'h0000_0003, 0, "DESC_HEAD");
    write_counted('h074, 32'h0000_0155, 0, "INT_ENABLE");
    write_counted('h004, 32'h0000_0000, 0, "CTRL");
    write_counted('h05C, 32'h0000_0001, 0, "DESC_TAIL");
    seen = ring_writes;
    reg_read('h050, d);
    check(d == read_expected, "DMA_BASE read back");
    reg_read('h054, d);
    check(d == read_expected, "DMA_SIZE read back");
    check(ring_writes == seen, "no ring strobe for reads");

    // the lock is taken in the setup cycle, so DMA_BUSY in the access cycle alone does not count
    dma_busy = 1;
    fork
      write_counted('h054, 32'h0000_0010, 0, "DMA_SIZE with DMA_BUSY falling in the access cycle");
      begin
        @(negedge clk);
        dma_busy = 0;
      end
    join
    fork
      write_counted('h050, 32'h0006_0000, 1, "DMA_BASE with DMA_BUSY rising in the access cycle");
      begin
        @(negedge clk);
        dma_busy = 1;
      end
    join
    dma_busy = 0;
    reg_read('h050, d);
    check(d == 32'h0006_0000 && d == read_expected, "DMA_BASE taken with DMA_BUSY rising in the access cycle");
    reg_read('h054, d);
    check(d == 32'h0000_0008 && d == read_expected, "DMA_SIZE kept with DMA_BUSY falling in the access cycle");
  endtask

  task automatic test_first_point();
    idle_inputs();
    init_done = 1;
    mark_point(0, 1, "first point after arming");
    mark_point(1, 0, "second point of the run");
    mark_point(1, 0, "third point of the run");
    // disarmed and rearmed: SYNCED low until the next sync marker
    synced = 0;
    repeat (5) @(negedge clk);
    mark_point(0, 1, "first point after rearming");
    mark_point(1, 0, "second point after rearming");
    // the first point after a reset
    do_reset();
    init_done = 1;
    mark_point(0, 1, "first point after a reset");
    mark_point(1, 0, "second point after a reset");
    idle_inputs();
    init_done = 1;
  endtask

  initial begin
    checks = 0;
    errors = 0;
    points_started = 0;
    alpha_checks = 0;
    ring_write_ok = 0;
    ring_writes = 0;
    build_map();
    test_temp_reset();
    test_reset_values();
    test_address_space();
    test_read_write();
    test_status_inputs();
    test_interrupts();
    do_reset();
    init_done = 1;
    points_started = 0;
    test_counters();
    test_contexts();
    test_sweeps();
    test_factory();
    test_factory_one_point();
    test_factory_withdraw();
    test_table_and_pulses();
    test_zoom();
    test_coinc_cfg();
    test_code_cfg();
    test_xyz_cfg();
    test_scan_angle();
    test_first_point();
    test_ecc();
    test_flush();
    test_ring_write();
    check(starts_first > 20 && starts_later > 20, $sformatf(
          "point starts with the first-point mark %0d, without %0d", starts_first, starts_later));
    if (errors == 0 && checks > 0) begin
      $display("tb_lrp_regs: %0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("tb_lrp_regs: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: no verdict after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
