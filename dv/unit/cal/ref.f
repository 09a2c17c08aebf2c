rtl/lrp_pkg.sv
rtl/lrp_div.sv
rtl/lrp_ref.sv
dv/unit/cal/tb_ref.sv
