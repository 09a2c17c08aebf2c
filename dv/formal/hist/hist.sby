# run from the repository root, the files are named from there
# two banks of one slot of 16 bins with 4-entry fifos, fed by the four event lanes through the merge,
# behind the ECC wrappers with one bit of every read flipped freely
# prove: k-induction over 6 cycles, every assertion, no bound; the first of the two solvers to finish decides
# cover: every cover point from reset within 20 cycles
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
prove: smtbmc boolector
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -G FV_BANKS=2 -G FV_BINS=16 -G FV_FIFO_DEPTH=4 --top lrp_hist_fv lrp_pkg.sv lrp_ecc_pkg.sv lrp_ram_sp.sv lrp_ram_ecc.sv lrp_hist_fifo.sv lrp_hist_bank.sv lrp_ingress_merge.sv lrp_hist_fv.sv
prep -top lrp_hist_fv

[files]
rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
dv/formal/hist/lrp_ram_sp.sv
rtl/lrp_ram_ecc.sv
rtl/lrp_hist_fifo.sv
rtl/lrp_hist_bank.sv
rtl/lrp_ingress_merge.sv
dv/formal/hist/lrp_hist_fv.sv
