rtl/lrp_pkg.sv
rtl/lrp_interp_pkg.sv
rtl/lrp_interp_frac.sv
rtl/lrp_interp_mean.sv
rtl/lrp_interp_moment.sv
rtl/lrp_interp_sums.sv
rtl/lrp_interp_width.sv
rtl/lrp_interp_div.sv
rtl/lrp_interp_time.sv
rtl/lrp_interp.sv
dv/unit/cal/tb_interp.sv
