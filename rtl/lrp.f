rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
rtl/lrp_reset_sync.sv
rtl/lrp_reset.sv
rtl/lrp_ram_sp.sv
rtl/lrp_ram_2p.sv
rtl/lrp_ram_ecc.sv
rtl/lrp_fifo.sv
rtl/lrp_div.sv
rtl/lrp_sqrt.sv
rtl/lrp_log.sv
rtl/lrp_ingress_merge.sv
rtl/lrp_ingress_frame.sv
rtl/lrp_ingress_check.sv
rtl/lrp_ingress_lookup.sv
rtl/lrp_ingress.sv
rtl/lrp_hist_fifo.sv
rtl/lrp_hist_bank.sv
rtl/lrp_hist_sweep.sv
rtl/lrp_hist.sv
rtl/lrp_zoom_pick.sv
rtl/lrp_zoom.sv
rtl/lrp_pileup.sv
rtl/lrp_bg.sv
rtl/lrp_peak_post.sv
rtl/lrp_peak.sv
rtl/lrp_merge.sv
rtl/lrp_interp_pkg.sv
rtl/lrp_interp_frac.sv
rtl/lrp_interp_mean.sv
rtl/lrp_interp_moment.sv
rtl/lrp_interp_sums.sv
rtl/lrp_interp_width.sv
rtl/lrp_interp_div.sv
rtl/lrp_interp_time.sv
rtl/lrp_interp.sv
rtl/lrp_ref.sv
rtl/lrp_cal_table.sv
rtl/lrp_cal_coef.sv
rtl/lrp_cal_snap.sv
rtl/lrp_cal_range.sv
rtl/lrp_cal_track.sv
rtl/lrp_cal_factory.sv
rtl/lrp_cal.sv
rtl/lrp_coinc_buf.sv
rtl/lrp_coinc_store.sv
rtl/lrp_coinc_support.sv
rtl/lrp_coinc_cut.sv
rtl/lrp_coinc.sv
rtl/lrp_cordic.sv
rtl/lrp_xyz.sv
rtl/lrp_dma_rec.sv
rtl/lrp_dma_ring.sv
rtl/lrp_dma_axi.sv
rtl/lrp_dma_dump.sv
rtl/lrp_dma.sv
rtl/lrp_health.sv
rtl/lrp_regs_count.sv
rtl/lrp_code.sv
rtl/lrp_regs_ctx.sv
rtl/lrp_seq.sv
rtl/lrp_regs_cfg.sv
rtl/lrp_regs_ecc.sv
rtl/lrp_regs_apb.sv
rtl/lrp_regs.sv
rtl/lrp_top.sv
