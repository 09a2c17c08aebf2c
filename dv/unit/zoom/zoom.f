rtl/lrp_pkg.sv
rtl/lrp_zoom_pick.sv
rtl/lrp_zoom.sv
dv/unit/zoom/tb_lrp_zoom.sv
