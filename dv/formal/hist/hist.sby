# run from the repository root, the files are named from there
# two banks of one slot of 16 bins with 4-entry fifos, fed by the four event lanes through the merge,
# behind the ECC wrappers with one bit of every read flipped freely
# bmc: every assertion in the first 10 cycles from reset, a bounded check only; the first events are
# taken in cycle 5, so the bound ends before their writes in stage 5 and says nothing of forwarding;
# cycle 10 did not end within 10 minutes
# cover: every cover point from reset within 20 cycles
# hist_prove.sby holds the unbounded induction, which did not end within 3,600 s
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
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
