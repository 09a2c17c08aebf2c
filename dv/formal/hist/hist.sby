# update pipeline of two reduced banks (one slot of 16 bins, 32-entry fifos)
# bounded model check from reset, depth 16 cycles (deeper runs did not finish in 5 minutes)
[tasks]
bmc

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS --top lrp_hist_fv lrp_pkg.sv lrp_ram_sp.sv lrp_hist_fifo.sv lrp_hist_bank.sv lrp_hist_fv.sv
prep -top lrp_hist_fv

[files]
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ram_sp.sv
../../../rtl/lrp_hist_fifo.sv
../../../rtl/lrp_hist_bank.sv
lrp_hist_fv.sv
