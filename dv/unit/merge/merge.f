rtl/lrp_pkg.sv
rtl/lrp_fifo.sv
rtl/lrp_merge.sv
dv/unit/merge/tb_merge.sv
