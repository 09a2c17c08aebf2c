rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
rtl/lrp_ram_sp.sv
rtl/lrp_ram_ecc.sv
rtl/model/fakeram7_2048x39.sv
rtl/model/fakeram7_256x32.sv
rtl/lrp_hist_fifo.sv
rtl/lrp_hist_bank.sv
rtl/lrp_hist_sweep.sv
rtl/lrp_hist.sv
dv/unit/hist/tb_lrp_hist.sv
