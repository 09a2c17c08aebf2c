# run from the repository root, the files are named from there
# the shot code unit against the spec's delay, each π_k stepped from its LFSR in the harness
# prove: k-induction over 10 cycles, every assertion, no bound
# cover: every cover point from reset within 8 cycles
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top lrp_code_fv lrp_pkg.sv lrp_code.sv lrp_code_fv.sv
prep -top lrp_code_fv
# The front end turns the case tables of π into ROMs, whose words are free state in the induction step.
# Mapping them to logic keeps the words constant.
memory_map -rom-only
opt

[files]
rtl/lrp_pkg.sv
rtl/lrp_code.sv
dv/formal/code/lrp_code_fv.sv
