rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
rtl/lrp_ram_sp.sv
rtl/lrp_ram_ecc.sv
rtl/model/fakeram7_2048x39.sv
rtl/model/fakeram7_256x32.sv
dv/unit/ram/tb_lrp_ram_ecc_harness.sv
dv/unit/ram/tb_lrp_ram_ecc.sv
