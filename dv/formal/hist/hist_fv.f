rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
dv/formal/hist/lrp_ram_sp.sv
rtl/lrp_ram_ecc.sv
rtl/lrp_hist_fifo.sv
rtl/lrp_hist_bank.sv
rtl/lrp_ingress_merge.sv
dv/formal/hist/lrp_hist_fv.sv
dv/formal/hist/tb_lrp_hist_fv.sv
