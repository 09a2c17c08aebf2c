rtl/lrp_div.sv
dv/unit/arith/tb_lrp_div_harness.sv
dv/unit/arith/tb_lrp_div.sv
