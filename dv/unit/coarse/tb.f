rtl/vtnr_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_coarse_cur.sv
rtl/vtnr_coarse_band.sv
rtl/vtnr_coarse_load.sv
rtl/vtnr_coarse_search.sv
rtl/vtnr_coarse_select.sv
rtl/vtnr_coarse_surface.sv
rtl/vtnr_coarse_result.sv
rtl/vtnr_coarse.sv
dv/unit/coarse/tb_coarse.sv
