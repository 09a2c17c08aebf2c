package lrp_model_pkg;
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;
  import lrp_xyz_model_pkg::*;
  import lrp_upset_pkg::*;

  // ID as the register map gives it, so a wrong value in the design's package is caught
  localparam bit [31:0] SPEC_ID = 32'h4c52_0150;
  // cycles allowed between the last beat of an angle image and the shadow turning ready, for the rule that a
  // point closed that much later finds the image (or a later one) active
  localparam int ANGLE_DONE_SLACK = 128;
  localparam bit [31:0] COINC_CFG_RESET_VALUE = 32'h0000_1028;
  localparam bit [31:0] CODE_CFG_RESET_VALUE = 32'h0000_0700;
  localparam bit [31:0] ECC_CFG_RESET_VALUE = 32'h0000_0603;
  // code word bits per class: HIST, TABLE, COEF, DUMP
  localparam int ECC_CODE_BITS[ECC_CLASSES] = '{31, 39, 27, 31};

  `include "lrp_code_model.svh"

  // point states at the memory side
  typedef enum int {
    PT_OPEN,
    PT_CLAIMED,
    PT_DROPPED,
    PT_ERRORED,
    PT_DONE
  } pt_state_e;

  class dv_echo;
    // time bin, and the buffer bin it was found at (the same outside zoom points)
    int pos;
    int bin;
    longint f;
    longint s0;
    longint s1x2;
    bit dropped;
    int time16;
    int sig;
    int width;
    int range16;
    // rank among the candidates of the channel, 0 for the largest f
    int rank;
    int support;
    bit pass;
    bit removed;
    // threshold the entry was tested against, T or its local threshold
    longint thr;
  endclass

  class dv_point;
    int num;
    dv_cfg_t cfg;
    int temp;
    lrp_table tbl;
    bit tbl_unknown;
    bit factory;
    bit factory_last;
    longint start_cycle;
    longint close_cycle;
    bit tag_err;
    bit marker_err;
    bit event_err;
    int shots_seen;

    bit [9:0] h[66][1024];
    bit [14:0] r[66][1024];
    int unsigned sat_events[66];
    int unsigned acc_events[66];
    int unsigned accepted;
    int unsigned saturated;
    bit [63:0] stuck;
    bit [63:0] stuck_map;
    int ref_missing;
    int ref_double;

    // zoom point, with the coarse fold bin at 0 and coarse bin k at k + 1
    bit zoom;
    int phase;
    longint coarse_cycle;
    int guard_shot;
    int n_fine;
    bit zoom_short;
    bit picked;
    bit [9:0] coarse_h[64][65];
    bit [15:0] mask[64];
    bit [63:0] coarse_sat;
    bit [63:0] coarse_stuck;
    int unsigned guard_events;
    int unsigned out_events;
    int dump_writes;

    // per-shot reference monitor
    int ref_shot_n[2];
    int ref_shot_min[2];
    int ref_shot_max[2];

    // results
    bit ref_lost;
    bit have_ref[2];
    int ref_time[2];
    int t_ref;
    int t_use;
    int t_nom;
    bit drift;
    longint nom4[2];
    bit temp_clamped;
    byte unsigned rec[64][64];
    // the ECHOES best-ranked candidates (the selection with the filter off), every candidate, and the echoes
    // reported, each in ascending bin order
    dv_echo echoes[64][$];
    dv_echo cands[64][$];
    dv_echo reported[64][$];
    longint bsum[64];
    bit no_block[64];
    bit sat[64];
    bit floor_hit[64];
    bit pileup_sat[64];

    // coincidence filter: the first-point mark, whether the point had a previous point, and its removed candidates
    bit run_first;
    bit has_prev;
    int coinc_removed;

    // local threshold, latched from DET_CFG.LOCAL at the start, and the entries it rejected
    bit local_thr;
    int local_rejects;

    // memory side
    pt_state_e state = PT_OPEN;
    int desc_idx;
    bit [31:0] buf_addr;
    longint last_rec_cycle;
    int rec_writes[64];
    // records whose address was issued at the ports
    int rec_issued;
    // abort by a halt seen at the ports, with the cycle from which its context is known to be free (-1 while
    // that is not known) and whether the DMA may still hold its histogram data
    longint aborted_at = -1;
    longint ctx_free_at = -1;
    bit hist_open;

    // scan angle samples and alpha, the first record address taken at the ports, the halves written of each
    // long record, and the angle image the scoreboard found in the records (-1 under NO_ANGLE, -2 unknown)
    bit [15:0] scan_start;
    bit [15:0] scan_close;
    bit [15:0] alpha;
    longint first_rec_cycle = -1;
    int rec_halves[64][2];
    int angle_index = -2;
    bit [7:0] angle_swaps;

    // memory protection: channels marked in this point, receive channels with an uncorrectable snapshot word, an
    // uncorrectable snapshot word of rows 64 and 65 or the walk, an all-channel ECC point, and the record flags
    bit [65:0] ecc_marked;
    bit [63:0] ecc_cal;
    bit ecc_cal_all;
    bit ecc_all;
    bit [63:0] hist_ecc;
    bit [63:0] cal_ecc;

    function new(int num);
      this.num = num;
      foreach (h[ch, b]) begin
        h[ch][b] = 0;
        r[ch][b] = 0;
      end
      foreach (sat_events[ch]) begin
        sat_events[ch] = 0;
        acc_events[ch] = 0;
      end
      foreach (rec_writes[ch]) rec_writes[ch] = 0;
      foreach (rec_halves[ch, k]) rec_halves[ch][k] = 0;
      foreach (coarse_h[ch, b]) coarse_h[ch][b] = 0;
      foreach (mask[ch]) mask[ch] = 0;
      coarse_sat = 0;
      coarse_stuck = 0;
      phase = 0;
      coarse_cycle = -1;
      guard_shot = -1;
      n_fine = 0;
      zoom_short = 0;
      picked = 0;
      guard_events = 0;
      out_events = 0;
      dump_writes = 0;
      rec_issued = 0;
      accepted = 0;
      saturated = 0;
      ref_missing = 0;
      ref_double = 0;
      shots_seen = 0;
      run_first = 0;
      has_prev = 0;
      coinc_removed = 0;
      ref_shot_reset();
    endfunction

    function void ref_shot_reset();
      for (int i = 0; i < 2; i++) begin
        ref_shot_n[i] = 0;
        ref_shot_min[i] = 1024;
        ref_shot_max[i] = -1;
      end
    endfunction
  endclass

  // expected descriptor write-back
  class dv_wb;
    bit [31:0] addr;
    bit [31:0] w[4];
    bit check_point_field;
    dv_point pt;
    bit is_table;
    bit is_angle;
    // address seen at the ports, so a halt no longer stops it
    bit issued;
  endclass

  // an ANGLE descriptor from its execution in the model to its reads at the ports
  class dv_angle_load;
    bit [31:0] desc;
    bit [31:0] image_addr;
    bit ok;
    bit started;
  endclass

  typedef struct {
    lrp_table tbl;
    int word;
    longint cycle;
  } ecc_table_ue_t;

  class lrp_model;
    tb_memory mem;

    // register file
    bit [31:0] regs[bit [11:0]];
    bit [IRQ_W-1:0] int_must;
    bit [IRQ_W-1:0] int_may;
    bit [5:0] health_must;
    bit [5:0] health_may;

    // framing
    bit armed;
    bit synced;
    bit [7:0] open_tag;
    dv_point cur;
    int next_num;
    int temp_now;
    longint now;

    // counters, in register order from 0x080
    longint unsigned cnt[15];
    longint unsigned drop_count;
    longint unsigned coinc_drops;
    longint unsigned local_rejects;
    // the point processed last, whose lists the next point reads
    dv_point coinc_last;

    // Uncorrectable words that a test plants: the channels marked in a point, by point number, set before the
    // point closes, and the table words, each with the table it was planted in and the cycle. A table word stays
    // uncorrectable in its copy until a load rewrites the copy, which gives the model a new table.
    bit [65:0] ecc_hist_plan[int];
    ecc_table_ue_t ecc_table_ue[$];

    // ring
    int tail;
    bit halted;
    bit flush_refused;
    bit [31:0] err_addr;
    bit err_addr_valid;
    dv_wb wb_q[$];
    dv_point points[$];
    dv_point claim_q[$];
    // A descriptor read ahead of its claim keeps DMA_BUSY high, and with it the lock of DMA_BASE and DMA_SIZE,
    // over cycles the model does not time. From the DESC_HEAD write that leaves a descriptor at the tail until two
    // cycles after the R beat of the next descriptor read, such a write may be refused as well as taken.
    bit read_ahead_open;
    longint read_ahead_end;

    // table
    lrp_table active;
    lrp_table shadow;
    bit shadow_ready;
    bit tbl_unknown;
    bit table_loading;
    bit [31:0] table_bufs[$];
    bit [31:0] table_descs[$];
    bit [31:0] table_desc_bufs[$];

    // angle table
    // Loads are seen at the ports: a start at the read of the descriptor (also of one that fails its checks),
    // an image when the last beat of a good load has been read. The images are kept in load order with the
    // cycle of their last beat and the start that made them. The swap is not visible, so the scoreboard finds
    // the image of each point in its records and keeps the last one identified, with its unwrapped SWAPS, and
    // the lowest image a later point may still use (-1 while NO_ANGLE is allowed).
    bit [15:0] scan_now;
    dv_angle_load angle_pending[$];
    longint angle_start_cycle[$];
    // descriptor of each start, and the address cycle of its write-back (-1 until seen), by which the start
    // had surely happened
    bit [31:0] angle_start_desc[$];
    longint angle_start_by[$];
    lrp_angle_table angle_images[$];
    longint angle_done_cycle[$];
    int angle_image_start[$];
    int angle_known = -1;
    longint angle_known_swaps = 0;
    int angle_floor = -1;

    // scenario counts, for tests that must reach a case
    int unsigned stat[string];

    // drift filter, with the table its last update used, which stands for the table epoch because every swap and
    // every written factory group makes a new active table object
    bit track_valid;
    longint track_f;
    lrp_table track_tbl;
    string unmodeled = "";
    localparam int CNT_ACCEPTED = 0;
    localparam int CNT_TAG_ERR = 1;
    localparam int CNT_CHAN_ERR = 2;
    localparam int CNT_TDC_ERR = 3;
    localparam int CNT_GATED = 4;
    localparam int CNT_DISARMED = 5;
    localparam int CNT_SATURATED = 6;
    localparam int CNT_MARKER_ERR = 7;
    localparam int CNT_MARKER_DISARMED = 8;
    localparam int CNT_OVERRUN = 9;
    localparam int CNT_POINTS = 10;
    localparam int CNT_REF_MISSING = 11;
    localparam int CNT_REF_DOUBLE = 12;
    localparam int CNT_ZOOM_GUARD = 13;
    localparam int CNT_ZOOM_OUT = 14;

    // zoom phases, and the cycles after the coarse marker within which the pick still runs
    localparam int PHASE_COARSE = 0;
    localparam int PHASE_PICK = 1;
    localparam int PHASE_FINE = 2;
    localparam int PICK_RUNS_CYCLES = 520;

    // map of the buffer bins of the channel being processed
    int tbin_of[1024];
    int run_of[1024];
    bit fold_of[1024];
    bit vbin[1024];
    // ARM(t) is 1 from this cycle on, after a rising write
    longint arm_rise_cycle = -1;
    bit arm_pending;
    // temperature codes of this cycle and the one before, and of the last started point
    int temp_hist[2];
    int last_start_temp;
    bit flush_pending;
    int wb_b_pending;
    // cycles from which the contexts of write-backs answered by B are free again
    longint wb_free_at[$];
    int health_chan;
    int stuck_chan;
    int stuck_n[64];
    bit [31:0] err_lo[$];
    bit [31:0] err_hi[$];
    dv_point err_points[$];
    int unsigned cw[1024];
    int unsigned cfw[1024];
    bit floor_bin[1024];
    bit any_floor;
    bit any_csat;
    localparam int LOG_OUT_FRAC = 16;
    localparam int LOG_OUT_W = 20;
    localparam longint CF_MAX = (1 << CF_W) - 1;
    int unsigned log_b[65];
    bit fact_req;
    bit fact_assign;
    bit fact_busy;
    bit fact_first;
    longint fact_left;
    int fact_k;
    bit fact_k_changed;
    int fact_n;
    longint fact_sum[66];
    int fact_cnt[66];
    bit [65:0] fact_fail;
    bit fact_pending;
    bit fact_err;
    int fact_offset[66];
    longint fact_done_cycle = -1;
    // a test that knows the end cycle of a run sets it here, otherwise the end is seen by the interrupt
    longint fact_end_at = -1;

    // AXI port view, attached by a test
    // With it the model sees error responses and halts by itself, keeps every claimed point open to an error
    // response and knows the writes in flight. Without it an error range pushed into err_lo fails the point at
    // its claim.
    virtual lrp_tb_if vif;
    bit [31:0] aw_open[$];
    bit [31:0] ar_open[$];
    bit writes_in_flight;
    longint halt_at = -1;
    bit [31:0] halt_addr;
    dv_point aborted[$];
    // outcome of the latest flush request: 1 refused, 0 accepted, -1 open until flush_resolve()
    int flush_verdict = 0;
    longint flush_cycle = -1;
    bit flush_open;

    function void note(string name);
      if (stat.exists(name)) stat[name]++;
      else stat[name] = 1;
    endfunction

    function int unsigned seen(string name);
      return stat.exists(name) ? stat[name] : 0;
    endfunction

    // drift filter

    // test knobs


    function new(tb_memory mem);
      this.mem = mem;
      log_table();
      reset();
    endfunction

    function void reset();
      regs.delete();
      regs[REG_CTRL] = 0;
      regs[REG_FRAME_CFG] = 32'h0004_0020;
      regs[REG_FRAME_GATE] = 32'h03ff_0000;
      regs[REG_DET_TAPS0] = 32'h0100_0000;
      regs[REG_DET_TAPS1] = 0;
      regs[REG_DET_CFG] = 32'h0000_2250;
      regs[REG_REF_WIN] = 32'h03ff_0000;
      regs[REG_REF_CFG] = 4;
      regs[REG_PILEUP_CFG] = 1;
      regs[REG_CAL_CTRL] = 32'h0000_0340;
      regs[REG_CAL_TARGET] = 0;
      regs[REG_CAL_SHOTS] = 4096;
      regs[REG_TRACK_CFG] = 32'h0000_0100;
      regs[REG_TEMP_CFG] = 32'h0008_0000;
      regs[REG_ZOOM_CFG] = 32'h0004_0800;
      regs[REG_DMA_BASE] = 0;
      regs[REG_DMA_SIZE] = 0;
      regs[REG_DESC_HEAD] = 0;
      regs[REG_INT_ENABLE] = 0;
      regs[REG_HEALTH_CFG] = 32'h0000_ffff;
      regs[REG_HEALTH_SAT] = 32'h0000_ffff;
      regs[REG_HEALTH_STUCK] = 32'h0008_0004;
      regs[REG_TBL_ADDR] = 0;
      regs[REG_COINC_CFG] = COINC_CFG_RESET_VALUE;
      regs[REG_CODE_CFG] = CODE_CFG_RESET_VALUE;
      regs[REG_XYZ_CFG] = 0;
      regs[REG_ECC_CFG] = ECC_CFG_RESET_VALUE;
      regs[REG_ECC_INJECT] = 0;
      upset.reset_regs();
      int_must = 0;
      int_may = 0;
      health_must = 0;
      health_may = 0;
      health_chan = 0;
      stuck_chan = 0;
      foreach (stuck_n[ch]) stuck_n[ch] = 0;
      armed = 0;
      arm_rise_cycle = -1;
      temp_hist = '{0, 0};
      last_start_temp = 0;
      arm_pending = 0;
      flush_pending = 0;
      wb_b_pending = 0;
      wb_free_at.delete();
      synced = 0;
      cur = null;
      track_valid = 0;
      track_f = 0;
      track_tbl = null;
      next_num = 0;
      foreach (cnt[i]) cnt[i] = 0;
      drop_count = 0;
      coinc_drops = 0;
      local_rejects = 0;
      coinc_last = null;
      ecc_hist_plan.delete();
      ecc_table_ue.delete();
      tail = 0;
      halted = 0;
      read_ahead_open = 0;
      read_ahead_end = -1;
      flush_refused = 0;
      err_addr = 0;
      err_addr_valid = 0;
      wb_q.delete();
      points.delete();
      claim_q.delete();
      active = null;
      shadow = null;
      shadow_ready = 0;
      tbl_unknown = 0;
      table_loading = 0;
      err_points.delete();
      fact_req = 0;
      fact_assign = 0;
      fact_busy = 0;
      fact_pending = 0;
      fact_err = 0;
      fact_fail = 0;
      table_bufs.delete();
      table_descs.delete();
      table_desc_bufs.delete();
      scan_now = 0;
      angle_pending.delete();
      angle_start_cycle.delete();
      angle_start_desc.delete();
      angle_start_by.delete();
      angle_images.delete();
      angle_done_cycle.delete();
      angle_image_start.delete();
      angle_known = -1;
      angle_known_swaps = 0;
      angle_floor = -1;
      aw_open.delete();
      ar_open.delete();
      writes_in_flight = 0;
      halt_at = -1;
      aborted.delete();
      flush_verdict = 0;
      flush_cycle = -1;
      flush_open = 0;
    endfunction

    // registers

    function bit is_defined(bit [11:0] a);
      case (a)
        REG_ID, REG_CTRL, REG_STATUS, REG_FRAME_CFG, REG_FRAME_GATE, REG_DET_TAPS0, REG_DET_TAPS1,
        REG_DET_CFG, REG_REF_WIN, REG_REF_CFG, REG_PILEUP_CFG, REG_CAL_CTRL, REG_CAL_TARGET,
        REG_CAL_SHOTS, REG_TRACK_CFG, REG_TEMP_CFG, REG_TEMP_STATUS, REG_CAL_STATUS, REG_ZOOM_CFG,
        REG_DMA_BASE, REG_DMA_SIZE, REG_DESC_HEAD, REG_DESC_TAIL, REG_DROP_COUNT, REG_DMA_STATUS, REG_DMA_ERR_ADDR,
        REG_INT_STATUS, REG_INT_ENABLE, REG_CNT_CLEAR, REG_HEALTH_CFG, REG_HEALTH_SAT,
        REG_HEALTH_STATUS, REG_HEALTH_CHAN, REG_TBL_ADDR, REG_TBL_DATA, REG_CAL_FAIL0,
        REG_CAL_FAIL1, REG_CAL_FAIL2, REG_HEALTH_STUCK, REG_STUCK_MAP0, REG_STUCK_MAP1, REG_COINC_CFG,
        REG_CNT_COINC_DROP, REG_CODE_CFG, REG_CNT_LOCAL_REJECT, REG_XYZ_CFG, REG_ANGLE_STATUS,
        REG_ECC_CFG, REG_ECC_STATUS, REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE, REG_ECC_COUNT_COEF,
        REG_ECC_COUNT_DUMP, REG_ECC_LOG, REG_ECC_INJECT:
        return 1;
        default: return (a >= REG_CNT_ACCEPTED && a <= REG_CNT_ZOOM_OUT && a[1:0] == 0);
      endcase
    endfunction

    function bit is_ro(bit [11:0] a);
      case (a)
        REG_ID, REG_STATUS, REG_TEMP_STATUS, REG_CAL_STATUS, REG_DESC_TAIL, REG_DROP_COUNT,
        REG_DMA_STATUS, REG_DMA_ERR_ADDR, REG_HEALTH_CHAN, REG_TBL_DATA, REG_CAL_FAIL0,
        REG_CAL_FAIL1, REG_CAL_FAIL2, REG_STUCK_MAP0, REG_STUCK_MAP1, REG_CNT_COINC_DROP,
        REG_CNT_LOCAL_REJECT, REG_ANGLE_STATUS, REG_ECC_LOG:
        return 1;
        default: return (a >= REG_CNT_ACCEPTED && a <= REG_CNT_ZOOM_OUT);
      endcase
    endfunction

    // writable bits of a read-write register
    function bit [31:0] rw_mask(bit [11:0] a);
      case (a)
        REG_CTRL: return 32'h1;
        REG_FRAME_CFG: return 32'h0007_71ff;
        REG_FRAME_GATE: return 32'h07ff_07ff;
        REG_REF_WIN: return 32'h03ff_03ff;
        REG_ZOOM_CFG: return 32'h03ff_ff01;
        REG_DET_TAPS0, REG_DET_TAPS1, REG_HEALTH_CFG, REG_COINC_CFG: return 32'hffff_ffff;
        REG_DET_CFG: return 32'h0001_3fff;
        REG_CODE_CFG: return 32'h00ff_0701;
        REG_XYZ_CFG: return 32'h0000_0001;
        REG_REF_CFG: return 32'h0000_03ff;
        REG_PILEUP_CFG: return 32'h0000_01ff;
        REG_CAL_CTRL: return 32'h0000_07f2;
        REG_CAL_TARGET, REG_TRACK_CFG, REG_HEALTH_SAT, REG_DMA_SIZE, REG_DESC_HEAD:
        return 32'h0000_ffff;
        REG_CAL_SHOTS: return 32'h000f_ffff;
        REG_TEMP_CFG: return 32'h000f_0fff;
        REG_DMA_BASE: return 32'hffff_fff0;
        REG_INT_ENABLE: return 32'h0000_0fff;
        REG_ECC_CFG: return 32'h0000_0f03;
        REG_ECC_INJECT: return 32'h0000_03ff;
        REG_TBL_ADDR: return 32'h0001_07ff;
        REG_HEALTH_STUCK: return 32'h03ff_000f;
        default: return 0;
      endcase
    endfunction

    function bit dma_idle();
      return (wb_q.size() == 0) && (claim_q.size() == 0) && (wb_b_pending == 0) && !writes_in_flight;
    endfunction

    function bit in_flight();
      return (cur != null) || !dma_idle();
    endfunction

    // ENABLE may change with ARM clear, ingress in IDLE and no context in use
    function bit zoom_switch_ok();
      return !regs[REG_CTRL][0] && !armed && !in_flight();
    endfunction

    // value is legal for the register
    function bit legal(bit [11:0] a, bit [31:0] d);
      case (a)
        REG_FRAME_CFG:
        return d[8:0] >= 8 && d[8:0] <= 256 && !(d[13] && !d[12]) && d[18:16] >= 1 && d[18:16] <= 4 &&
            !(regs[REG_ZOOM_CFG][0] && d[8:0] < 2 * regs[REG_ZOOM_CFG][15:8]);
        REG_FRAME_GATE: return d[10:0] <= d[26:16];
        REG_REF_WIN: return d[9:0] <= d[25:16];
        REG_ZOOM_CFG:
        return d[15:8] >= 4 && 2 * d[15:8] <= regs[REG_FRAME_CFG][8:0] &&
            (d[0] == regs[REG_ZOOM_CFG][0] || zoom_switch_ok());
        REG_DET_CFG: return d[11:8] >= 1 && d[13:12] >= 1;
        REG_PILEUP_CFG: return d[8:0] <= 256;
        REG_CAL_CTRL: return d[7:4] <= 12;
        REG_CAL_SHOTS: return d[19:0] >= 8;
        REG_TEMP_CFG: return d[19:16] <= 8;
        REG_DMA_BASE: return !armed && !in_flight();
        REG_DMA_SIZE: return d[15:0] != 1 && !armed && !in_flight();
        REG_DESC_HEAD: return d[15:0] < regs[REG_DMA_SIZE][15:0];
        REG_TBL_ADDR: return d[10:0] < TABLE_WORDS;
        REG_HEALTH_STUCK: return d[3:0] != 0;
        REG_COINC_CFG: return d[4:2] >= 1 && d[4:2] <= 5;
        REG_CODE_CFG: return d[10:8] != 0;
        REG_ECC_CFG: return d[11:8] != 0;
        REG_ECC_INJECT: return !d[0] || d[9:4] + d[1] < ECC_CODE_BITS[d[3:2]];
        default: return 1;
      endcase
    endfunction

    // an apb write as seen at the port; returns the predicted PSLVERR
    function bit apb_write(bit [11:0] a, bit [31:0] d);
      if (!is_defined(a) || is_ro(a)) return 1;
      if (!legal(a, d)) return 1;
      case (a)
        REG_CTRL: begin
          // ARM acts from the next cycle, after the markers of this one
          regs[REG_CTRL] = {31'b0, d[0]};
          arm_pending = 1;
          flush_pending = d[1];
          if (d[2]) err_clear();
        end
        REG_CAL_CTRL: begin
          regs[a] = d & rw_mask(a);
          if (d[0] && !fact_req && !fact_assign && !fact_busy) fact_req = 1;
          // FACTORY = 0 withdraws a request whose first point has not started
          if (!d[0]) fact_req = 0;
        end
        REG_INT_STATUS: begin
          ecc_irq_take(now - 2);
          int_must &= ~d[IRQ_W-1:0];
          int_may &= ~d[IRQ_W-1:0];
          upset.clear_irq({d[IRQ_ECC_UE], d[IRQ_ECC_CE]}, now);
        end
        REG_ECC_STATUS: upset.clear_status(d[7:0], now);
        REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE, REG_ECC_COUNT_COEF, REG_ECC_COUNT_DUMP:
        upset.clear_count((a - REG_ECC_COUNT_HIST) / 4, now);
        REG_ECC_INJECT: begin
          regs[a] = d & rw_mask(a);
          upset.inject_write(d, now);
        end
        REG_HEALTH_STATUS: begin
          health_must &= ~d[5:0];
          health_may &= ~d[5:0];
        end
        REG_CNT_CLEAR:
        if (d[0]) begin
          foreach (cnt[i]) cnt[i] = 0;
          drop_count = 0;
          coinc_drops = 0;
          local_rejects = 0;
        end
        REG_DESC_HEAD: begin
          regs[a] = d & rw_mask(a);
          dma_kick();
          if (!halted && tail != regs[REG_DESC_HEAD][15:0]) read_ahead_open = 1;
        end
        default: regs[a] = d & rw_mask(a);
      endcase
      return 0;
    endfunction


    function void apply_arm();
      bit d = regs[REG_CTRL][0];
      if (!arm_pending) return;
      arm_pending = 0;
      if (d && !armed) begin
        armed = 1;
        synced = 0;
        arm_rise_cycle = now + 1;
      end else if (!d && armed) begin
        armed = 0;
        if (cur == null) synced = 0;
      end
    endfunction

    // INT_STATUS bits of the reads counted by the end of cycle upto
    function void ecc_irq_take(longint upto);
      bit [1:0] must;
      bit [1:0] may;
      upset.irq_take(upto, must, may);
      int_must[IRQ_ECC_UE:IRQ_ECC_CE] |= must;
      int_may[IRQ_ECC_UE:IRQ_ECC_CE] |= may;
    endfunction

    // a read of INT_STATUS sees the reads landing by now - 2, and perhaps those landing in now - 1
    function void ecc_irq_read();
      upset_regs_t early;
      upset_regs_t late;
      ecc_irq_take(now - 2);
      upset.read_window(now, early, late);
      int_may[IRQ_ECC_UE:IRQ_ECC_CE] |= late.irq_must | late.irq_may;
    endfunction

    // predicted read; known = 0 when the value depends on timing the model does not track
    function bit apb_read(bit [11:0] a, output bit [31:0] v, output bit known);
      known = 1;
      v = 0;
      if (!is_defined(a)) return 1;
      if (a >= REG_CNT_ACCEPTED && a <= REG_CNT_ZOOM_OUT) begin
        v = sat32(cnt[(a-REG_CNT_ACCEPTED)/4]);
        if (a == REG_CNT_OVERRUN) known = 0;
        return 0;
      end
      case (a)
        REG_ID: v = SPEC_ID;
        REG_CNT_COINC_DROP: v = sat32(coinc_drops);
        REG_CNT_LOCAL_REJECT: v = sat32(local_rejects);
        REG_STATUS: known = 0;
        REG_TEMP_STATUS: v = {4'b0, 12'(last_start_temp), 4'b0, 12'(temp_hist[1])};
        REG_CAL_STATUS: begin
          // exact only away from the start and the end of a run
          v = {29'b0, fact_err, shadow_ready, fact_busy};
          known = 0;
        end
        REG_CAL_CTRL: v = regs[a] | (fact_req || fact_assign || fact_busy);
        REG_CAL_FAIL0: v = fact_fail[31:0];
        REG_CAL_FAIL1: v = fact_fail[63:32];
        REG_CAL_FAIL2: v = {30'b0, fact_fail[65:64]};
        REG_DESC_TAIL: v = tail;
        REG_DROP_COUNT: v = sat32(drop_count);
        REG_DMA_STATUS: v = {29'b0, flush_refused, !dma_idle(), halted};
        REG_DMA_ERR_ADDR: v = err_addr;
        REG_INT_STATUS: begin
          ecc_irq_read();
          v = int_must;
          known = (int_may == 0);
        end
        REG_ECC_STATUS, REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE, REG_ECC_COUNT_COEF, REG_ECC_COUNT_DUMP,
        REG_ECC_LOG, REG_ECC_INJECT:
        known = 0;
        REG_HEALTH_STATUS: begin
          v = health_must;
          known = (health_may == 0);
        end
        REG_HEALTH_CHAN: v = {17'b0, 7'(stuck_chan), 1'b0, 7'(health_chan)};
        REG_STUCK_MAP0: v = stuck_map()[31:0];
        REG_STUCK_MAP1: v = stuck_map()[63:32];
        REG_TBL_DATA: known = 0;
        REG_ANGLE_STATUS: begin
          v = 0;
          known = (angle_images.size() == 0);
        end
        REG_CNT_CLEAR: v = 0;
        default: v = regs.exists(a) ? regs[a] : 0;
      endcase
      return 0;
    endfunction

    // delay the code port gives a tag under CODE_CFG as the register reads now
    function bit [CODE_DELAY_W-1:0] code_delay_now(bit [TAG_W-1:0] tag);
      return code_delay(code_cfg_of_word(regs[REG_CODE_CFG]), tag);
    endfunction

    function bit [31:0] sat32(longint unsigned x);
      return (x > 32'hffff_ffff) ? 32'hffff_ffff : x[31:0];
    endfunction

    function dv_cfg_t decode_cfg();
      dv_cfg_t c;
      bit [31:0] f = regs[REG_FRAME_CFG];
      c.shots = f[8:0];
      c.mode = f[12];
      c.pileup = f[13];
      c.dump = f[14];
      c.echoes = f[18:16];
      c.zoom = regs[REG_ZOOM_CFG][0];
      c.coarse_shots = regs[REG_ZOOM_CFG][15:8];
      c.min_count = regs[REG_ZOOM_CFG][25:16];
      c.gate_lo = regs[REG_FRAME_GATE][10:0];
      c.gate_hi = regs[REG_FRAME_GATE][26:16];
      // without zoom a gate above 1,023 acts as 1,023
      if (!c.zoom && c.gate_lo > 1023) c.gate_lo = 1023;
      if (!c.zoom && c.gate_hi > 1023) c.gate_hi = 1023;
      for (int k = 0; k < 4; k++) begin
        c.taps[k] = regs[REG_DET_TAPS0][8*k+:8];
        c.taps[k+4] = regs[REG_DET_TAPS1][8*k+:8];
      end
      c.k = regs[REG_DET_CFG][7:0];
      c.pulse_width = regs[REG_DET_CFG][11:8];
      c.window = regs[REG_DET_CFG][13:12];
      c.ref_lo = regs[REG_REF_WIN][9:0];
      c.ref_hi = regs[REG_REF_WIN][25:16];
      c.ref_min = regs[REG_REF_CFG][9:0];
      c.ns_floor = regs[REG_PILEUP_CFG][8:0];
      c.track = regs[REG_CAL_CTRL][1];
      c.track_shift = regs[REG_CAL_CTRL][7:4];
      c.track_margin = regs[REG_TRACK_CFG][15:0];
      c.walk_shift = regs[REG_CAL_CTRL][10:8];
      c.t_base = regs[REG_TEMP_CFG][11:0];
      c.t_shift = regs[REG_TEMP_CFG][19:16];
      c.coinc_en = regs[REG_COINC_CFG][0];
      c.coinc_drop = regs[REG_COINC_CFG][1];
      c.coinc_need = regs[REG_COINC_CFG][4:2];
      c.coinc_space = regs[REG_COINC_CFG][5];
      c.coinc_prev = regs[REG_COINC_CFG][6];
      c.coinc_diag = regs[REG_COINC_CFG][7];
      c.coinc_window = regs[REG_COINC_CFG][17:8];
      c.coinc_strong = regs[REG_COINC_CFG][31:18];
      c.xyz = regs[REG_XYZ_CFG][0];
      return c;
    endfunction

    // framing

    // the scan angle of this cycle, which a marker of the cycle samples
    function void on_scan(bit [15:0] angle);
      scan_now = angle;
    endfunction

    function void on_temp(int code);
      temp_now = code;
      temp_hist[1] = temp_hist[0];
      temp_hist[0] = code;
    endfunction

    // first is set for the point that the sync marker starts
    function void start_point(bit first);
      cur = new(next_num);
      next_num++;
      cur.run_first = first;
      cur.cfg = decode_cfg();
      cur.local_thr = regs[REG_DET_CFG][16];
      cur.zoom = cur.cfg.zoom;
      cur.temp = temp_now;
      last_start_temp = temp_now;
      cur.start_cycle = now;
      cur.scan_start = scan_now;
      if (shadow_ready) begin
        active = shadow;
        shadow_ready = 0;
        tbl_unknown = 0;
      end
      if (active == null) begin
        // table contents after reset are not specified: such a point must not be delivered
        active = new();
        foreach (active.w[i]) active.w[i] = 0;
        tbl_unknown = 1;
      end
      cur.tbl = active;
      cur.tbl_unknown = tbl_unknown;
      // factory run bookkeeping: a run begins at a start with no table load in progress, and a load that an
      // error ended is no longer in progress
      if (fact_req && !(table_loading && !halted)) begin
        fact_req = 0;
        fact_assign = 1;
        fact_busy = 1;
        fact_err = 0;
        fact_left = regs[REG_CAL_SHOTS][19:0];
        fact_first = 1;
      end
      if (fact_assign) begin
        cur.factory = 1;
        if (fact_left <= cur.cfg.shots) begin
          cur.factory_last = 1;
          fact_assign = 0;
        end else fact_left -= cur.cfg.shots;
      end

    endfunction

    function void on_marker(bit [7:0] tag);
      if (cur == null && !armed) begin
        cnt[CNT_MARKER_DISARMED]++;
        return;
      end
      if (cur == null) begin
        cnt[CNT_MARKER_DISARMED]++;
        synced = 1;
        open_tag = tag + 8'd1;
        start_point(1);
        return;
      end
      if (tag != open_tag) begin
        cnt[CNT_MARKER_ERR]++;
        cur.marker_err = 1;
      end
      open_tag = tag + 8'd1;
      ref_shot_end();
      cur.shots_seen++;
      if (cur.zoom) zoom_marker();
      if (cur.shots_seen == cur.cfg.shots) begin
        dv_point p = cur;
        close_point();
        if (armed && !pick_blocks_start(p)) start_point(0);
        else begin
          cur = null;
          synced = 0;
        end
        claim(p);
      end
    endfunction

    // the coarse marker runs the pick, the guard marker opens the fine phase
    function void zoom_marker();
      if (cur.shots_seen == cur.cfg.coarse_shots) begin
        cur.coarse_cycle = now;
        cur.phase = PHASE_PICK;
        pick(cur);
      end else if (cur.phase == PHASE_PICK && now >= cur.coarse_cycle + PICK_CYCLES) begin
        cur.phase = PHASE_FINE;
        cur.guard_shot = cur.shots_seen;
        cur.scan_start = scan_now;
      end
    endfunction

    // A closing marker taken with ARM just risen, while the point's pick still runs, starts no point and leaves
    // ingress in SYNC. Ready is low in that case whenever ARM was already high, so only this cycle needs the rule.
    function bit pick_blocks_start(dv_point p);
      if (!p.zoom || arm_rise_cycle != now) return 0;
      if (now <= p.coarse_cycle + PICK_RUNS_CYCLES) begin
        note("zoom_close_to_sync");
        return 1;
      end
      if (now < p.coarse_cycle + PICK_CYCLES)
        unmodeled = {unmodeled, $sformatf("a closing marker with ARM just set during a pick (cycle %0d) ", now)};
      return 0;
    endfunction

    function void on_event(bit [31:0] w);
      bit [1:0] flags = w[31:30];
      bit [7:0] tag = w[29:22];
      int ch = w[21:15];
      int bin = w[14:5];
      int res = w[4:0];
      int tbin;
      if (cur == null) begin
        cnt[CNT_DISARMED]++;
        return;
      end
      if (flags[0]) begin
        cnt[CNT_TDC_ERR]++;
        cur.event_err = 1;
        return;
      end
      if (ch > 65) begin
        cnt[CNT_CHAN_ERR]++;
        cur.event_err = 1;
        return;
      end
      if (tag != open_tag) begin
        cnt[CNT_TAG_ERR]++;
        cur.tag_err = 1;
        return;
      end
      if (cur.zoom) begin
        tbin = {w[31], w[14:5]};
        if (ch >= 64 && tbin > 1023) begin
          cnt[CNT_GATED]++;
          return;
        end
        if (ch < 64) begin
          if (tbin > cur.cfg.gate_hi || (tbin < cur.cfg.gate_lo && cur.cfg.mode == 0)) begin
            cnt[CNT_GATED]++;
            return;
          end
          zoom_event(ch, tbin, res);
          return;
        end
      end
      if (ch < 64) begin
        if (bin > cur.cfg.gate_hi) begin
          cnt[CNT_GATED]++;
          return;
        end
        if (bin < cur.cfg.gate_lo) begin
          if (cur.cfg.mode == 0) begin
            cnt[CNT_GATED]++;
            return;
          end
          bin = cur.cfg.gate_lo - 1;
        end
      end
      cnt[CNT_ACCEPTED]++;
      cur.accepted++;
      cur.acc_events[ch]++;
      if (cur.h[ch][bin] < 1023) begin
        cur.h[ch][bin]++;
        cur.r[ch][bin] += res;
      end else begin
        cnt[CNT_SATURATED]++;
        cur.sat_events[ch]++;
        cur.saturated++;
      end
      if (ch >= 64 && bin >= cur.cfg.ref_lo && bin <= cur.cfg.ref_hi) begin
        int i = ch - 64;
        cur.ref_shot_n[i]++;
        if (bin < cur.ref_shot_min[i]) cur.ref_shot_min[i] = bin;
        if (bin > cur.ref_shot_max[i]) cur.ref_shot_max[i] = bin;
      end
    endfunction

    // receive event of a zoom point that passed the gate (rules 8 to 13)
    function void zoom_event(int ch, int t, int res);
      int b;
      cur.acc_events[ch]++;
      case (cur.phase)
        PHASE_PICK: begin
          cnt[CNT_ZOOM_GUARD]++;
          cur.guard_events++;
          return;
        end
        PHASE_COARSE: begin
          b = (t < cur.cfg.gate_lo) ? 0 : (t >> 5) + 1;
          cnt[CNT_ACCEPTED]++;
          cur.accepted++;
          if (cur.coarse_h[ch][b] < 1023) cur.coarse_h[ch][b]++;
          else begin
            cnt[CNT_SATURATED]++;
            cur.sat_events[ch]++;
            cur.saturated++;
          end
          return;
        end
        default: begin
          b = fine_bin(cur.mask[ch], cur.cfg.mode, cur.cfg.gate_lo, t);
          if (b < 0) begin
            cnt[CNT_ZOOM_OUT]++;
            cur.out_events++;
            return;
          end
          cnt[CNT_ACCEPTED]++;
          cur.accepted++;
          if (cur.h[ch][b] < 1023) begin
            cur.h[ch][b]++;
            cur.r[ch][b] += res;
          end else begin
            cnt[CNT_SATURATED]++;
            cur.sat_events[ch]++;
            cur.saturated++;
          end
        end
      endcase
    endfunction

    // zoom pages

    // segment of page q, the number of selected pages below it
    function int segment_of(bit [15:0] mask, int q);
      int s = 0;
      for (int j = 0; j < q; j++) s += mask[j];
      return s;
    endfunction

    // fold bin of the run that holds selected page q
    function int fold_bin_of(bit [15:0] mask, int q);
      while (q > 0 && mask[q-1]) q--;
      return 128 * segment_of(mask, q);
    endfunction

    // buffer bin of a fine event in the gate or below it (FIRST_PHOTON), -1 when it is counted out
    function int fine_bin(bit [15:0] mask, bit mode, int gate_lo, int t);
      int p = t >> 7;
      if (t >= gate_lo && mask[p]) return 128 * segment_of(mask, p) + (t & 127);
      if (mode) for (int q = p; q < 16; q++) if (mask[q]) return fold_bin_of(mask, q);
      return -1;
    endfunction

    // page mask of one channel from its coarse bins h, coarse fold bin h_f and COARSE_SHOTS n_c
    function bit [15:0] pick_mask(int h[64], int h_f, bit mode, int n_c, int min_count);
      int d[64];
      int cand[$];
      int kept[$];
      int s = h_f;
      bit [15:0] mask = 0;
      for (int k = 0; k < 64; k++) begin
        bit ok = h[k] >= min_count && h[k] >= 1;
        d[k] = n_c - s;
        s += h[k];
        if (k > 0 && h[k] < h[k-1]) ok = 0;
        if (k < 63 && h[k] <= h[k+1]) ok = 0;
        if (mode && d[k] <= 0) ok = 0;
        if (ok) cand.push_back(k);
      end

      // rank order, the earlier bin first among equals
      while (cand.size() > 0 && kept.size() < 8) begin
        int best = 0;
        for (int i = 1; i < cand.size(); i++)
        if (ranks_higher(h, d, mode, cand[i], cand[best])) best = i;
        kept.push_back(cand[best]);
        cand.delete(best);
      end

      // pages in rank order, a candidate skipped when its pages do not fit
      foreach (kept[i]) begin
        int k = kept[i];
        int q = k / 4;
        bit [15:0] need = 16'(1) << q;
        if (k % 4 == 0 && q > 0) need[q-1] = 1;
        if (k % 4 == 3 && q < 15) need[q+1] = 1;
        if ($countones(mask | need) <= 8) mask |= need;
      end
      return mask;
    endfunction

    function bit ranks_higher(int h[64], int d[64], bit mode, int a, int b);
      longint ha;
      longint hb;
      if (!mode) return h[a] > h[b];
      ha = (h[a] < d[a]) ? h[a] : d[a];
      hb = (h[b] < d[b]) ? h[b] : d[b];
      return ha * d[b] > hb * d[a];
    endfunction

    // the pick of one point at its coarse marker, with STUCK_MIN as it stands then
    function void pick(dv_point p);
      int stuck_min = regs[REG_HEALTH_STUCK][25:16];
      for (int ch = 0; ch < 64; ch++) begin
        int h[64];
        int total = p.coarse_h[ch][0];
        int top = 0;
        p.coarse_sat[ch] = (p.coarse_h[ch][0] == 1023);
        for (int k = 0; k < 64; k++) begin
          h[k] = p.coarse_h[ch][k+1];
          total += h[k];
          if (h[k] > top) top = h[k];
          if (h[k] == 1023) p.coarse_sat[ch] = 1;
        end
        p.mask[ch] = pick_mask(h, p.coarse_h[ch][0], p.cfg.mode, p.cfg.coarse_shots, p.cfg.min_count);
        p.coarse_stuck[ch] = (total == 0) || (total >= stuck_min && top == total);
        if ($countones(p.mask[ch]) == 8) note("zoom_pages_full");
      end
      p.picked = 1;
    endfunction

    // page mask as processing and the mask block see it
    function bit [15:0] point_mask(dv_point p, int ch);
      return (p.zoom && !p.zoom_short) ? p.mask[ch] : 16'h0;
    endfunction

    // time bin of a buffer bin, -1 in an unused segment
    function int time_bin(dv_point p, int ch, int b);
      bit [15:0] m = point_mask(p, ch);
      int s = b / 128;
      if (!p.zoom) return b;
      for (int q = 0; q < 16; q++)
      if (m[q]) begin
        if (s == 0) return 128 * q + b % 128;
        s--;
      end
      return -1;
    endfunction

    // bytes of one record and of the records of a point (R), which the dump follows
    function int rec_bytes(dv_point p);
      return p.cfg.xyz ? LONG_RECORD_BYTES : RECORD_BYTES;
    endfunction

    function int rec_area(dv_point p);
      return p.cfg.xyz ? LONG_POINT_REC_BYTES : POINT_REC_BYTES;
    endfunction

    // record bursts of a point, two per long record
    function int rec_bursts(dv_point p);
      return rec_area(p) / 64;
    endfunction

    // bytes a point's descriptor must provide
    function int point_bytes(dv_point p);
      return rec_area(p) + (p.cfg.dump ? DUMP_BYTES + (p.zoom ? MASK_BLOCK_BYTES : 0) : 0);
    endfunction

    function void ref_shot_end();
      for (int i = 0; i < 2; i++) begin
        if (cur.ref_shot_n[i] == 0) begin
          cur.ref_missing++;
          cnt[CNT_REF_MISSING]++;
        end else if (cur.cfg.mode == 0 &&
                     cur.ref_shot_max[i] - cur.ref_shot_min[i] > cur.cfg.pulse_width) begin
          cur.ref_double++;
          cnt[CNT_REF_DOUBLE]++;
        end
      end
      cur.ref_shot_reset();
    endfunction

    function void close_point();
      cur.close_cycle = now;
      cnt[CNT_POINTS]++;
      if (cur.zoom) begin
        cur.n_fine = (cur.phase == PHASE_FINE) ? cur.cfg.shots - cur.guard_shot : 0;
        cur.zoom_short = (cur.n_fine == 0);
        note(cur.zoom_short ? "zoom_short" : "zoom_fine");
        if (cur.guard_shot == cur.cfg.coarse_shots + 1) note("zoom_one_guard_shot");
        else if (cur.guard_shot > 0) note("zoom_guard_shots");
      end
      cur.scan_close = scan_now;
      if (cur.zoom && cur.zoom_short) cur.scan_start = scan_now;
      cur.alpha = scan_alpha(cur.scan_start, cur.scan_close);
      if (cur.tag_err || cur.marker_err || cur.event_err) int_must[IRQ_EVENT_ERR] = 1;
      process(cur);
      if (cur.ref_lost || cur.ref_missing != 0 || cur.ref_double != 0) int_must[IRQ_REF_FAULT] = 1;
      if (cur.ref_lost) health_set(3);
      health_rates(cur);
      stuck_check(cur);
      points.push_back(cur);
    endfunction

    // health


    function void health_set(int bit_index);
      if (!health_must[bit_index] && !health_may[bit_index]) int_must[IRQ_HEALTH] = 1;
      health_must[bit_index] = 1;
    endfunction

    // rate and saturation checks at a close, 16-bit saturating counts
    function void health_rates(dv_point p);
      int hi = regs[REG_HEALTH_CFG][15:0];
      int lo = regs[REG_HEALTH_CFG][31:16];
      int trip = -1;
      for (int ch = 0; ch < 64; ch++) begin
        int n = (p.acc_events[ch] > 65535) ? 65535 : p.acc_events[ch];
        if (n > hi) begin
          health_set(0);
          trip = ch;
        end
        if (n < lo) begin
          health_set(1);
          trip = ch;
        end
      end
      if (trip >= 0) health_chan = trip;
      // every saturated hit of the point is counted once its fence has left the banks
      if (((p.saturated > 65535) ? 65535 : p.saturated) > regs[REG_HEALTH_SAT][15:0]) health_set(2);
    endfunction

    function bit [63:0] stuck_map();
      bit [63:0] m = 0;
      foreach (stuck_n[ch]) m[ch] = stuck_n[ch] >= int'(regs[REG_HEALTH_STUCK][3:0]);
      return m;
    endfunction

    // stuck-channel check of one point, in sweep order
    function void stuck_check(dv_point p);
      int stuck_min = regs[REG_HEALTH_STUCK][25:16];
      bit [63:0] m;
      for (int ch = 0; ch < 64; ch++) begin
        int t = 0;
        int top = 0;
        // the FIRST_PHOTON fold bin gathers every early detection and is left out of the largest count
        for (int b = 0; b < 1024; b++) begin
          t += p.h[ch][b];
          if (p.h[ch][b] > top && !(p.cfg.mode && b == p.cfg.gate_lo - 1)) top = p.h[ch][b];
        end
        p.stuck[ch] = (t == 0) || (t >= stuck_min && top == t);
        // a zoom point decides it from the coarse histogram at the pick
        if (p.zoom) p.stuck[ch] = p.coarse_stuck[ch];
        if (t > 0 && top == t && t < stuck_min) note("stuck_below_min");
        if (p.stuck[ch]) stuck_n[ch] = (stuck_n[ch] < 15) ? stuck_n[ch] + 1 : 15;
        else stuck_n[ch] = 0;
      end
      m = stuck_map();
      p.stuck_map = m;
      if (m != 0) begin
        health_set(5);
        for (int ch = 0; ch < 64; ch++) if (m[ch]) stuck_chan = ch;
      end
    endfunction

    // ring

    function bit [31:0] desc_word(int idx, int k);
      return mem.read32(regs[REG_DMA_BASE] + 16 * idx + 4 * k);
    endfunction

    // the R beat of a descriptor read, seen at the ports
    function void desc_read_done(longint cycle);
      read_ahead_open = 0;
      read_ahead_end = cycle + 2;
    endfunction

    // a refusal of a ring register write with this setup cycle that a read ahead can explain
    function bit locked_by_read_ahead(bit [11:0] a, longint setup);
      return (a == REG_DMA_BASE || a == REG_DMA_SIZE) && (read_ahead_open || setup <= read_ahead_end);
    endfunction

    // table and angle descriptors at the head run when no point waits for a claim
    function void dma_kick();
      int size = regs[REG_DMA_SIZE][15:0];
      while (!halted && size != 0 && tail != regs[REG_DESC_HEAD][15:0] &&
             (desc_word(tail, 2)[3:0] == DESC_TYPE_TABLE || desc_word(tail, 2)[3:0] == DESC_TYPE_ANGLE)) begin
        if (desc_word(tail, 2)[3:0] == DESC_TYPE_TABLE) exec_table();
        else exec_angle();
      end
    endfunction

    // an ANGLE descriptor checks its buffer and never waits for the factory run
    function void exec_angle();
      int size = regs[REG_DMA_SIZE][15:0];
      dv_wb wb = new();
      dv_angle_load load = new();
      bit [31:0] a;
      bit [31:0] len;
      bit [2:0] code = DESC_OK;
      a = desc_word(tail, 0);
      len = desc_word(tail, 1);
      wb.addr = regs[REG_DMA_BASE] + 16 * tail;
      for (int k = 0; k < 3; k++) wb.w[k] = desc_word(tail, k);
      if (a[3:0] != 0) code = DESC_MISALIGNED;
      else if (len < ANGLE_IMAGE_BYTES) code = DESC_SHORT;
      note($sformatf("angle_code_%0d", code));
      if (fact_req || fact_assign || fact_busy) note("angle_during_factory");
      wb.w[3] = {16'b0, 12'b0, code, 1'b1};
      wb.check_point_field = 1;
      wb.is_angle = 1;
      wb_q.push_back(wb);
      load.desc = wb.addr;
      load.image_addr = a;
      load.ok = (code == DESC_OK);
      angle_pending.push_back(load);
      tail = (tail + 1) % size;
    endfunction

    // a read burst seen complete at the ports: the descriptor read starts an angle load, the beat at the end of
    // its image completes it
    function void angle_read(bit [31:0] a, int beats, bit [1:0] resp);
      foreach (angle_pending[i]) begin
        dv_angle_load load = angle_pending[i];
        if (!load.started && beats == 1 && a == load.desc) begin
          load.started = 1;
          angle_start_cycle.push_back(now);
          angle_start_desc.push_back(a);
          angle_start_by.push_back(-1);
          if (!load.ok) angle_pending.delete(i);
          return;
        end
        if (load.started && load.ok && a <= load.image_addr + ANGLE_IMAGE_BYTES - 16 &&
            a + 16 * beats > load.image_addr + ANGLE_IMAGE_BYTES - 16) begin
          if (resp[1]) angle_abandon(load, a);
          else begin
            angle_images.push_back(angle_image(load.image_addr));
            angle_done_cycle.push_back(now);
            angle_image_start.push_back(angle_start_cycle.size() - 1);
          end
          angle_pending.delete(i);
          return;
        end
      end
    endfunction

    // ANGLE_STATUS as read, once an image is in: reserved bits 0, and ACTIVE_VALID and SWAPS consistent with
    // the images found in the records and the images loaded since
    function string angle_status_error(bit [31:0] v);
      int ahead;
      int later;
      ahead = (int'(v[15:8]) - int'(angle_known_swaps[7:0]) + 256) % 256;
      later = int'(angle_images.size()) - 1 - angle_known;
      if ((v & ~32'h0000_ff03) != 0) return "reserved bits set";
      if (ahead > later) return $sformatf("SWAPS %0d, but %0d swaps were seen in the records with %0d image(s) loaded since",
                                          v[15:8], angle_known_swaps, later);
      if (!v[0] && (v[15:8] != 0 || angle_known >= 0 || angle_floor >= 0))
        return "ACTIVE_VALID 0 after a table was seen in use";
      if (v[0] && angle_known < 0 && v[15:8] == 0 && angle_images.size() < 256) return "ACTIVE_VALID 1 with SWAPS 0 before 256 swaps";
      return "";
    endfunction

    function lrp_angle_table angle_table(int index);
      return (index >= 0) ? angle_images[index] : null;
    endfunction

    // the write-back of an ANGLE descriptor, seen at the ports
    function void angle_written_back(bit [31:0] desc, longint aw_cycle);
      foreach (angle_start_desc[i])
      if (angle_start_desc[i] == desc && angle_start_by[i] < 0) begin
        angle_start_by[i] = aw_cycle;
        return;
      end
    endfunction

    // Image j was cancelled before any swap when the next load had surely started before every point up to q
    // could have swapped it in: no such point closed before that start and reached the transform after the
    // image's last beat. A point reaches the transform after its close and before its own first record and the
    // first record of every later point.
    function bit angle_cancelled(int j, dv_point q);
      int next;
      int at = -1;
      longint reach;
      next = angle_image_start[j] + 1;
      if (next >= angle_start_by.size() || angle_start_by[next] < 0) return 0;
      for (int i = points.size() - 1; i >= 0 && at < 0; i--) if (points[i] == q) at = i;
      if (at < 0) return 0;
      reach = q.first_rec_cycle;
      for (int i = at; i >= 0; i--) begin
        if (points[i].first_rec_cycle >= 0 && points[i].first_rec_cycle < reach) reach = points[i].first_rec_cycle;
        if (points[i].close_cycle < angle_start_by[next] && reach > angle_done_cycle[j]) return 0;
      end
      return 1;
    endfunction

    // an angle load that has read its descriptor and not yet its whole image
    function bit angle_image_open();
      foreach (angle_pending[i]) if (angle_pending[i].started && angle_pending[i].ok) return 1;
      return 0;
    endfunction

    // An error response to an image halts the ring, abandons the load and leaves its descriptor and every later
    // one unwritten. With the port view the halt was applied at the error beat. Without it the model halts at the
    // end of the burst, and a later descriptor still waiting for its write-back is reported as not modeled.
    function void angle_abandon(dv_angle_load load, bit [31:0] burst);
      int first = -1;
      dv_wb keep[$];
      note("angle_image_error");
      if (vif != null || halted) return;
      halted = 1;
      int_must[IRQ_AXI_ERR] = 1;
      err_addr = burst;
      err_addr_valid = 1;
      foreach (wb_q[i]) begin
        if (first >= 0) unmodeled = {unmodeled, "a write-back behind an angle image with an error response; "};
        if (wb_q[i].addr == load.desc) first = ring_index(wb_q[i].addr);
        else if (first < 0) keep.push_back(wb_q[i]);
      end
      wb_q = keep;
      if (first >= 0) tail = first;
    endfunction

    function lrp_angle_table angle_image(bit [31:0] a);
      lrp_angle_table t = new();
      for (int c = 0; c < ANGLE_ROWS; c++) t.set_word(c, mem.read32(a + 4 * c));
      return t;
    endfunction

    // Images a point may use: the last one whose last beat came before the point's first record, and the
    // first one that the point must have found, because it was ready well before the close and no later load
    // started before the first record. Both are -1 when no image qualifies.
    function void angle_bounds(dv_point p, output int lowest, output int highest);
      int next;
      lowest = -1;
      highest = -1;
      foreach (angle_images[j]) begin
        next = angle_image_start[j] + 1;
        if (angle_done_cycle[j] < p.first_rec_cycle) highest = j;
        if (angle_done_cycle[j] + ANGLE_DONE_SLACK <= p.close_cycle &&
            (next >= angle_start_cycle.size() || angle_start_cycle[next] > p.first_rec_cycle))
          lowest = j;
      end
      if (angle_floor > lowest) lowest = angle_floor;
    endfunction

    // bytes 64 to 127 of a long record with image t, or under NO_ANGLE with t null
    function void long_half(dv_point p, int ch, lrp_angle_table t, bit [7:0] swaps, output byte unsigned b[64]);
      int n;
      int range16;
      int x;
      int y;
      int z;
      bit [31:0] scan;
      n = p.rec[ch][7];
      foreach (b[i]) b[i] = 0;
      for (int i = 0; i < n && i < 4; i++) begin
        range16 = {p.rec[ch][19+12*i], p.rec[ch][18+12*i], p.rec[ch][17+12*i], p.rec[ch][16+12*i]};
        x = 0;
        y = 0;
        z = 0;
        scan = {7'b0, t == null, (t == null) ? 8'h0 : swaps, p.alpha};
        if (t != null) xyz_transform(longint'(range16), t.eps[ch], t.delta[ch], p.alpha, x, y, z);
        for (int k = 0; k < 4; k++) begin
          b[16*i+k] = x[8*k+:8];
          b[16*i+4+k] = y[8*k+:8];
          b[16*i+8+k] = z[8*k+:8];
          b[16*i+12+k] = scan[8*k+:8];
        end
      end
    endfunction

    function void exec_table();
      int size = regs[REG_DMA_SIZE][15:0];
      dv_wb wb = new();
      bit [31:0] a = desc_word(tail, 0);
      bit [31:0] len = desc_word(tail, 1);
      bit [2:0] code = DESC_OK;
      wb.addr = regs[REG_DMA_BASE] + 16 * tail;
      for (int k = 0; k < 3; k++) wb.w[k] = desc_word(tail, k);
      if (a[3:0] != 0) code = DESC_MISALIGNED;
      else if (len < TBL_IMAGE_BYTES) code = DESC_SHORT;
      else if (fact_req || fact_assign || fact_busy) code = DESC_CAL_BUSY;
      note($sformatf("table_code_%0d", code));
      wb.w[3] = {16'b0, 12'b0, code, 1'b1};
      wb.check_point_field = 1;
      wb.is_table = 1;
      wb_q.push_back(wb);
      if (code == DESC_OK) begin
        table_bufs.push_back(a);
        table_descs.push_back(wb.addr);
        table_desc_bufs.push_back(a);
      end
      tail = (tail + 1) % size;
    endfunction

    // a load begins when its descriptor has been read, and is ready after the last beat of its image
    function void table_load_begin(bit [31:0] a);
      if (shadow_ready) shadow_ready = 0;
      table_loading = 1;
    endfunction

    function void table_load_done(bit [31:0] a);
      lrp_table t = new();
      for (int i = 0; i < TABLE_WORDS; i++) t.w[i] = mem.read32(a + 4 * i);
      shadow = t;
      shadow_ready = 1;
      table_loading = 0;
      if (!armed || (cur == null)) begin
        active = shadow;
        shadow_ready = 0;
        tbl_unknown = 0;
      end
    endfunction

    function void drop(dv_point p);
      p.state = PT_DROPPED;
      drop_count++;
      int_must[IRQ_DROP] = 1;
    endfunction

    function void claim(dv_point p);
      int size = regs[REG_DMA_SIZE][15:0];
      dma_kick();
      if (halted || size == 0 || tail == regs[REG_DESC_HEAD][15:0]) begin
        drop(p);
        return;
      end
      begin
        dv_wb wb = new();
        bit [31:0] a = desc_word(tail, 0);
        bit [31:0] len = desc_word(tail, 1);
        bit [3:0] typ = desc_word(tail, 2)[3:0];
        bit [2:0] code = DESC_OK;
        int need = point_bytes(p);
        if (typ != DESC_TYPE_POINT) code = DESC_WRONG_TYPE;
        else if (a[5:0] != 0) code = DESC_MISALIGNED;
        else if (len < need) code = DESC_SHORT;
        wb.addr = regs[REG_DMA_BASE] + 16 * tail;
        for (int k = 0; k < 3; k++) wb.w[k] = desc_word(tail, k);
        wb.w[3] = {16'(p.num), 12'b0, code, 1'b1};
        wb.check_point_field = 1;
        wb.pt = p;
        p.desc_idx = tail;
        if (code != DESC_OK) begin
          wb_q.push_back(wb);
          tail = (tail + 1) % size;
          drop(p);
        end else if (vif == null && mem_error_in(a, need)) begin
          // the failing descriptor is neither written back nor consumed
          p.state = PT_ERRORED;
          p.buf_addr = a;
          halted = 1;
          int_must[IRQ_AXI_ERR] = 1;
          if (!err_addr_valid) begin
            err_addr = first_error_burst(a, need);
            err_addr_valid = 1;
          end
          err_points.push_back(p);
        end else begin
          p.state = PT_CLAIMED;
          p.buf_addr = a;
          wb_q.push_back(wb);
          claim_q.push_back(p);
          // any burst of a claimed point may be answered with an error
          if (vif != null) err_points.push_back(p);
          tail = (tail + 1) % size;
        end
      end
      dma_kick();
    endfunction

    // set by the environment: address ranges that answer with an error


    // records go out as 64-byte bursts in channel order
    function bit [31:0] first_error_burst(bit [31:0] a, int len);
      for (int off = 0; off < len; off += 64) if (mem_error_in(a + off, 64)) return a + off;
      return a;
    endfunction

    function bit mem_error_in(bit [31:0] a, int len);
      foreach (err_lo[i]) if (a + len > err_lo[i] && a <= err_hi[i]) return 1;
      return 0;
    endfunction

    // a context stays in use for two cycles after the B response of its write-back
    function void wb_answered(longint b_cycle);
      wb_free_at.push_back(b_cycle + 3);
    endfunction

    // AXI port view

    function void attach_ports(virtual lrp_tb_if ports);
      vif = ports;
    endfunction

    function int ring_index(bit [31:0] a);
      return (a - regs[REG_DMA_BASE]) / 16;
    endfunction

    function bit in_ring(bit [31:0] a);
      return a >= regs[REG_DMA_BASE] && a < regs[REG_DMA_BASE] + 16 * regs[REG_DMA_SIZE][15:0];
    endfunction

    function bit in_buffer(dv_point p, bit [31:0] a);
      return a >= p.buf_addr && a < p.buf_addr + rec_area(p) + (p.cfg.dump ? DUMP_BYTES : 0);
    endfunction

    // a burst address taken at the ports
    function void aw_issued(bit [31:0] a);
      if (in_ring(a)) begin
        foreach (wb_q[i])
        if (wb_q[i].addr == a && !wb_q[i].issued) begin
          wb_q[i].issued = 1;
          break;
        end
        return;
      end
      foreach (claim_q[i])
      if (a >= claim_q[i].buf_addr && a < claim_q[i].buf_addr + rec_area(claim_q[i])) claim_q[i].rec_issued++;
    endfunction

    // The state of cycle now, before its handshakes take effect: a burst whose B response is taken in this
    // cycle is still in flight, and an error response halts the ring from the next cycle.
    function void watch_ports();
      if (vif == null) return;
      writes_in_flight = vif.awvalid || vif.wvalid || aw_open.size() > 0;
      if (halt_at >= 0 && now >= halt_at) apply_halt();
      if (vif.awvalid && vif.awready) begin
        aw_issued(vif.awaddr);
        aw_open.push_back(vif.awaddr);
      end
      if (vif.bvalid && vif.bready) begin
        bit [31:0] a = (aw_open.size() > 0) ? aw_open.pop_front() : 32'h0;
        if (vif.bresp[1] && !halted && halt_at < 0) begin
          halt_at = now + 1;
          halt_addr = a;
        end
      end
      if (vif.arvalid && vif.arready) ar_open.push_back(vif.araddr);
      if (vif.rvalid && vif.rready && vif.rresp[1] && !halted && halt_at < 0) begin
        if (angle_image_open()) begin
          halt_at = now + 1;
          halt_addr = (ar_open.size() > 0) ? ar_open[0] : 32'h0;
        end else unmodeled = {unmodeled, "a read error response with the port view attached; "};
      end
      if (vif.rvalid && vif.rready && vif.rlast && ar_open.size() > 0) void'(ar_open.pop_front());
      drain();
    endfunction

    // The halt is applied after the other events of the error cycle, so an address shown in the next cycle was
    // chosen before it and still goes out.
    function void apply_halt();
      bit pending = vif.awvalid;
      bit [31:0] a = vif.awaddr;
      int first = -1;
      dv_wb keep[$];
      halt_at = -1;
      halted = 1;
      int_must[IRQ_AXI_ERR] = 1;
      err_addr = halt_addr;
      err_addr_valid = 1;
      note("halt_at_ports");
      foreach (wb_q[i]) begin
        dv_wb wb = wb_q[i];
        if (wb.issued || (pending && wb.addr == a)) begin
          keep.push_back(wb);
          continue;
        end
        if (first < 0) first = ring_index(wb.addr);
        if (wb.pt != null && wb.pt.state == PT_CLAIMED) begin
          dv_point p = wb.pt;
          p.state = PT_ERRORED;
          p.aborted_at = now;
          // A point whose records have all gone out is released at the halt, any other at its last record,
          // which the model does not time.
          if (p.rec_issued == rec_bursts(p) ||
              (p.rec_issued == rec_bursts(p) - 1 && pending && a == p.buf_addr + rec_area(p) - 64)) begin
            p.ctx_free_at = now + 3;
            note("aborted_with_records_out");
          end else p.ctx_free_at = -1;
          p.hist_open = p.cfg.dump;
          aborted.push_back(p);
        end
        if (wb.is_angle) begin
          // an angle load stopped by the halt never completes, and its descriptor runs again after the clear
          foreach (angle_pending[k])
          if (angle_pending[k].desc == wb.addr) begin
            angle_pending.delete(k);
            break;
          end
        end
        if (wb.is_table) begin
          // a load stopped by the halt never completes
          foreach (table_bufs[k])
          if (table_bufs[k] == wb.w[0]) begin
            table_bufs.delete(k);
            table_loading = 0;
            break;
          end
          foreach (table_desc_bufs[k])
          if (table_desc_bufs[k] == wb.w[0]) begin
            table_descs.delete(k);
            table_desc_bufs.delete(k);
            break;
          end
        end
      end
      wb_q = keep;
      if (first >= 0) tail = first;
    endfunction

    // An aborted point leaves the claimed points once no burst into its buffer is in flight. Its bursts reach the
    // scoreboard when their data is in, before their B responses.
    function void drain();
      dv_point q[$];
      foreach (claim_q[i]) begin
        dv_point p = claim_q[i];
        bit busy = 0;
        if (p.state != PT_ERRORED) begin
          q.push_back(p);
          continue;
        end
        foreach (aw_open[k]) if (in_buffer(p, aw_open[k])) busy = 1;
        if (vif.awvalid && in_buffer(p, vif.awaddr)) busy = 1;
        if (busy || now <= p.aborted_at) q.push_back(p);
        else note("aborted_drained");
      end
      claim_q = q;
      q.delete();
      foreach (err_points[i])
      if (err_points[i].state == PT_CLAIMED || (err_points[i].state == PT_ERRORED && claim_q_has(err_points[i])))
        q.push_back(err_points[i]);
      err_points = q;
    endfunction

    function bit claim_q_has(dv_point p);
      foreach (claim_q[i]) if (claim_q[i] == p) return 1;
      return 0;
    endfunction

    // the test saw STATUS with no context in use while ingress was idle, so every aborted point is released
    function void contexts_free();
      foreach (aborted[i])
      if (aborted[i].ctx_free_at < 0 || aborted[i].ctx_free_at > now) aborted[i].ctx_free_at = now;
    endfunction

    // 1 refused, 0 accepted, -1 when only an aborted point's context or histogram data, which the model does
    // not time, can decide it
    function int flush_outcome();
      if (armed || cur != null || wb_q.size() > 0 || wb_b_pending > 0 || writes_in_flight) return 1;
      foreach (claim_q[i]) if (claim_q[i].state == PT_CLAIMED) return 1;
      foreach (aborted[i])
      if (aborted[i].ctx_free_at < 0 || now < aborted[i].ctx_free_at || aborted[i].hist_open) return -1;
      return 0;
    endfunction

    function void flush_accept();
      tail = regs[REG_DESC_HEAD][15:0];
      flush_refused = 0;
      // nothing of an aborted point is left once a flush is accepted
      aborted.delete();
    endfunction

    // an open outcome is settled by the test from DMA_BUSY in the request cycle
    function void flush_resolve(bit refused);
      if (!flush_open) begin
        unmodeled = {unmodeled, "a flush resolved that was not open; "};
        return;
      end
      flush_open = 0;
      if (refused) flush_refused = 1;
      else flush_accept();
    endfunction

    // a flush is decided with the state of the cycle after its access cycle
    function void apply_flush();
      watch_ports();
      while (wb_free_at.size() > 0 && wb_free_at[0] <= now) begin
        void'(wb_free_at.pop_front());
        if (wb_b_pending > 0) wb_b_pending--;
      end
      if (!flush_pending) return;
      flush_pending = 0;
      ring_flush();
    endfunction

    function void ring_flush();
      if (vif == null) begin
        if (!armed && cur == null && dma_idle()) begin
          tail = regs[REG_DESC_HEAD][15:0];
          flush_refused = 0;
        end else flush_refused = 1;
        return;
      end
      if (flush_open) unmodeled = {unmodeled, "a flush outcome left open; "};
      flush_verdict = flush_outcome();
      flush_cycle = now;
      flush_open = (flush_verdict < 0);
      if (flush_verdict == 1) flush_refused = 1;
      else if (flush_verdict == 0) flush_accept();
    endfunction

    function void err_clear();
      halted = 0;
      dma_kick();
    endfunction

    // processing

    // working and fine counts of the channel being processed


    function bit valid_bin(dv_cfg_t c, int b);
      return b >= 0 && b <= 1023 && vbin[b];
    endfunction

    // valid and in the run of bin centre, so each run of a zoom point is searched on its own
    function bit valid_near(dv_cfg_t c, int b, int centre);
      return valid_bin(c, b) && run_of[b] == run_of[centre];
    endfunction

    // time bins, runs and fold bins of the buffer bins of one channel
    function void map_channel(dv_point p, int ch);
      bit [15:0] m = point_mask(p, ch);
      int s = 0;
      int run = -1;
      int last = -2;
      for (int b = 0; b < 1024; b++) begin
        tbin_of[b] = p.zoom ? -1 : b;
        run_of[b] = p.zoom ? -1 : 0;
        fold_of[b] = 0;
      end
      if (!p.zoom) return;
      for (int q = 0; q < 16; q++) begin
        if (!m[q]) continue;
        if (q != last + 1) run++;
        for (int o = 0; o < 128; o++) begin
          tbin_of[128*s+o] = 128 * q + o;
          run_of[128*s+o] = run;
        end
        fold_of[128*s] = (q != last + 1);
        last = q;
        s++;
      end
    endfunction

    // working count in 1/16 count
    function longint cval(dv_point p, int ch, int b);
      return cw[b];
    endfunction

    // fine count in 1/256 count
    function longint cfval(dv_point p, int ch, int b);
      return cfw[b];
    endfunction

    // lrp_log: -ln(x / 2^16) with out_frac fractional bits, out_w bits wide

    function void log_table();
      for (int i = 0; i <= 64; i++)
      log_b[i] = int'($floor($ln(1.0 + real'(i) / 64.0) / $ln(2.0) * 65536.0 + 0.5));
    endfunction

    function longint neg_ln(longint x, int out_frac = LOG_OUT_FRAC, int out_w = LOG_OUT_W);
      longint e;
      longint m;
      longint f;
      longint idx;
      longint st;
      longint t;
      longint q;
      longint z;
      longint y;
      longint y_max = (longint'(1) << out_w) - 1;
      int p;
      if (x == 0) return y_max;
      if (x >= 65536) begin
        e = 0;
        m = 0;
      end else begin
        p = 15;
        while (!x[p]) p--;
        e = 16 - p;
        f = (x << e) - 65536;
        m = f;
      end
      idx = m >> 10;
      st = m & 1023;
      t = log_b[idx] + (((log_b[idx+1] - log_b[idx]) * st + 512) >> 10);
      q = (t * 45426) >> 12;
      z = e * 726817 + (longint'(1) << (19 - out_frac)) - q;
      y = z >> (20 - out_frac);
      return (y > y_max) ? y_max : y;
    endfunction

    // shots of the pile-up correction and the walk index
    function int point_shots(dv_point p);
      return p.zoom ? p.n_fine : p.cfg.shots;
    endfunction

    // pile-up stage: working and fine counts, floor bins and saturation of one channel
    function void working_counts(dv_point p, int ch);
      longint run = 0;
      longint n = point_shots(p);
      any_floor = 0;
      any_csat = 0;
      map_channel(p, ch);
      for (int b = 0; b < 1024; b++) begin
        longint hh = p.h[ch][b];
        longint d = n - run;
        floor_bin[b] = 0;
        if (p.cfg.mode == 0 || p.cfg.pileup == 0) begin
          cw[b] = hh << 4;
          cfw[b] = hh << 8;
        end else begin
          if (d <= 0) begin
            cw[b] = 0;
            cfw[b] = 0;
          end else if (hh >= d) begin
            cw[b] = 65535;
            cfw[b] = CF_MAX;
            any_csat = 1;
          end else begin
            longint x = ((d - hh) * 65536) / d;
            longint pp = n * neg_ln(x);
            longint c = (pp + (1 << 11)) >> 12;
            longint cf = (pp + (1 << 7)) >> 8;
            cw[b] = (c > 65535) ? 65535 : c;
            cfw[b] = (cf > CF_MAX) ? CF_MAX : cf;
          end
          // the bins of unused segments are never floor bins
          if (d < p.cfg.ns_floor && !(p.zoom && run_of[b] < 0)) begin
            floor_bin[b] = 1;
            any_floor = 1;
          end
        end
        run += hh;
      end
      for (int b = 0; b < 1024; b++) begin
        if (!p.zoom) vbin[b] = b >= p.cfg.gate_lo && b <= p.cfg.gate_hi && !floor_bin[b];
        else
          vbin[b] = run_of[b] >= 0 && tbin_of[b] >= p.cfg.gate_lo && tbin_of[b] <= p.cfg.gate_hi &&
              !floor_bin[b] && !(p.cfg.mode && fold_of[b]);
      end
    endfunction

    function longint isqrt(longint x);
      longint lo = 0;
      longint hi = 1 << 22;
      while (lo < hi) begin
        longint mid = (lo + hi + 1) / 2;
        if (mid * mid <= x) lo = mid;
        else hi = mid - 1;
      end
      return lo;
    endfunction

    // floor division for signed values
    function longint fdiv(longint a, longint b);
      longint q = a / b;
      if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
      return q;
    endfunction

    // a window bin of the echo at bin centre that enters the sums
    function bit used_bin(dv_cfg_t c, int b, int centre, int w);
      return valid_near(c, b, centre) && b - centre >= -w && b - centre <= w;
    endfunction

    // residual term r'_f in 1/256 count times LSB
    function longint rq(dv_point p, int ch, int b);
      longint h = p.h[ch][b];
      longint r = p.r[ch][b];
      longint m;
      if (p.cfg.mode == 0) return 256 * r;
      if (h == 0) m = 0;
      else if (r >= 32 * h) m = 2047;
      else m = (64 * r) / h;
      return (m * cfval(p, ch, b)) / 64;
    endfunction

    // sgn(x) * floor((k |x| + s) / (2 s))
    function longint round_div(longint x, longint k, longint s);
      longint a = (x < 0) ? -x : x;
      longint q = (k * a + s) / (2 * s);
      return (x < 0) ? -q : q;
    endfunction

    // window value v_d in 1/1024 count
    function longint vval(dv_point p, int ch, int b, longint bsum);
      return 4 * cfval(p, ch, b) - bsum;
    endfunction

    // 8 s1x2 / s0 rounded half away from zero, both cut until s0 fits 22 bits
    function longint centre_offset(longint s1x2, longint s0);
      longint a = (s1x2 < 0) ? -s1x2 : s1x2;
      int j = 0;
      longint s0j;
      longint q;
      while ((s0 >> j) >= (longint'(1) << 22)) j++;
      s0j = s0 >> j;
      q = (((8 * a) >> j) + (s0j >> 1)) / s0j;
      return (s1x2 < 0) ? -q : q;
    endfunction

    function void centroid(dv_point p, int ch, int w, longint bsum, dv_echo e);
      int pos = e.bin;
      longint s0 = 0;
      longint dd = 0;
      longint rr = 0;
      longint mm = 0;
      longint t;
      longint t_max = p.zoom ? (1 << 21) - 1 : (1 << 20) - 1;
      for (int d = -w; d <= w; d++) begin
        int b = pos + d;
        if (!used_bin(p.cfg, b, pos, w)) continue;
        s0 += vval(p, ch, b, bsum);
        dd += d * cfval(p, ch, b);
        rr += rq(p, ch, b);
        mm += 64 * d + 31;
      end
      e.s0 = s0;
      e.s1x2 = 256 * dd + 8 * rr - mm * bsum;
      if (s0 <= 0) begin
        e.dropped = 1;
        e.time16 = 0;
        e.sig = 0;
        e.width = 0;
        return;
      end
      if (s0 >= (1 << 22)) note("centroid_cut_divisor");
      t = 512 * longint'(e.pos) + centre_offset(e.s1x2, s0);
      if (t < 0) t = 0;
      if (t > t_max) t = t_max;
      e.time16 = t;
      e.sig = ((s0 >> 10) > 65535) ? 65535 : (s0 >> 10);
      e.width = fwhm(p, ch, pos, w, bsum);
    endfunction

    // one edge of the full width at half maximum, in 1/16 LSB
    function longint half_edge(dv_point p, int ch, int pos, int w, longint bsum, int dir, longint v0);
      longint vprev = v0;
      for (int k = 1; k <= w; k++) begin
        int b = pos + dir * k;
        longint v;
        if (!used_bin(p.cfg, b, pos, w)) return 512 * (k - 1);
        v = vval(p, ch, b, bsum);
        if (2 * v < v0) return 512 * (k - 1) + (512 * (2 * vprev - v0)) / (2 * (vprev - v));
        vprev = v;
      end
      return 512 * w;
    endfunction

    function int fwhm(dv_point p, int ch, int pos, int w, longint bsum);
      longint v0;
      if (!used_bin(p.cfg, pos, pos, w)) return 0;
      v0 = vval(p, ch, pos, bsum);
      if (v0 <= 0) return 0;
      return int'(half_edge(p, ch, pos, w, bsum, 1, v0) + half_edge(p, ch, pos, w, bsum, -1, v0));
    endfunction

    // table row interpolation with 4 extra fractional bits
    function longint interp_row(int v0, int v1, int w, int sh);
      return ((longint'(v0) <<< sh) + longint'(v1 - v0) * w) * 16 >>> sh;
    endfunction

    function void coeffs(dv_point p, int ch, output longint off4, output longint gain4);
      int sh = p.cfg.t_shift;
      int d = p.temp - p.cfg.t_base;
      int k;
      int w;
      if (d < 0) begin
        k = 0;
        w = 0;
      end else if (d >= (15 << sh)) begin
        k = 15;
        w = 0;
      end else begin
        k = d >> sh;
        w = d & ((1 << sh) - 1);
      end
      if (k == 15) begin
        off4 = longint'(p.tbl.offset(ch, 15)) * 16;
        gain4 = longint'(p.tbl.gain_dev(ch, 15)) * 16;
      end else begin
        off4 = interp_row(p.tbl.offset(ch, k), p.tbl.offset(ch, k + 1), w, sh);
        gain4 = interp_row(p.tbl.gain_dev(ch, k), p.tbl.gain_dev(ch, k + 1), w, sh);
      end
    endfunction

    function bit temp_clamped(dv_point p);
      int d = p.temp - p.cfg.t_base;
      if (d < 0) note("temp_below_table");
      else if (d > (15 << p.cfg.t_shift)) note("temp_above_table");
      else if (d == (15 << p.cfg.t_shift)) note("temp_last_breakpoint");
      else if ((d & ((1 << p.cfg.t_shift) - 1)) == 0) note("temp_on_breakpoint");
      else note("temp_between_breakpoints");
      return (d < 0) || (d > (15 << p.cfg.t_shift));
    endfunction

    // walk correction in 1/256 LSB
    function longint walk(dv_point p, int sig);
      longint u = (16 * longint'(sig)) / point_shots(p);
      longint j = u >> p.cfg.walk_shift;
      longint w = u & ((1 << p.cfg.walk_shift) - 1);
      longint a;
      longint b;
      if (j >= 31) return 16 * longint'(p.tbl.walk(31));
      a = p.tbl.walk(j);
      b = p.tbl.walk(j + 1);
      return 16 * a + fdiv(16 * (b - a) * w, 1 << p.cfg.walk_shift);
    endfunction

    function void reference(dv_point p);
      longint nom4[2];
      longint g4;
      for (int i = 0; i < 2; i++) begin
        int ch = 64 + i;
        int best = -1;
        int bestv = -1;
        coeffs(p, ch, nom4[i], g4);
        for (int b = p.cfg.ref_lo; b <= p.cfg.ref_hi; b++) begin
          if (int'(p.h[ch][b]) > bestv) begin
            bestv = p.h[ch][b];
            best = b;
          end
        end
        p.have_ref[i] = 0;
        p.ref_time[i] = 0;
        if (bestv >= p.cfg.ref_min && bestv >= 1 && !p.ecc_marked[ch]) begin
          longint hh = 0;
          longint sd = 0;
          longint sr = 0;
          longint x;
          longint t;
          for (int d = -1; d <= 1; d++) begin
            int b = best + d;
            if (b < p.cfg.ref_lo || b > p.cfg.ref_hi || b < 0 || b > 1023) continue;
            hh += p.h[ch][b];
            sd += d * longint'(p.h[ch][b]);
            sr += p.r[ch][b];
          end
          x = 32 * sd + sr;
          t = 512 * best + round_div(x, 32, hh);
          if (t < 0) t = 0;
          if (t > (1 << 20) - 1) t = (1 << 20) - 1;
          p.have_ref[i] = 1;
          p.ref_time[i] = t;
        end
      end
      p.nom4[0] = nom4[0];
      p.nom4[1] = nom4[1];
      p.ref_lost = 0;
      if (p.have_ref[0] && p.have_ref[1])
        p.t_ref = fdiv(longint'(p.ref_time[0]) + p.ref_time[1], 2);
      else if (p.have_ref[0]) p.t_ref = p.ref_time[0] + fdiv(nom4[1] - nom4[0], 32);
      else if (p.have_ref[1]) p.t_ref = p.ref_time[1] + fdiv(nom4[0] - nom4[1], 32);
      else begin
        p.ref_lost = 1;
        p.t_ref = fdiv(nom4[0] + nom4[1], 32);
      end
      p.t_nom = fdiv(nom4[0] + nom4[1], 32);
      note($sformatf("reference_%0d%0d", p.have_ref[0], p.have_ref[1]));

      // drift filter on the deviation from the nominal reference time, in sweep order, which is point order
      p.drift = 0;
      p.t_use = p.t_ref;
      if (!p.cfg.track || p.factory) track_valid = 0;
      else if (!p.ref_lost && !p.ecc_all) begin
        longint e = longint'(p.t_ref) - p.t_nom;
        longint d;
        if (p.tbl != track_tbl) begin
          if (track_valid) note("track_epoch_restart");
          track_valid = 0;
        end
        track_tbl = p.tbl;
        if (!track_valid) begin
          track_f = 4096 * e;
          track_valid = 1;
        end else track_f = track_f + ((4096 * e - track_f) >>> p.cfg.track_shift);
        d = (track_f + 2048) >>> 12;
        p.t_use = p.t_nom + int'(d);
        if (d < 0) d = -d;
        p.drift = d > p.cfg.track_margin;
        if (p.drift) int_must[IRQ_DRIFT] = 1;
      end
    endfunction

    // local sum of a block, its valid bins scaled to 64, or -1 below 16 valid bins
    function longint local_sum(longint block_sum, int valid_count);
      longint recip;
      if (valid_count < 16) return -1;
      recip = 524288 / valid_count;
      return (block_sum * recip + 4096) >> 13;
    endfunction

    // threshold of an entry from the largest local sum of its own block and its neighbours in its run, never below B
    function longint local_threshold(dv_point p, dv_cfg_t c, int bin, longint bsum, longint block_local[16]);
      int j = bin / 64;
      longint level = bsum;
      for (int k = j - 1; k <= j + 1; k++) begin
        int upper = (k > j) ? k : j;
        if (k < 0 || k > 15 || block_local[k] < 0) continue;
        if (p.zoom && k != j && fold_of[64*upper]) begin
          note("local_neighbour_other_run");
          continue;
        end
        if (block_local[k] > level) begin
          level = block_local[k];
          note(k == j ? "local_level_own_block" : "local_level_neighbour");
        end
      end
      if (level > bsum) note("local_level_raised");
      return level + ((c.k * isqrt(level * 1024)) >> 4);
    endfunction

    function void channel(dv_point p, int ch);
      dv_cfg_t c = p.cfg;
      longint f[1024];
      longint bsum;
      bit no_block = 1;
      longint q;
      longint thr;
      longint tapsum = 0;
      dv_echo list[$];
      dv_echo kept[$];
      bit sat = 0;
      longint block_local[16];

      working_counts(p, ch);

      // local sums over the valid bins of every block
      for (int j = 0; j < 16; j++) begin
        longint s = 0;
        int n = 0;
        for (int b = 64 * j; b < 64 * j + 64; b++)
        if (vbin[b]) begin
          s += cval(p, ch, b);
          n++;
        end
        block_local[j] = local_sum(s, n);
        if (p.local_thr && n >= 16 && n < 64) note("local_block_scaled");
      end

      // background, in a zoom point from the blocks whose bins are all valid
      bsum = 0;
      for (int j = 0; j < 16; j++) begin
        longint s = 0;
        bit fl = 0;
        if (!p.zoom && (64 * j < c.gate_lo || 64 * j + 63 > c.gate_hi)) continue;
        for (int b = 64 * j; b < 64 * j + 64; b++) fl |= p.zoom ? !vbin[b] : floor_bin[b];
        if (fl) continue;
        for (int b = 64 * j; b < 64 * j + 64; b++) s += cval(p, ch, b);
        if (no_block || s < bsum) bsum = s;
        no_block = 0;
      end
      if (no_block) bsum = 0;
      p.bsum[ch] = bsum;
      q = isqrt(bsum * 1024);
      thr = bsum + ((c.k * q) >> 4);
      foreach (c.taps[k]) tapsum += c.taps[k];

      // matched filter
      for (int b = 0; b < 1024; b++) begin
        f[b] = 0;
        for (int k = 0; k < 8; k++) begin
          int x = b + k - 3;
          if (valid_near(c, x, b)) f[b] += c.taps[k] * cval(p, ch, x);
        end
        if (p.h[ch][b] == 1023) sat = 1;
      end
      if (p.zoom && p.coarse_sat[ch]) sat = 1;

      // capture of local maxima, positions in time bins
      for (int b = p.zoom ? 0 : c.gate_lo; b <= (p.zoom ? 1023 : c.gate_hi); b++) begin
        // a maximum must have some height, so an empty channel yields no candidate
        bit is_max = valid_bin(c, b) && f[b] > 0;
        bit weaker = 0;
        int t = tbin_of[b];
        if (valid_near(c, b - 1, b) && !(f[b] >= f[b-1])) is_max = 0;
        if (valid_near(c, b + 1, b) && !(f[b] > f[b+1])) is_max = 0;
        if (!is_max) continue;
        foreach (list[i]) if (t - list[i].pos <= c.pulse_width && list[i].f >= f[b]) weaker = 1;
        if (weaker) continue;
        for (int i = list.size() - 1; i >= 0; i--)
        if (t - list[i].pos <= c.pulse_width) list.delete(i);
        if (list.size() == CANDIDATES) note("candidate_list_full");
        if (list.size() < CANDIDATES) begin
          dv_echo e = new();
          e.pos = t;
          e.bin = b;
          e.f = f[b];
          list.push_back(e);
        end else begin
          int wi = 0;
          foreach (list[i])
          if (list[i].f < list[wi].f || (list[i].f == list[wi].f && list[i].pos > list[wi].pos))
            wi = i;
          if (f[b] > list[wi].f) begin
            list[wi].pos = t;
            list[wi].bin = b;
            list[wi].f = f[b];
          end
        end
      end

      // threshold and rank, the strongest first and the earlier bin first among equals
      foreach (list[i])
      list[i].thr = p.local_thr ? local_threshold(p, c, list[i].bin, bsum, block_local) : thr;
      for (int i = list.size() - 1; i >= 0; i--)
      if (64 * list[i].f < list[i].thr * tapsum) begin
        if (64 * list[i].f >= thr * tapsum) begin
          p.local_rejects++;
          local_rejects++;
          note(list[i].bin % 64 == 0 || list[i].bin % 64 == 63 ? "local_reject_block_edge" : "local_reject");
        end
        list.delete(i);
      end
      for (int i = 0; i < list.size(); i++)
      for (int j = i + 1; j < list.size(); j++)
      if (list[j].f > list[i].f || (list[j].f == list[i].f && list[j].pos < list[i].pos)) begin
        dv_echo t = list[i];
        list[i] = list[j];
        list[j] = t;
      end
      foreach (list[i]) begin
        list[i].rank = i;
        list[i].support = 0;
        list[i].pass = 1;
        list[i].removed = 0;
        if (i < c.echoes) kept.push_back(list[i]);
      end
      list.sort() with (item.pos);
      kept.sort() with (item.pos);
      if (list.size() > c.echoes) note("candidates_past_echoes");

      // centroid and calibration of every candidate
      foreach (kept[i]) begin
        string m = c.mode ? "fp" : "me";
        if (kept[i].pos == 0) note("echo_at_bin_0");
        if (kept[i].pos == 1023) note("echo_at_bin_1023");
        if (kept[i].pos == c.gate_lo && c.gate_lo > 0) note({"echo_at_gate_lo_", m});
        if (kept[i].pos == c.gate_hi && c.gate_hi < 1023) note({"echo_at_gate_hi_", m});
        if (i > 0 && kept[i].pos - kept[i-1].pos <= c.pulse_width + 1) note("echoes_closest");
        if (p.zoom) zoom_echo_notes(p, ch, kept[i]);
      end
      foreach (list[i]) begin
        centroid(p, ch, c.window, bsum, list[i]);
        if (!list[i].dropped) calibrate(p, ch, list[i]);
      end
      p.echoes[ch] = kept;
      p.cands[ch] = list;
      p.no_block[ch] = no_block;
      p.sat[ch] = sat;
      p.floor_hit[ch] = any_floor;
      p.pileup_sat[ch] = any_csat;
      if (kept.size() >= 3) note("three_or_more_echoes");
      if (any_floor) note("floor_bin");
      if (any_csat) note("pileup_saturated");
      void'(echo_cut(p, ch));
      format(p, ch);
    endfunction

    // coincidence filter

    // range16 saturated to 22 bits
    function longint coinc_range(dv_echo e);
      longint r = e.range16;
      if (r < -(longint'(1) << 21)) return -(longint'(1) << 21);
      if (r > (longint'(1) << 21) - 1) return (longint'(1) << 21) - 1;
      return r;
    endfunction

    // a present neighbour record supports e when one of its candidates lies within 16 WINDOW
    function bit supports(dv_echo list[$], dv_echo e, int window, string kind);
      longint closest = -1;
      foreach (list[i]) begin
        longint d;
        if (list[i].dropped) continue;
        d = coinc_range(e) - coinc_range(list[i]);
        if (d < 0) d = -d;
        if (closest < 0 || d < closest) closest = d;
      end
      if (closest == 16 * window) note({"coinc_", kind, "_at_window"});
      if (closest == 16 * window + 1) note({"coinc_", kind, "_window_plus_one"});
      if (closest >= 0 && closest <= 16 * window) begin
        note({"coinc_", kind, "_support"});
        return 1;
      end
      return 0;
    endfunction

    // support and pass of every candidate of the point, from the whole lists of this point and of the previous
    // one, then the cut and the records of every channel
    function void coinc(dv_point p);
      dv_cfg_t c = p.cfg;
      dv_point prev = coinc_last;
      p.has_prev = !p.run_first && prev != null && !prev.zoom_short;
      if (p.run_first) note("coinc_first_point");
      else if (prev != null && prev.zoom_short) note("coinc_after_zoom_short");
      // support and pass matter only to a point with the filter on
      if (c.coinc_en)
      for (int ch = 0; ch < 64; ch++)
      foreach (p.cands[ch][i]) begin
        dv_echo e = p.cands[ch][i];
        int n = 0;
        if (e.dropped) continue;
        if (c.coinc_space)
          for (int s = -1; s <= 1; s += 2) begin
            if (ch + s < 0 || ch + s > 63) begin
              n++;
              note("coinc_absent_edge");
            end else n += ecc_supports(p, ch + s, e, c.coinc_window, "space");
          end
        if (c.coinc_prev) begin
          if (!p.has_prev) n++;
          else n += ecc_supports(prev, ch, e, c.coinc_window, "prev");
        end
        if (c.coinc_diag)
          for (int s = -1; s <= 1; s += 2) begin
            if (ch + s < 0 || ch + s > 63 || !p.has_prev) begin
              n++;
              if (p.has_prev) note("coinc_diag_absent_edge");
            end else n += ecc_supports(prev, ch + s, e, c.coinc_window, "diag");
          end
        e.support = n;
        e.pass = (n >= c.coinc_need) || (c.coinc_strong != 0 && e.sig >= c.coinc_strong);
        if (c.coinc_en && n < c.coinc_need && e.pass) note("coinc_strong_pass");
        if (c.coinc_en && n < c.coinc_need && !e.pass && c.coinc_strong != 0) note("coinc_strong_short");
      end
      for (int ch = 0; ch < 64; ch++) begin
        int removed = echo_cut(p, ch);
        if (c.coinc_en) begin
          p.coinc_removed += removed;
          coinc_drops += removed;
        end
        format(p, ch);
      end
      coinc_last = p;
    endfunction

    // the cut to ECHOES in rank order, into p.reported; returns the candidates removed by the filter
    function int echo_cut(dv_point p, int ch);
      dv_cfg_t c = p.cfg;
      dv_echo ranked[$] = p.cands[ch];
      int k = 0;
      int removed = 0;
      bit late_keep = 0;
      ranked.sort() with (item.rank);
      p.reported[ch].delete();
      foreach (ranked[i]) begin
        dv_echo e = ranked[i];
        e.removed = 0;
        if (e.dropped) begin
          if (k < c.echoes) k++;
        end else if (c.coinc_en && c.coinc_drop && !e.pass) begin
          e.removed = 1;
          removed++;
          if (k >= c.echoes) note("coinc_removed_past_cut");
        end else if (k < c.echoes) begin
          k++;
          p.reported[ch].push_back(e);
          if (e.rank >= c.echoes) late_keep = 1;
        end
      end
      if (late_keep) note("coinc_slot_taken_by_lower_rank");
      if (removed > 0 && p.reported[ch].size() == 0) note("coinc_channel_emptied");
      p.reported[ch].sort() with (item.pos);
      return removed;
    endfunction

    // scenario notes of a zoom echo
    function void zoom_echo_notes(dv_point p, int ch, dv_echo e);
      if (e.pos > 1023) note("zoom_echo_beyond_1023");
      if (e.pos >= 1792) note("zoom_echo_last_two_pages");
      if (e.bin % 128 == 0 && !fold_of[e.bin]) note("zoom_echo_on_continued_segment");
      if (e.bin % 128 == 0 || e.bin % 128 == 127) note("zoom_echo_on_page_edge");
    endfunction

    // dt saturation, one bit wider in a zoom point
    function longint clamp_dt(dv_point p, longint dt);
      longint lim = p.zoom ? (longint'(1) << 21) : (longint'(1) << 20);
      if (dt < -lim) return -lim;
      if (dt > lim - 1) return lim - 1;
      return dt;
    endfunction

    function void calibrate(dv_point p, int ch, dv_echo e);
      longint off4;
      longint g4;
      longint dt;
      longint x;
      coeffs(p, ch, off4, g4);
      dt = clamp_dt(p, longint'(e.time16) - p.t_use);
      x = 16 * dt + fdiv(g4 * dt, 1 << 19) - off4 - walk(p, e.sig);
      e.range16 = fdiv(x + 8, 16);
    endfunction

    function void put(dv_point p, int ch, int at, int n, longint v);
      for (int i = 0; i < n; i++) p.rec[ch][at+i] = v[8*i+:8];
    endfunction

    // the record of a channel from its cut
    function void format(dv_point p, int ch);
      bit [15:0] flags = 0;
      int n = 0;
      int k = 0;
      bit dropped = 0;
      bit coinc_drop = 0;
      dv_echo ranked[$] = p.cands[ch];
      longint bg = p.bsum[ch] >> 6;
      ranked.sort() with (item.rank);
      foreach (ranked[i]) begin
        if (ranked[i].removed) coinc_drop = 1;
        else if (k < p.cfg.echoes) begin
          k++;
          if (ranked[i].dropped) dropped = 1;
        end
      end
      foreach (p.rec[ch][i]) p.rec[ch][i] = 0;
      foreach (p.reported[ch][i]) begin
        dv_echo e = p.reported[ch][i];
        bit [31:0] t = e.time16;
        if (p.cfg.coinc_en) t = t | (32'(e.support) << 28) | (32'(e.pass) << 31);
        put(p, ch, 16 + 12 * n, 4, e.range16);
        put(p, ch, 20 + 12 * n, 4, t);
        put(p, ch, 24 + 12 * n, 2, e.sig);
        put(p, ch, 26 + 12 * n, 2, e.width);
        n++;
      end
      flags[0] = p.ref_lost;
      flags[1] = (p.ref_missing != 0) || (p.ref_double != 0);
      flags[2] = p.temp_clamped;
      flags[3] = p.drift;
      flags[4] = p.sat[ch];
      flags[5] = p.no_block[ch];
      flags[6] = dropped;
      flags[7] = p.tag_err;
      flags[8] = p.marker_err;
      flags[9] = p.event_err;
      flags[12] = p.factory;
      flags[13] = p.zoom_short;
      flags[10] = p.pileup_sat[ch];
      flags[11] = p.floor_hit[ch];
      flags[14] = coinc_drop;
      put(p, ch, 0, 4, p.num);
      put(p, ch, 4, 2, flags);
      p.rec[ch][6] = ch;
      p.rec[ch][7] = n;
      put(p, ch, 8, 2, p.temp);
      put(p, ch, 10, 2, (bg > 65535) ? 65535 : bg);
      p.rec[ch][12] = (p.ref_missing > 255) ? 255 : p.ref_missing;
      p.rec[ch][13] = (p.ref_double > 255) ? 255 : p.ref_double;
      if (p.zoom) put(p, ch, 14, 2, p.n_fine);
      ecc_flags(p, ch);
    endfunction

    function void process(dv_point p);
      if (p.tbl == null) return;
      ecc_point(p);
      p.temp_clamped = temp_clamped(p);
      reference(p);
      for (int ch = 0; ch < 64; ch++) channel(p, ch);
      coinc(p);
      if (p.factory) factory_point(p);
    endfunction

    // factory run


    function void factory_point(dv_point p);
      int sh = p.cfg.t_shift;
      int d = p.temp - p.cfg.t_base;
      int k;
      if (fact_first) begin
        foreach (fact_sum[i]) begin
          fact_sum[i] = 0;
          fact_cnt[i] = 0;
        end
        fact_n = 0;
        fact_k_changed = 0;
      end
      if (d < 0) k = 0;
      else begin
        k = (d + ((1 << sh) >> 1)) >> sh;
        if (k > 15) k = 15;
      end
      if (fact_first) fact_k = k;
      else if (k != fact_k) fact_k_changed = 1;
      fact_first = 0;
      if (!p.ref_lost && !p.ecc_all) begin
        fact_n++;
        for (int ch = 0; ch < 64; ch++) begin
          int best = -1;
          foreach (p.echoes[ch][i])
          if (!p.echoes[ch][i].dropped && (best < 0 || p.echoes[ch][i].sig > p.echoes[ch][best].sig))
            best = i;
          if (best >= 0 && !p.hist_ecc[ch] && !p.cal_ecc[ch]) begin
            dv_echo e = p.echoes[ch][best];
            longint off4;
            longint g4;
            longint dt;
            coeffs(p, ch, off4, g4);
            dt = clamp_dt(p, longint'(e.time16) - p.t_use);
            fact_sum[ch] += fdiv(16 * dt + fdiv(g4 * dt, 1 << 19) - walk(p, e.sig) + 8, 16);
            fact_cnt[ch]++;
          end
        end
        for (int i = 0; i < 2; i++)
        if (p.have_ref[i]) begin
          fact_sum[64+i] += p.ref_time[i];
          fact_cnt[64+i]++;
        end
      end
      if (p.factory_last) begin
        fact_fail = '1;
        if (!fact_k_changed) begin
          for (int ch = 0; ch < 66; ch++) begin
            longint m;
            fact_fail[ch] = (fact_cnt[ch] == 0) || (2 * fact_cnt[ch] < fact_n);
            if (fact_fail[ch]) continue;
            m = fdiv(fact_sum[ch], fact_cnt[ch]);
            if (ch < 64) m = m - 16 * longint'(regs[REG_CAL_TARGET][15:0]);
            if (m > 32767) m = 32767;
            if (m < -32768) m = -32768;
            fact_offset[ch] = m;
          end
        end
        fact_pending = 1;
      end
    endfunction

    // the results reach the active table when the run is seen to end

    function void factory_done();
      if (!fact_pending) return;
      fact_pending = 0;
      fact_done_cycle = now;
      fact_busy = 0;
      if (fact_k_changed) begin
        int_must[IRQ_CAL_ERR] = 1;
        fact_err = 1;
        return;
      end
      ecc_factory_fail();
      // a group that writes no offset leaves the table, and so its epoch, as it was
      if (fact_fail != '1) active = ecc_table_copy(active);
      for (int ch = 0; ch < 66; ch++)
      if (!fact_fail[ch]) active.w[16*ch+fact_k][15:0] = fact_offset[ch][15:0];
      int_must[IRQ_CAL_DONE] = 1;
    endfunction

    // memory protection

    // the test's plan for the point
    function void ecc_point(dv_point p);
      p.ecc_marked = ecc_hist_plan.exists(p.num) ? ecc_hist_plan[p.num] : '0;
      p.ecc_cal = 0;
      p.ecc_cal_all = 0;
      p.hist_ecc = 0;
      p.cal_ecc = 0;
      foreach (ecc_table_ue[i])
      if (ecc_table_ue[i].tbl == p.tbl && ecc_table_ue[i].cycle < p.start_cycle &&
          ecc_snapshot_reads(p, ecc_table_ue[i].word)) begin
        if (ecc_table_ue[i].word >= 16 * 64) p.ecc_cal_all = 1;
        else p.ecc_cal[ecc_table_ue[i].word/16] = 1;
      end
      p.ecc_all = p.ecc_cal_all || p.ecc_marked[65:64] != 0;
      if (p.ecc_marked[65:64] != 0) note("ecc_reference_marked");
      if (p.ecc_all) note("ecc_all_channel_point");
    endfunction

    // a neighbour record of a channel marked in its own point is absent and supports every candidate
    function bit ecc_supports(dv_point q, int nb, dv_echo e, int window, string kind);
      if (q.ecc_marked[nb]) begin
        note({"ecc_coinc_", kind, "_marked"});
        return 1;
      end
      return supports(q.cands[nb], e, window, kind);
    endfunction

    // HIST_ECC: the channel or a reference channel marked, or with the filter on a candidate the centroid kept and
    // an enabled neighbour record of a marked channel
    function bit ecc_hist_flag(dv_point p, int ch);
      dv_cfg_t c = p.cfg;
      dv_point prev = coinc_last;
      bit listed = 0;
      if (p.ecc_marked[ch] || p.ecc_marked[65:64] != 0) return 1;
      foreach (p.cands[ch][i]) if (!p.cands[ch][i].dropped) listed = 1;
      if (!c.coinc_en || !listed) return 0;
      if (c.coinc_space)
        for (int s = -1; s <= 1; s += 2) if (ch + s >= 0 && ch + s <= 63 && p.ecc_marked[ch+s]) return 1;
      if (!p.has_prev || prev == null) return 0;
      if (c.coinc_prev && prev.ecc_marked[ch]) return 1;
      if (c.coinc_diag)
        for (int s = -1; s <= 1; s += 2) if (ch + s >= 0 && ch + s <= 63 && prev.ecc_marked[ch+s]) return 1;
      return 0;
    endfunction

    // bits 3 and 4 of byte 7
    function void ecc_flags(dv_point p, int ch);
      p.hist_ecc[ch] = ecc_hist_flag(p, ch);
      p.cal_ecc[ch] = p.ecc_cal[ch] || p.ecc_cal_all;
      p.rec[ch][7][3] = p.hist_ecc[ch];
      p.rec[ch][7][4] = p.cal_ecc[ch];
      if (p.hist_ecc[ch] && !p.ecc_marked[ch] && p.ecc_marked[65:64] == 0) note("ecc_hist_from_neighbour");
    endfunction

    function void ecc_table_upset(lrp_table t, int word);
      ecc_table_ue_t u;
      u.tbl = t;
      u.word = word;
      u.cycle = now;
      ecc_table_ue.push_back(u);
    endfunction

    function bit ecc_table_word_ue(lrp_table t, int word);
      foreach (ecc_table_ue[i]) if (ecc_table_ue[i].tbl == t && ecc_table_ue[i].word == word) return 1;
      return 0;
    endfunction

    // row k of the snapshot table, whose rows k and min(k + 1, 15) of every channel and the walk words it reads
    function int ecc_snapshot_row(dv_point p);
      int sh = (p.cfg.t_shift > 8) ? 8 : p.cfg.t_shift;
      int d = p.temp - p.cfg.t_base;
      if (d < 0) return 0;
      if (d >= 15 << sh) return 15;
      return d >> sh;
    endfunction

    function bit ecc_snapshot_reads(dv_point p, int word);
      int k = ecc_snapshot_row(p);
      if (word >= 1056) return 1;
      return word % 16 == k || word % 16 == ((k < 15) ? k + 1 : 15);
    endfunction

    // a factory write whose read is uncorrectable leaves its word and fails its channel
    function void ecc_factory_fail();
      if (fact_k_changed) return;
      for (int ch = 0; ch < 66; ch++)
      if (ecc_table_word_ue(active, 16 * ch + fact_k)) begin
        fact_fail[ch] = 1;
        note("ecc_factory_word_kept");
      end
    endfunction

    // The group writes the copy in place, so its uncorrectable words stay in the new table too. Points that
    // started before the group keep the old table and its words.
    function lrp_table ecc_table_copy(lrp_table t);
      lrp_table c = t.copy();
      int n = ecc_table_ue.size();
      for (int i = 0; i < n; i++)
      if (ecc_table_ue[i].tbl == t) begin
        ecc_table_ue_t u = ecc_table_ue[i];
        u.tbl = c;
        ecc_table_ue.push_back(u);
      end
      return c;
    endfunction

    // expected dump word of one bin
    function bit [31:0] dump_word(dv_point p, int ch, int b);
      return {1'b0, p.r[ch][b], 6'b0, p.h[ch][b]};
    endfunction

    // expected byte i of the mask block of a zoom DUMP point
    function byte unsigned mask_byte(dv_point p, int i);
      bit [15:0] m = point_mask(p, i / 2);
      return m[8*(i%2)+:8];
    endfunction

  endclass

endpackage
