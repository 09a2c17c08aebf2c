-f rtl/lrp_sim.f
dv/reset/tb_reset_x.sv
