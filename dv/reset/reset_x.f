-f rtl/lrp_sim.f
dv/reset/lrp_reset_x_case.sv
dv/reset/tb_reset_x.sv
