rtl/vtnr_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_sad_array.sv
rtl/vtnr_composer_band.sv
rtl/vtnr_composer_front.sv
rtl/vtnr_composer_load.sv
rtl/vtnr_composer_refine.sv
rtl/vtnr_composer.sv
dv/unit/composer/tb_composer.sv
