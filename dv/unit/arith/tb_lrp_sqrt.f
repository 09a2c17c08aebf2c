rtl/lrp_sqrt.sv
dv/unit/arith/tb_lrp_sqrt_harness.sv
dv/unit/arith/tb_lrp_sqrt.sv
