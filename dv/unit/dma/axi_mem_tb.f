dv/common/vtnr_axi_mem.sv
dv/unit/dma/tb_axi_mem.sv
