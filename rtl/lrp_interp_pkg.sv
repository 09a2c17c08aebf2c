package lrp_interp_pkg;
  import lrp_pkg::*;

  // fixed latency of the unit and the stage at which S0 and S1x2 are complete
  localparam int LATENCY = 63;
  localparam int SUM_STAGE = 21;

  // window values, S0 and the first moment S1x2
  localparam int V_W = 24;
  localparam int S0_W = 27;
  localparam int S1_W = 35;

  // mean residual (1/64 LSB) and the two parts of a bin's residual term
  localparam int MEAN_BITS = 11;
  localparam int MEAN_LO = 6;
  localparam int MEAN_HI = MEAN_BITS - MEAN_LO;
  localparam int EARLY_W = MEAN_HI + CF_W;
  localparam int LATE_W = CF_W;

  typedef logic signed [V_W-1:0] value_t;
  typedef logic signed [S0_W-1:0] s0_t;
  typedef logic signed [S1_W-1:0] s1_t;

  // item fields that travel beside the arithmetic
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [CH_W-1:0]        chan;
    logic                   last;
    logic                   has_echo;
    logic [CAND_RANK_W-1:0] rank;
    ch_flags_t              flags;
    logic [BSUM_W-1:0]      bsum;
    logic [TBIN_W-1:0]      pos;
  } item_t;

  typedef struct packed {
    item_t              item;
    logic               drop;
    logic [SIG_W-1:0]   sig;
    logic [WIDTH_W-1:0] width;
  } carry_t;

endpackage
