rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
rtl/lrp_ram_sp.sv
rtl/lrp_ram_2p.sv
rtl/lrp_ram_ecc.sv
rtl/lrp_fifo.sv
rtl/lrp_div.sv
rtl/lrp_cal_table.sv
rtl/lrp_cal_snap.sv
rtl/lrp_cal_coef.sv
rtl/lrp_cal_track.sv
rtl/lrp_cal_range.sv
rtl/lrp_cal_factory.sv
rtl/lrp_cal.sv
rtl/model/fakeram7_2048x39.sv
rtl/model/fakeram7_256x32.sv
dv/unit/cal/tb_cal.sv
