rtl/vtnr_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_ram_sp_model.sv
rtl/vtnr_ram_sp.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_regs.sv
rtl/vtnr_seq.sv
rtl/vtnr_dma.sv
rtl/vtnr_input.sv
rtl/vtnr_linebuf.sv
rtl/vtnr_writeout.sv
rtl/vtnr_field_writer.sv
rtl/vtnr_cache.sv
rtl/vtnr_confidence.sv
rtl/vtnr_warp.sv
rtl/vtnr_median.sv
rtl/vtnr_blend.sv
rtl/vtnr_filter.sv
rtl/vtnr_emitter.sv
rtl/vtnr_top.sv
