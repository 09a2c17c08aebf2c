rtl/lrp_pkg.sv
rtl/lrp_ingress_merge.sv
rtl/lrp_ingress.sv
dv/unit/ingress/tb_lrp_ingress.sv
