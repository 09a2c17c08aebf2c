rtl/lrp_pkg.sv
rtl/lrp_div.sv
rtl/lrp_log.sv
rtl/lrp_sqrt.sv
rtl/lrp_pileup.sv
rtl/lrp_bg.sv
rtl/lrp_peak_post.sv
rtl/lrp_peak.sv
dv/unit/peak/tb_peak.sv
