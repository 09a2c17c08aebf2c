rtl/lrp_pkg.sv
rtl/lrp_fifo.sv
rtl/lrp_regs_ctx.sv
rtl/lrp_seq.sv
rtl/lrp_regs_count.sv
rtl/lrp_regs_cfg.sv
rtl/lrp_regs_ecc.sv
rtl/lrp_regs_apb.sv
rtl/lrp_regs.sv
dv/unit/regs/tb_lrp_regs.sv
