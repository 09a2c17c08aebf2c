rtl/lrp_log.sv
dv/unit/arith/tb_lrp_log_harness.sv
dv/unit/arith/tb_lrp_log.sv
