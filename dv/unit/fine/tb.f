-f rtl/vtnr.f
dv/unit/fine/tb_fine_pkg.sv
dv/unit/fine/tb_fine.sv
