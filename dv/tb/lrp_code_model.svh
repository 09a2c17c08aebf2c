// Included in a package or module scope that imports lrp_pkg. The delay is
// computed from the LFSR rule itself, so it never shares a table with the RTL.

bit [TAG_W-1:0] code_pi_table[256];
bit code_pi_built = 1'b0;

function automatic void code_pi_build();
  bit [TAG_W-1:0] state = TAG_W'(1);
  code_pi_table[0] = '0;
  for (int tag = 1; tag < 256; tag++) begin
    code_pi_table[tag] = state;
    state = state[TAG_W-1] ? ({state[TAG_W-2:0], 1'b0} ^ TAG_W'(8'h1d)) : {state[TAG_W-2:0], 1'b0};
  end
  code_pi_built = 1'b1;
endfunction

function automatic bit [TAG_W-1:0] code_pi(bit [TAG_W-1:0] tag);
  if (!code_pi_built) code_pi_build();
  return code_pi_table[tag];
endfunction

function automatic code_cfg_t code_cfg_of_word(bit [31:0] word);
  code_cfg_t cfg;
  cfg.enable = word[0];
  cfg.span = word[10:8];
  cfg.seed = word[23:16];
  return cfg;
endfunction

function automatic bit [CODE_DELAY_W-1:0] code_delay(code_cfg_t cfg, bit [TAG_W-1:0] tag);
  bit [TAG_W-1:0] value;
  if (!cfg.enable) return '0;
  value = code_pi(code_pi(tag) ^ cfg.seed);
  return CODE_DELAY_W'(value >> (8 - int'(cfg.span)));
endfunction
