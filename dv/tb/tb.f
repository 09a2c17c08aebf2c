-f rtl/lrp_sim.f
+incdir+dv/tb
dv/tb/lrp_tb_if.sv
dv/tb/lrp_tb_common.sv
dv/tb/lrp_plant.sv
dv/tb/lrp_upset.sv
dv/tb/lrp_xyz_model.svh
dv/tb/lrp_model.sv
dv/tb/lrp_bfm.sv
dv/tb/lrp_env.sv
dv/tb/lrp_upset_mon.sv
dv/tb/lrp_upset_hook.sv
dv/tb/tb_top.sv
dv/tb/lrp_pileup_mon.sv
dv/tb/lrp_win_owner_mon.sv
dv/tb/lrp_coinc_mon.sv
