rtl/lrp_pkg.sv
rtl/lrp_coinc_buf.sv
rtl/lrp_coinc_store.sv
rtl/lrp_coinc_support.sv
rtl/lrp_coinc_cut.sv
rtl/lrp_coinc.sv
dv/unit/coinc/tb_lrp_coinc.sv
