# run from the repository root, the files are named from there
# update pipeline of one reduced bank: one slot of 8 bins, a 4-entry fifo
# pipeline: bounded check from reset, depth 20, of the result every update of the tracked bin computes
#   (forwarding at distance 2, 3 and 4 and a sub-array wait are reached by steps 11 to 14)
# readback: bounded check from reset, depth 15, of every property including the read-back through the sweep port
# cover: every cover point within 20 steps
[tasks]
pipeline
readback
cover

[options]
pipeline: mode bmc
pipeline: depth 20
readback: mode bmc
readback: depth 15
cover: mode cover
cover: depth 20

[engines]
pipeline: abc bmc3
readback: abc bmc3
cover: smtbmc

[script]
read_slang -DFORMAL -DSYNTHESIS -G FV_BANKS=1 -G FV_BINS=8 -G FV_FIFO_DEPTH=4 --top lrp_hist_fv lrp_pkg.sv lrp_ram_sp.sv lrp_hist_fifo.sv lrp_hist_bank.sv lrp_hist_fv.sv
prep -top lrp_hist_fv
pipeline: chformal -assert -remove lrp_hist_fv/*.p_value

[files]
rtl/lrp_pkg.sv
rtl/lrp_ram_sp.sv
rtl/lrp_hist_fifo.sv
rtl/lrp_hist_bank.sv
dv/formal/hist/lrp_hist_fv.sv
