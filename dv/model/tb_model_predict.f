+incdir+dv/model
dv/model/vtnr_model_pkg.sv
dv/model/tb_model_predict.sv
