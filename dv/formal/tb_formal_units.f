rtl/vtnr_pkg.sv
rtl/vtnr_fine_pkg.sv
rtl/vtnr_cache_pkg.sv
rtl/vtnr_cache_slots.sv
rtl/vtnr_fifo.sv
rtl/vtnr_seq_check.sv
rtl/vtnr_seq_slots.sv
rtl/vtnr_seq_sched.sv
rtl/vtnr_seq.sv
rtl/vtnr_median.sv
rtl/vtnr_sad_array.sv
rtl/vtnr_fine_load.sv
rtl/vtnr_fine_search.sv
rtl/vtnr_composer_front.sv
rtl/vtnr_composer_refine.sv
dv/formal/vtnr_median_props.sv
dv/formal/vtnr_seq_props.sv
dv/formal/vtnr_cache_slots_props.sv
dv/formal/vtnr_fine_load_props.sv
dv/formal/vtnr_fine_search_props.sv
dv/formal/vtnr_composer_front_props.sv
dv/formal/vtnr_composer_refine_props.sv
dv/formal/tb_formal_units.sv
