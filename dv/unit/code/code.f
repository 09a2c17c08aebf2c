rtl/lrp_pkg.sv
rtl/lrp_code.sv
+incdir+dv/tb
dv/unit/code/tb_lrp_code.sv
