rtl/vtnr_pkg.sv
rtl/vtnr_stats.sv
dv/unit/stats/tb_stats.sv
