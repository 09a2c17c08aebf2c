rtl/lrp_pkg.sv
rtl/lrp_ram_sp.sv
rtl/lrp_fifo.sv
rtl/lrp_div.sv
rtl/lrp_sqrt.sv
rtl/lrp_log.sv
rtl/lrp_ingress.sv
rtl/lrp_hist.sv
rtl/lrp_pileup.sv
rtl/lrp_bg.sv
rtl/lrp_peak.sv
rtl/lrp_merge.sv
rtl/lrp_interp.sv
rtl/lrp_ref.sv
rtl/lrp_cal.sv
rtl/lrp_dma.sv
rtl/lrp_health.sv
rtl/lrp_regs.sv
rtl/lrp_top.sv
