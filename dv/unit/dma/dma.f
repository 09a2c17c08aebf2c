rtl/lrp_pkg.sv
rtl/lrp_dma_rec.sv
rtl/lrp_dma_ring.sv
rtl/lrp_dma_axi.sv
rtl/lrp_dma.sv
dv/unit/dma/tb_lrp_dma.sv
