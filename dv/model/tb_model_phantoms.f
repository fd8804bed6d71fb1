+incdir+dv/model
+incdir+dv/tb
rtl/vtnr_pkg.sv
dv/model/vtnr_model_pkg.sv
dv/tb/vtnr_tb_if.sv
dv/tb/vtnr_tb_pkg.sv
dv/model/tb_model_phantoms.sv
