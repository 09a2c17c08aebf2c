rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
rtl/model/fakeram7_256x32.sv
rtl/lrp_ram_sp.sv
rtl/lrp_ram_ecc.sv
rtl/lrp_ram_2p.sv
rtl/lrp_fifo.sv
rtl/lrp_dma_rec.sv
rtl/lrp_dma_ring.sv
rtl/lrp_dma_axi.sv
rtl/lrp_dma_dump.sv
rtl/lrp_dma.sv
dv/unit/dma/tb_lrp_dma.sv
