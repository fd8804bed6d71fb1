rtl/vtnr_pkg.sv
rtl/vtnr_median.sv
dv/unit/median/tb_median.sv
