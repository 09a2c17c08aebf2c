// Included in a package or module scope that imports lrp_pkg. Every permutation is stepped
// out of its LFSR here, so the model never shares a table with the RTL.

localparam bit [7:0] CODE_LFSR_TAPS[1:8] = '{8'h01, 8'h03, 8'h03, 8'h03, 8'h05, 8'h03, 8'h03, 8'h1d};

bit [7:0] code_perm_table[1:8][256];
bit code_perm_built = 1'b0;

function automatic void code_perm_build();
  for (int k = 1; k <= 8; k++) begin
    int size = 1 << k;
    int state = 1;
    code_perm_table[k][0] = '0;
    for (int i = 1; i < size; i++) begin
      code_perm_table[k][i] = 8'(state);
      state = state << 1;
      if (state >= size) state = (state - size) ^ int'(CODE_LFSR_TAPS[k]);
    end
  end
  code_perm_built = 1'b1;
endfunction

// π_k(i), k = 1 to 8
function automatic bit [7:0] code_perm(int k, bit [7:0] i);
  if (!code_perm_built) code_perm_build();
  return code_perm_table[k][i & 8'((1 << k) - 1)];
endfunction

function automatic bit [TAG_W-1:0] code_pi(bit [TAG_W-1:0] tag);
  return code_perm(8, tag);
endfunction

function automatic code_cfg_t code_cfg_of_word(bit [31:0] word);
  code_cfg_t cfg;
  cfg.enable = word[0];
  cfg.span = word[10:8];
  cfg.seed = word[23:16];
  return cfg;
endfunction

// epoch word w = π_8(π_8(e) xor SEED)
function automatic bit [7:0] code_epoch_word(bit [7:0] seed, int span, bit [7:0] tag);
  return code_perm(8, code_perm(8, tag >> span) ^ seed);
endfunction

function automatic bit [CODE_DELAY_W-1:0] code_delay(code_cfg_t cfg, bit [TAG_W-1:0] tag);
  int n = int'(cfg.span);
  bit [7:0] mask;
  bit [7:0] w;
  bit [7:0] a;
  bit [7:0] b;
  if (!cfg.enable || n == 0) return '0;
  mask = 8'((1 << n) - 1);
  w = code_epoch_word(cfg.seed, n, tag);
  a = w & mask;
  b = w >> (8 - n);
  return CODE_DELAY_W'(code_perm(n, code_perm(n, tag & mask) ^ a) ^ b);
endfunction
