rtl/lrp_pkg.sv
rtl/lrp_ram_2p.sv
rtl/model/fakeregfile_64x64.sv
rtl/lrp_cordic.sv
rtl/lrp_xyz.sv
dv/tb/lrp_xyz_model.svh
dv/unit/xyz/tb_lrp_xyz.sv
