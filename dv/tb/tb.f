-f rtl/vtnr.f
-f dv/model/model.f
+incdir+dv/tb
dv/common/vtnr_axi_mem.sv
dv/tb/vtnr_tb_if.sv
dv/tb/vtnr_tb_pkg.sv
dv/tb/tb_top.sv
