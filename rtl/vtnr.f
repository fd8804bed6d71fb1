rtl/vtnr_pkg.sv
rtl/vtnr_dma_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_fifo_ram.sv
rtl/vtnr_ram_sp_model.sv
rtl/vtnr_ram_sp.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_regs.sv
rtl/vtnr_seq_check.sv
rtl/vtnr_seq_slots.sv
rtl/vtnr_seq_sched.sv
rtl/vtnr_seq.sv
rtl/vtnr_dma_arb.sv
rtl/vtnr_dma_slice.sv
rtl/vtnr_dma_split.sv
rtl/vtnr_dma_pool.sv
rtl/vtnr_dma_rd.sv
rtl/vtnr_dma_wr.sv
rtl/vtnr_dma.sv
rtl/vtnr_input_bsum.sv
rtl/vtnr_input_dec.sv
rtl/vtnr_input_slice.sv
rtl/vtnr_input.sv
rtl/vtnr_linebuf.sv
rtl/vtnr_writeout.sv
rtl/vtnr_field_join.sv
rtl/vtnr_field_writer.sv
rtl/vtnr_cache_pkg.sv
rtl/vtnr_cache_port.sv
rtl/vtnr_cache_post.sv
rtl/vtnr_cache_slots.sv
rtl/vtnr_cache_fill.sv
rtl/vtnr_ref_cache.sv
rtl/vtnr_cache.sv
rtl/vtnr_sad_array.sv
rtl/vtnr_coarse_cur.sv
rtl/vtnr_coarse_band.sv
rtl/vtnr_coarse_load.sv
rtl/vtnr_coarse_search.sv
rtl/vtnr_coarse_select.sv
rtl/vtnr_coarse_surface.sv
rtl/vtnr_coarse_result.sv
rtl/vtnr_coarse.sv
rtl/vtnr_fine_pkg.sv
rtl/vtnr_fine_load.sv
rtl/vtnr_fine_search.sv
rtl/vtnr_fine.sv
rtl/vtnr_composer_band.sv
rtl/vtnr_composer_front.sv
rtl/vtnr_composer_load.sv
rtl/vtnr_composer_refine.sv
rtl/vtnr_composer.sv
rtl/vtnr_confidence.sv
rtl/vtnr_warp_load.sv
rtl/vtnr_warp_interp.sv
rtl/vtnr_warp_beat.sv
rtl/vtnr_warp.sv
rtl/vtnr_median.sv
rtl/vtnr_blend.sv
rtl/vtnr_filter.sv
rtl/vtnr_emitter.sv
rtl/vtnr_stats.sv
rtl/vtnr_spatial_pkg.sv
rtl/vtnr_spatial_ctrl.sv
rtl/vtnr_spatial_store.sv
rtl/vtnr_spatial_window.sv
rtl/vtnr_spatial_shape.sv
rtl/vtnr_spatial.sv
rtl/vtnr_top.sv
