package lrp_pkg;

  // geometry
  localparam int unsigned EV_LANES = 4;
  localparam int unsigned RX_CHANNELS = 64;
  localparam int unsigned REF_CHANNELS = 2;
  localparam int unsigned CHANNELS = 66;
  localparam int unsigned RX_BANKS = 8;
  localparam int unsigned BANKS = 10;
  localparam int unsigned REF_BANK0 = 8;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SUBARRAYS = 4;
  localparam int unsigned BINS = 1024;
  localparam int unsigned PROC_LANES = 8;
  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned MAX_ECHOES = 4;
  localparam int unsigned CANDIDATES = 8;
  localparam int unsigned TAPS = 8;
  localparam int unsigned WIN_HALF = 3;
  localparam int unsigned WIN_BINS = 2 * WIN_HALF + 1;
  localparam int unsigned BG_BLOCKS = 16;
  localparam int unsigned BG_BLOCK_BINS = 64;
  localparam int unsigned BANK_FIFO_DEPTH = 32;
  localparam int unsigned BREAKPOINTS = 16;
  localparam int unsigned WALK_ENTRIES = 32;
  localparam int unsigned CLEAR_CYCLES = 2048;
  localparam int unsigned RX_SWEEP_CYCLES = SLOTS * BINS;

  // reset tree, one leaf per unit instance and one enable per group of handshake outputs
  localparam int unsigned RESET_LATENCY = 2;
  localparam int unsigned RST_INGRESS = 0;
  localparam int unsigned RST_HIST = 1;
  localparam int unsigned RST_MERGE = 2;
  localparam int unsigned RST_INTERP = 3;
  localparam int unsigned RST_REF = 4;
  localparam int unsigned RST_CAL = 5;
  localparam int unsigned RST_DMA = 6;
  localparam int unsigned RST_HEALTH = 7;
  localparam int unsigned RST_REGS = 8;
  localparam int unsigned RST_LANE = 9;
  localparam int unsigned RST_PER_LANE = 3;
  localparam int unsigned RST_ZOOM = RST_LANE + RST_PER_LANE * PROC_LANES;
  localparam int unsigned RST_COINC = RST_ZOOM + 1;
  localparam int unsigned RST_CODE = RST_COINC + 1;
  localparam int unsigned RST_XYZ = RST_CODE + 1;
  localparam int unsigned RST_LEAVES = RST_XYZ + 1;
  localparam int unsigned PORT_EVENTS = 0;
  localparam int unsigned PORT_AXI = 1;
  localparam int unsigned PORT_APB = 2;
  localparam int unsigned PORT_CODE = 3;
  localparam int unsigned PORT_GROUPS = 4;

  // long-range zoom
  localparam int unsigned TBIN_W = 11;
  localparam int unsigned TBINS = 2048;
  localparam int unsigned COARSE_BINS = 64;
  localparam int unsigned COARSE_W = 6;
  localparam int unsigned PICK_BINS = COARSE_BINS + 1;
  localparam int unsigned PICK_BIN_W = 7;
  localparam int unsigned PICK_CYCLES = 1024;
  localparam int unsigned PAGES = 16;
  localparam int unsigned PAGE_W = 4;
  localparam int unsigned PAGE_BINS = 128;
  localparam int unsigned PAGE_OFFS_W = 7;
  localparam int unsigned SEGMENTS = 8;
  localparam int unsigned SEG_W = 3;
  localparam int unsigned COARSE_SHOTS_W = 8;
  localparam int unsigned ZOOM_MIN_COARSE = 4;
  localparam int unsigned MASK_BLOCK_BYTES = 128;

  // field widths
  localparam int unsigned TS_W = 15;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned RES_W = 5;
  localparam int unsigned CH_W = 7;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned HITS_W = 3;
  localparam int unsigned LEVEL_W = 6;
  localparam int unsigned CNT_W = 10;
  localparam int unsigned RSUM_W = 15;
  localparam int unsigned HIST_W = CNT_W + RSUM_W;
  localparam int unsigned SHOTS_W = 9;
  localparam int unsigned POINT_W = 32;
  localparam int unsigned TEMP_W = 12;
  localparam int unsigned CAND_IDX_W = $clog2(CANDIDATES);
  localparam int unsigned CAND_RANK_W = $clog2(CANDIDATES);

  // working count c, unsigned, C_FRAC fractional bits
  localparam int unsigned C_W = 16;
  localparam int unsigned C_FRAC = 4;
  // fine count cf for the centroid, CF_FRAC fractional bits
  localparam int unsigned CF_W = 20;
  localparam int unsigned CF_FRAC = 8;
  localparam int unsigned TAP_W = 8;
  localparam int unsigned FILT_W = 27;
  // block sum of c over 64 bins, read as background in 1/1024 count per bin
  localparam int unsigned BSUM_W = 22;
  localparam int unsigned THR_W = 23;
  localparam int unsigned K_W = 8;
  localparam int unsigned PW_W = 4;

  // echo time, reference time and range, in 1/16 TDC LSB
  localparam int unsigned TIME_W = 21;
  localparam int unsigned DT_W = 22;
  localparam int unsigned RANGE_W = 32;
  localparam int unsigned SIG_W = 16;
  localparam int unsigned WIDTH_W = 16;

  // calibration table
  localparam int unsigned OFFS_W = 16;
  localparam int unsigned GDEV_W = 16;
  localparam int unsigned WALK_W = 16;
  localparam int unsigned GDEV_FRAC = 19;
  localparam int unsigned INTERP_EXTRA = 4;
  localparam int unsigned OFFS_I_W = OFFS_W + INTERP_EXTRA + 1;
  localparam int unsigned GDEV_I_W = GDEV_W + INTERP_EXTRA + 1;
  localparam int unsigned TBL_ROWS = CHANNELS * BREAKPOINTS;
  localparam int unsigned TBL_WORDS = TBL_ROWS + WALK_ENTRIES / 2;
  localparam int unsigned TBL_ADDR_W = 11;
  localparam int unsigned TBL_IMAGE_BYTES = TBL_WORDS * 4;

  // memory side
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned RECORD_BYTES = 64;
  localparam int unsigned RECORD_BEATS = RECORD_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned POINT_REC_BYTES = RX_CHANNELS * RECORD_BYTES;
  localparam int unsigned DUMP_BYTES = CHANNELS * BINS * 4;

  // cartesian transform
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned ANGLE_ROWS = RX_CHANNELS;
  localparam int unsigned ANGLE_ADDR_W = 6;
  localparam int unsigned ANGLE_IMAGE_BYTES = ANGLE_ROWS * 4;
  localparam int unsigned XYZ_RANGE_W = 22;
  localparam int unsigned XYZ_W = 32;
  localparam int unsigned SWAPS_W = 8;
  localparam int unsigned XYZ_LATENCY = 60;
  localparam int unsigned CORDIC_STEPS = 24;
  localparam int unsigned CORDIC_FRAC = 8;
  localparam int unsigned CORDIC_W = 32;
  localparam int unsigned CORDIC_ANGLE_W = 30;
  localparam int unsigned XYZ_GAIN_W = 31;
  localparam int unsigned XYZ_GAIN_SHIFT = 39;
  // 2^31 times the gain of 24 micro-rotations and its square
  localparam logic [XYZ_GAIN_W-1:0] XYZ_GAIN1 = 31'd1304065748;
  localparam logic [XYZ_GAIN_W-1:0] XYZ_GAIN2 = 31'd791897753;
  localparam int unsigned LONG_RECORD_BYTES = 2 * RECORD_BYTES;
  localparam int unsigned LONG_POINT_REC_BYTES = RX_CHANNELS * LONG_RECORD_BYTES;

  // coincidence filter
  localparam int unsigned COINC_NEED_W = 3;
  localparam int unsigned COINC_NEED_MAX = 5;
  localparam int unsigned COINC_WIN_W = 10;
  localparam int unsigned COINC_STRONG_W = 14;
  localparam int unsigned COINC_RANGE_W = 22;
  localparam int unsigned SUPPORT_W = 3;
  localparam int unsigned COINC_NEIGHBOURS = 5;
  localparam int unsigned TIME_SUPPORT_LSB = 28;
  localparam int unsigned TIME_PASS_BIT = 31;
  // channels in lrp_coinc at once, held to the record credits of the merge
  localparam int unsigned COINC_SLOTS = 4;
  localparam int unsigned COINC_DROP_INC_W = 4;

  typedef enum logic [0:0] {
    COINC_FLAG = 1'b0,
    COINC_DROP = 1'b1
  } coinc_action_e;

  // COINC_CFG as written, ENABLE in bit 0
  typedef struct packed {
    logic [COINC_STRONG_W-1:0] strong_min;
    logic [COINC_WIN_W-1:0] window;
    logic diag;
    logic prev;
    logic space;
    logic [COINC_NEED_W-1:0] need;
    coinc_action_e action;
    logic enable;
  } coinc_cfg_t;

  // candidate list of one channel as the filter compares it, entry r the candidate of rank r;
  // valid is clear for a rank the channel lacks and for a candidate dropped by the centroid
  typedef struct packed {
    logic [CANDIDATES-1:0] valid;
    logic [CANDIDATES-1:0][COINC_RANGE_W-1:0] rs;
  } coinc_list_t;

  localparam coinc_cfg_t COINC_CFG_RESET = '{
    strong_min: '0,
    window: COINC_WIN_W'(16),
    diag: 1'b0,
    prev: 1'b0,
    space: 1'b1,
    need: COINC_NEED_W'(2),
    action: COINC_FLAG,
    enable: 1'b0
  };

  // shot coding
  localparam int unsigned CODE_SPAN_W = 3;
  localparam int unsigned CODE_SEED_W = 8;
  localparam int unsigned CODE_DELAY_W = 7;
  localparam int unsigned CODE_LATENCY = 4;
  localparam logic [CODE_SPAN_W-1:0] CODE_SPAN_MIN = CODE_SPAN_W'(1);

  // CODE_CFG as written, ENABLE in bit 0
  typedef struct packed {
    logic [CODE_SEED_W-1:0] seed;
    logic [CODE_SPAN_W-1:0] span;
    logic enable;
  } code_cfg_t;

  localparam code_cfg_t CODE_CFG_RESET = '{seed: '0, span: CODE_SPAN_W'(7), enable: 1'b0};

  // local threshold: a root request of post-processing to its lane's root, and its answer
  localparam int unsigned LOCAL_REJECT_INC_W = $clog2(CANDIDATES + 1);

  // local sums: a block with at least LOCAL_MIN_BINS valid bins is scaled to 64 bins by
  // R(v) = floor(2^(LOCAL_SHIFT + 6) / v), U = (V R(v) + 2^(LOCAL_SHIFT - 1)) >> LOCAL_SHIFT
  localparam int unsigned LOCAL_MIN_BINS = 16;
  localparam int unsigned LOCAL_RECIP_W = 16;
  localparam int unsigned LOCAL_SHIFT = 13;
  localparam int unsigned VCOUNT_W = $clog2(BG_BLOCK_BINS + 1);

  typedef struct packed {
    logic valid;
    logic [CAND_IDX_W-1:0] tag;
    logic [BSUM_W-1:0] level;
  } root_req_t;

  typedef struct packed {
    logic valid;
    logic [CAND_IDX_W-1:0] tag;
    logic [THR_W-1:0] thr;
  } root_res_t;

  // event word {flags, tag, channel, timestamp}
  typedef struct packed {
    logic [1:0] flags;
    logic [TAG_W-1:0] tag;
    logic [CH_W-1:0] chan;
    logic [BIN_W-1:0] bin;
    logic [RES_W-1:0] res;
  } event_t;

  localparam int unsigned EV_FLAG_TDC_ERR = 0;
  localparam int unsigned EV_FLAG_TDC_DROP = 1;

  typedef enum logic [0:0] {
    MODE_MULTI_EVENT  = 1'b0,
    MODE_FIRST_PHOTON = 1'b1
  } acq_mode_e;

  typedef enum logic [0:0] {
    PILEUP_NONE   = 1'b0,
    PILEUP_COATES = 1'b1
  } pileup_e;

  typedef enum logic [0:0] {
    CAL_RUN = 1'b0,
    CAL_FACTORY = 1'b1
  } cal_mode_e;

  // bank update entry, hits in lane order, res[0] first
  typedef struct packed {
    logic fence;
    logic coarse;
    logic buf_sel;
    logic [SLOT_W-1:0] slot;
    logic [BIN_W-1:0] bin;
    logic [HITS_W-1:0] hits;
    logic [EV_LANES-1:0][RES_W-1:0] res;
  } upd_t;

  typedef struct packed {
    logic [CNT_W-1:0]  cnt;
    logic [RSUM_W-1:0] rsum;
  } bin_t;

  // sweep position shared by all lanes
  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] ctx;
    logic [SLOT_W-1:0] slot;
    logic [BIN_W-1:0] bin;
    logic first;
    logic last;
  } sweep_t;

  // page mask and coarse results of one receive channel, kept per buffer by lrp_zoom
  typedef struct packed {
    logic [PAGES-1:0] mask;
    logic coarse_sat;
    logic coarse_stuck;
  } zinfo_t;

  // time of a swept bin and its segment marks, per lane; a point without zoom has
  // tbin = bin and no marks
  typedef struct packed {
    logic [TBIN_W-1:0] tbin;
    logic run_start;
    logic unused;
  } zbin_t;

  // position of the pick sweep, shared by the eight receive banks; bin 0 is the
  // coarse fold bin and bin k + 1 coarse bin k
  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] ctx;
    logic buf_sel;
    logic [SLOT_W-1:0] slot;
    logic [PICK_BIN_W-1:0] bin;
    logic first;
    logic last;
  } pick_pos_t;

  // one bin on a processing lane after pile-up correction
  typedef struct packed {
    sweep_t pos;
    zbin_t z;
    logic [CNT_W-1:0] h;
    logic [RSUM_W-1:0] r;
    logic [C_W-1:0] c;
    logic [CF_W-1:0] cf;
    logic c_sat;
    logic floor_hit;
  } lane_bin_t;

  // per-channel background result
  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] ctx;
    logic [SLOT_W-1:0] slot;
    logic [BSUM_W-1:0] bsum;
    logic [THR_W-1:0] thr;
    logic no_block;
    logic [BG_BLOCKS-1:0][BSUM_W-1:0] blk_local;
    logic [BG_BLOCKS-1:0] blk_local_ok;
    logic [BG_BLOCKS-1:0] blk_run;
  } bg_res_t;

  // channel flags gathered on the lanes
  typedef struct packed {
    logic hist_ecc;
    logic pileup_sat;
    logic floor_hit;
    logic no_block;
    logic saturated;
  } ch_flags_t;

  // lane result item: one per candidate, or one empty item for a channel without candidates;
  // idx is the place in the channel's time order and rank the place in its order of f
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [CH_W-1:0] chan;
    logic last;
    logic has_echo;
    logic [CAND_IDX_W-1:0] idx;
    logic [CAND_RANK_W-1:0] rank;
    ch_flags_t flags;
    logic [BSUM_W-1:0] bsum;
    logic [TBIN_W-1:0] pos;
    logic [WIN_BINS-1:0] wvalid;
    logic [WIN_BINS-1:0][CNT_W-1:0] wh;
    logic [WIN_BINS-1:0][RSUM_W-1:0] wr;
    logic [WIN_BINS-1:0][CF_W-1:0] wc;
  } echo_cand_t;

  // window of an echo, kept in the window store of its lane
  typedef struct packed {
    logic [WIN_BINS-1:0] wvalid;
    logic [WIN_BINS-1:0][CNT_W-1:0] wh;
    logic [WIN_BINS-1:0][RSUM_W-1:0] wr;
    logic [WIN_BINS-1:0][CF_W-1:0] wc;
  } echo_win_t;

  // window store entry: bank by channel parity, slot by candidate
  typedef struct packed {
    logic bank;
    logic [$clog2(CANDIDATES)-1:0] slot;
  } win_ptr_t;

  // lane result item towards the merge, which reads the window when it forwards the item
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [CH_W-1:0] chan;
    logic last;
    logic has_echo;
    logic [CAND_IDX_W-1:0] idx;
    logic [CAND_RANK_W-1:0] rank;
    ch_flags_t flags;
    logic [BSUM_W-1:0] bsum;
    logic [TBIN_W-1:0] pos;
    win_ptr_t win;
  } echo_item_t;

  // measured candidate after lrp_interp
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [CH_W-1:0] chan;
    logic last;
    logic has_echo;
    logic dropped;
    logic [CAND_RANK_W-1:0] rank;
    ch_flags_t flags;
    logic [BSUM_W-1:0] bsum;
    logic [TIME_W-1:0] time16;
    logic [SIG_W-1:0] sig;
    logic [WIDTH_W-1:0] width;
  } echo_meas_t;

  // record flags: bits [15:0] go to FLAGS, hist_ecc and cal_ecc to bits 3 and 4 of byte 7
  typedef struct packed {
    logic cal_ecc;
    logic hist_ecc;
    logic no_angle;
    logic coinc_drop;
    logic zoom_short;
    logic factory;
    logic floor_hit;
    logic pileup_sat;
    logic event_err;
    logic marker_err;
    logic tag_err;
    logic echo_dropped;
    logic no_block;
    logic saturated;
    logic drift;
    logic temp_clamped;
    logic ref_fault;
    logic ref_lost;
  } rec_flags_t;

  // calibrated echo towards lrp_dma
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [CH_W-1:0] chan;
    logic last;
    logic has_echo;
    rec_flags_t flags;
    logic [BSUM_W-1:0] bsum;
    logic [7:0] ref_missing;
    logic [7:0] ref_double;
    logic [TIME_W-1:0] time16;
    logic [SIG_W-1:0] sig;
    logic [WIDTH_W-1:0] width;
    logic signed [RANGE_W-1:0] range16;
  } echo_rec_t;

  // calibrated candidate towards lrp_coinc: every candidate of a channel in time order,
  // or one item without candidate for a channel with none
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [CH_W-1:0] chan;
    logic last;
    logic has_echo;
    logic dropped;
    logic [CAND_RANK_W-1:0] rank;
    rec_flags_t flags;
    logic [BSUM_W-1:0] bsum;
    logic [7:0] ref_missing;
    logic [7:0] ref_double;
    logic [TIME_W-1:0] time16;
    logic [SIG_W-1:0] sig;
    logic [WIDTH_W-1:0] width;
    logic signed [RANGE_W-1:0] range16;
  } cand_rec_t;

  // record item towards lrp_dma: a kept echo, or one item without echo, with the
  // support and pass decision that go into TIME while the point's filter is on
  typedef struct packed {
    echo_rec_t rec;
    logic coinc_on;
    logic [SUPPORT_W-1:0] support;
    logic pass;
  } coinc_rec_t;

  // record item towards lrp_dma with its coordinates, which are zero while the
  // point's transform is off, for an item without echo and under NO_ANGLE
  typedef struct packed {
    coinc_rec_t item;
    logic xyz_on;
    logic [ANGLE_W-1:0] alpha;
    logic [SWAPS_W-1:0] swaps;
    logic signed [XYZ_W-1:0] x;
    logic signed [XYZ_W-1:0] y;
    logic signed [XYZ_W-1:0] z;
  } xyz_rec_t;

  // angle table write port from lrp_dma
  typedef struct packed {
    logic [ANGLE_ADDR_W-1:0] addr;
    logic [31:0] data;
  } angle_wr_t;

  // reference result of a point
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [REF_CHANNELS-1:0] have;
    logic [REF_CHANNELS-1:0][TIME_W-1:0] ch_time;
    logic [7:0] missing;
    logic [7:0] double_pulse;
  } ref_res_t;

  // point flags raised by ingress, reported at point close
  typedef struct packed {
    logic marker_err;
    logic tag_err;
    logic event_err;
  } pt_flags_t;

  // configuration as latched into a point context
  typedef struct packed {
    logic [SHOTS_W-1:0] shots;
    acq_mode_e mode;
    pileup_e pileup;
    logic dump;
    logic [2:0] echoes;
    logic [TBIN_W-1:0] gate_lo;
    logic [TBIN_W-1:0] gate_hi;
    logic [TAPS-1:0][TAP_W-1:0] taps;
    logic [K_W-1:0] k;
    logic [PW_W-1:0] pulse_width;
    logic [1:0] window;
    logic local_thr;
    logic [SHOTS_W-1:0] ns_floor;
    logic [BIN_W-1:0] ref_lo;
    logic [BIN_W-1:0] ref_hi;
    logic [CNT_W-1:0] ref_min;
    logic track;
    logic [3:0] track_shift;
    logic [15:0] track_margin;
    logic [2:0] walk_shift;
    logic [TEMP_W-1:0] t_base;
    logic [3:0] t_shift;
    logic zoom;
    logic [COARSE_SHOTS_W-1:0] coarse_shots;
    logic [CNT_W-1:0] min_count;
    coinc_cfg_t coinc;
    logic xyz;
  } cfg_t;

  typedef struct packed {
    cfg_t cfg;
    logic [TEMP_W-1:0] temp;
    logic [POINT_W-1:0] point;
    logic buf_sel;
    logic factory;
    logic factory_last;
    pt_flags_t flags;
    logic [SHOTS_W-1:0] n_fine;
    logic zoom_short;
    logic run_first;
    logic [ANGLE_W-1:0] scan_start;
    logic [ANGLE_W-1:0] alpha;
  } ctx_t;

  // per-cycle counter increments from ingress
  typedef struct packed {
    logic [2:0] accepted;
    logic [2:0] tag_err;
    logic [2:0] chan_err;
    logic [2:0] tdc_err;
    logic [2:0] gated;
    logic [2:0] disarmed;
    logic marker_err;
    logic marker_disarmed;
    logic overrun;
    logic [2:0] zoom_guard;
    logic [2:0] zoom_out;
  } cnt_inc_t;

  // table write port from lrp_dma and factory mode
  typedef struct packed {
    logic [TBL_ADDR_W-1:0] addr;
    logic [31:0] data;
  } tbl_wr_t;

  // descriptor
  localparam logic [3:0] DESC_TYPE_POINT = 4'd1;
  localparam logic [3:0] DESC_TYPE_TABLE = 4'd2;
  localparam logic [3:0] DESC_TYPE_ANGLE = 4'd3;
  localparam logic [2:0] DESC_OK = 3'd0;
  localparam logic [2:0] DESC_WRONG_TYPE = 3'd1;
  localparam logic [2:0] DESC_SHORT = 3'd2;
  localparam logic [2:0] DESC_MISALIGNED = 3'd3;
  localparam logic [2:0] DESC_CAL_BUSY = 3'd4;

  // apb register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_CFG = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_GATE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_DET_TAPS0 = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DET_TAPS1 = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_DET_CFG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_REF_WIN = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_REF_CFG = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PILEUP_CFG = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_CTRL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_TARGET = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_SHOTS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_CFG = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_TEMP_CFG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_TEMP_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_STATUS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ZOOM_CFG = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_BASE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_SIZE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_HEAD = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_TAIL = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_COUNT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_STATUS = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_ERR_ADDR = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_COINC_CFG = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_COINC_DROP = 12'h07c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ACCEPTED = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TAG_ERR = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CHAN_ERR = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TDC_ERR = 12'h08c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_GATED = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DISARMED = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SATURATED = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MARKER_ERR = 12'h09c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MARKER_DISARMED = 12'h0a0;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OVERRUN = 12'h0a4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_POINTS = 12'h0a8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REF_MISSING = 12'h0ac;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REF_DOUBLE = 12'h0b0;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ZOOM_GUARD = 12'h0b4;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ZOOM_OUT = 12'h0b8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR = 12'h0bc;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_CFG = 12'h0c0;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_SAT = 12'h0c4;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_STATUS = 12'h0c8;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_CHAN = 12'h0cc;
  localparam logic [APB_ADDR_W-1:0] REG_TBL_ADDR = 12'h0d0;
  localparam logic [APB_ADDR_W-1:0] REG_TBL_DATA = 12'h0d4;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_STUCK = 12'h0d8;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_FAIL0 = 12'h0e0;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_FAIL1 = 12'h0e4;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_FAIL2 = 12'h0e8;
  localparam logic [APB_ADDR_W-1:0] REG_STUCK_MAP0 = 12'h0f0;
  localparam logic [APB_ADDR_W-1:0] REG_STUCK_MAP1 = 12'h0f4;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_CFG = 12'h0f8;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LOCAL_REJECT = 12'h0fc;
  localparam logic [APB_ADDR_W-1:0] REG_XYZ_CFG = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ANGLE_STATUS = 12'h104;

  localparam logic [APB_ADDR_W-1:0] REG_ECC_CFG = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_STATUS = 12'h10c;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_COUNT_HIST = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_COUNT_TABLE = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_COUNT_COEF = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_COUNT_DUMP = 12'h11c;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_LOG = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h124;

  localparam logic [31:0] LRP_ID = 32'h4c52_0150;

  // interrupt bits
  localparam int unsigned IRQ_DESC_DONE = 0;
  localparam int unsigned IRQ_DROP = 1;
  localparam int unsigned IRQ_AXI_ERR = 2;
  localparam int unsigned IRQ_DRIFT = 3;
  localparam int unsigned IRQ_REF_FAULT = 4;
  localparam int unsigned IRQ_HEALTH = 5;
  localparam int unsigned IRQ_CAL_DONE = 6;
  localparam int unsigned IRQ_CAL_ERR = 7;
  localparam int unsigned IRQ_OVERRUN = 8;
  localparam int unsigned IRQ_EVENT_ERR = 9;
  localparam int unsigned IRQ_ECC_CE = 10;
  localparam int unsigned IRQ_ECC_UE = 11;
  localparam int unsigned IRQ_W = 12;

  // memory protection (doc/spec/ecc.rst): classes, read and event latency, event and injection ports
  localparam int unsigned ECC_CLASSES = 4;
  localparam logic [1:0] ECC_HIST = 2'd0;
  localparam logic [1:0] ECC_TABLE = 2'd1;
  localparam logic [1:0] ECC_COEF = 2'd2;
  localparam logic [1:0] ECC_DUMP = 2'd3;
  localparam int unsigned ECC_READ_LAT = 3;
  localparam int unsigned ECC_EV_LAT = 6;
  localparam int unsigned ECC_CODE_MAX = 39;
  localparam int unsigned ECC_BIT_W = 6;
  localparam int unsigned ECC_INST_W = 7;
  localparam int unsigned ECC_WORD_W = 11;
  localparam int unsigned ECC_NUM_W = 7;
  localparam int unsigned ECC_INTERVAL_W = 4;
  localparam int unsigned ECC_HIST_INSTANCES = 80;

  // check bits of a data width: 6 for 21 and 25 data bits, 7 for 32
  function automatic int unsigned ecc_check_bits(input int unsigned data_bits);
    return data_bits > 26 ? 7 : 6;
  endfunction

  // the reads of one class issued in cycle t, handed to lrp_regs in cycle t + ECC_EV_LAT
  typedef struct packed {
    logic [ECC_NUM_W-1:0] ce;
    logic [ECC_NUM_W-1:0] ue;
    logic [ECC_INST_W-1:0] ue_inst;
    logic [ECC_WORD_W-1:0] ue_word;
  } ecc_ev_t;

  // armed injection from lrp_regs: mask holds bit BIT, and BIT + 1 with DOUBLE
  typedef struct packed {
    logic arm;
    logic [1:0] cls;
    logic [ECC_CODE_MAX-1:0] mask;
  } ecc_inj_t;

  // the write that took an injection, from the unit of the class in the cycle after the write
  typedef struct packed {
    logic done;
    logic [ECC_INST_W-1:0] inst;
    logic [ECC_WORD_W-1:0] word;
  } ecc_inj_done_t;

  // scrub configuration from ECC_CFG
  typedef struct packed {
    logic table_scrub;
    logic hist_scrub;
    logic [ECC_INTERVAL_W-1:0] interval;
  } ecc_cfg_t;

  // health monitor
  localparam int unsigned HEALTH_W = 6;
  localparam int unsigned STUCK_W = 4;

endpackage
