rtl/vtnr_pkg.sv
rtl/vtnr_dma_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_fifo_ram.sv
rtl/vtnr_dma_split.sv
rtl/vtnr_dma_arb.sv
rtl/vtnr_dma_pool.sv
rtl/vtnr_seq_slots.sv
dv/formal/vtnr_fifo_props.sv
dv/formal/vtnr_fifo_ram_props.sv
dv/formal/vtnr_dma_split_props.sv
dv/formal/vtnr_dma_arb_props.sv
dv/formal/vtnr_dma_pool_props.sv
dv/formal/vtnr_seq_slots_props.sv
dv/formal/tb_formal_props.sv
