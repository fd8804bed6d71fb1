rtl/vtnr_pkg.sv
rtl/vtnr_dma_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_fifo_ram.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_ram_sp_model.sv
rtl/vtnr_ram_sp.sv
rtl/vtnr_dma_slice.sv
rtl/vtnr_dma_split.sv
rtl/vtnr_dma_arb.sv
rtl/vtnr_dma_pool.sv
rtl/vtnr_dma_rd.sv
rtl/vtnr_dma_wr.sv
rtl/vtnr_dma.sv
dv/common/vtnr_axi_mem.sv
dv/unit/dma/tb_dma.sv
