rtl/lrp_fifo.sv
dv/unit/ram/tb_lrp_fifo_harness.sv
dv/unit/ram/tb_lrp_fifo.sv
