package lrp_interp_pkg;
  import lrp_pkg::*;

  // window values, S0 and the first moment S1x2
  localparam int V_W = 24;
  localparam int S0_W = 27;
  localparam int S1_W = 35;

  typedef logic signed [V_W-1:0] value_t;
  typedef logic signed [S0_W-1:0] s0_t;
  typedef logic signed [S1_W-1:0] s1_t;

  // item fields that travel beside the arithmetic
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [CH_W-1:0]   chan;
    logic              last;
    logic              has_echo;
    ch_flags_t         flags;
    logic [BSUM_W-1:0] bsum;
    logic [TBIN_W-1:0] pos;
  } item_t;

  typedef struct packed {
    item_t              item;
    logic               drop;
    logic [SIG_W-1:0]   sig;
    logic [WIDTH_W-1:0] width;
  } carry_t;

endpackage
