rtl/lrp_ram_2p.sv
rtl/model/fakeregfile_64x64.sv
dv/unit/ram/tb_lrp_ram_2p_harness.sv
dv/unit/ram/tb_lrp_ram_2p.sv
