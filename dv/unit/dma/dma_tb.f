-f rtl/vtnr.f
dv/common/vtnr_axi_mem.sv
dv/unit/dma/tb_dma.sv
