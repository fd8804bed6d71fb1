+incdir+dv/model
rtl/vtnr_pkg.sv
dv/model/vtnr_model_pkg.sv
dv/model/tb_model_accuracy.sv
