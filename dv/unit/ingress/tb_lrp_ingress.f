rtl/lrp_pkg.sv
rtl/lrp_ingress_merge.sv
rtl/lrp_ingress_frame.sv
rtl/lrp_ingress_check.sv
rtl/lrp_ingress_lookup.sv
rtl/lrp_ingress.sv
dv/unit/ingress/tb_lrp_ingress.sv
